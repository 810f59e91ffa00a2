// Two transaction logs of entry indices, one index a word.
module cal_update_log
  import cal_pkg::*;
#(
    localparam int unsigned ENTRY_W = $clog2(TXN_MAX_ENTRIES)
) (
    input  logic                 clk,
    input  logic                 rst,
    input  logic                 write,
    input  logic                 write_log,
    input  logic [  ENTRY_W-1:0] write_entry,
    input  logic [ILM_IDX_W-1:0] write_index,
    input  logic                 read,
    input  logic                 read_log,
    input  logic [  ENTRY_W-1:0] read_entry,
    output logic [ILM_IDX_W-1:0] read_index
);

  localparam int unsigned WORDS = 2 * TXN_MAX_ENTRIES;

  // The two logs sit in different halves, so the pass reading one log never
  // meets a stage writing the other at the same word.
  cal_rf_2p_mapped #(
      .DEPTH(WORDS),
      .WIDTH(ILM_IDX_W)
  ) u_log (
      .clk  (clk),
      .rst  (rst),
      .we   (write),
      .waddr({write_log, write_entry}),
      .wdata(write_index),
      .re   (read),
      .raddr({read_log, read_entry}),
      .rdata(read_index)
  );

endmodule
