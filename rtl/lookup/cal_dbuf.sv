// Cut-through data buffer between the ingress and the editor.
module cal_dbuf
  import cal_pkg::*;
(
    input logic              clk,
    input logic              rst,
          cal_dbuf_wr_if.snk wr,
          cal_dbuf_rd_if.src rd
);

  localparam int unsigned BEAT_W = $bits(cal_dseg_t) * SEGS;
  localparam int unsigned LEVEL_W = $clog2(DBUF_BEATS + 1);

  logic [BEAT_W-1:0] head;
  logic [LEVEL_W-1:0] level;
  logic empty;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, because the ingress writes no beat while free is zero
  logic full;
  // verilator lint_on UNUSEDSIGNAL

  cal_fifo_ram #(
      .DEPTH(DBUF_BEATS),
      .WIDTH(BEAT_W)
  ) u_beats (
      .clk      (clk),
      .rst      (rst),
      .push     (wr.valid),
      .push_data(wr.seg),
      .full     (full),
      .pop      (rd.pop),
      .pop_data (head),
      .empty    (empty),
      .level    (level)
  );

  assign rd.valid = !empty;
  assign rd.seg   = head;

  // Free beats as of the start of this cycle, so the ingress never writes past the end
  assign wr.free  = DBUF_LEVEL_W'(DBUF_BEATS - level);

endmodule
