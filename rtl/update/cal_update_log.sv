// Two transaction logs of entry indices, four to a register-file row.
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

  localparam int unsigned ROW_W = 64;  // register-file macro row
  localparam int unsigned LANES = ROW_W / ILM_IDX_W;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned ROWS = 2 * TXN_MAX_ENTRIES / LANES;
  localparam int unsigned ADDR_W = $clog2(ROWS);

  logic [ADDR_W-1:0] write_row;
  logic [ADDR_W-1:0] read_row;
  logic [ ROW_W-1:0] write_data;
  logic [ ROW_W-1:0] write_mask;
  logic [ ROW_W-1:0] read_data;
  logic [LANE_W-1:0] read_lane;

  // The two logs sit in different halves, so the pass reading one log never
  // meets a stage writing the other in the same row.
  assign write_row  = {write_log, write_entry[ENTRY_W-1:LANE_W]};
  assign read_row   = {read_log, read_entry[ENTRY_W-1:LANE_W]};
  assign write_data = {LANES{write_index}};
  assign write_mask = ROW_W'({ILM_IDX_W{1'b1}}) << (ILM_IDX_W * write_entry[LANE_W-1:0]);

  cal_rf_2p #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_log (
      .clk  (clk),
      .we   (write),
      .waddr(write_row),
      .wdata(write_data),
      .wmask(write_mask),
      .re   (read),
      .raddr(read_row),
      .rdata(read_data)
  );

  always_ff @(posedge clk) begin
    if (read) begin
      read_lane <= read_entry[LANE_W-1:0];
    end
  end

  assign read_index = read_data[read_lane*ILM_IDX_W+:ILM_IDX_W];

endmodule
