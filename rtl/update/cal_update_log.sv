// Two transaction logs of entry indices, one index a word.
module cal_update_log
  import cal_pkg::*;
#(
    localparam int unsigned ENTRY_W = $clog2(TXN_MAX_ENTRIES)
) (
    input  logic                 clk,
    input  logic                 write,
    input  logic                 write_log,
    input  logic [  ENTRY_W-1:0] write_entry,
    input  logic [ILM_IDX_W-1:0] write_index,
    input  logic                 read,
    input  logic                 read_log,
    input  logic [  ENTRY_W-1:0] read_entry,
    output logic [ILM_IDX_W-1:0] read_index
);

  localparam int unsigned LOGS = 2;

  // Each log has a RAM of its own, of 4,096 bits, so the pass reading one log
  // never meets a stage writing the other.
  logic [LOGS-1:0][ILM_IDX_W-1:0] read_data;
  logic last_read_log;

  for (genvar l = 0; l < LOGS; l++) begin : g_log
    cal_rf_2p #(
        .DEPTH(TXN_MAX_ENTRIES),
        .WIDTH(ILM_IDX_W)
    ) u_log (
        .clk  (clk),
        .we   (write && (write_log == l[0])),
        .waddr(write_entry),
        .wdata(write_index),
        .wmask({ILM_IDX_W{1'b1}}),
        .re   (read && (read_log == l[0])),
        .raddr(read_entry),
        .rdata(read_data[l])
    );
  end

  always_ff @(posedge clk) begin
    if (read) begin
      last_read_log <= read_log;
    end
  end

  assign read_index = read_data[last_read_log];

endmodule
