// Bound checker for the two-port RAM wrappers: every read returns the last word written there.
module cal_rf_2p_chk #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input logic             clk,
    input logic             we,
    input logic [   AW-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
    input logic [WIDTH-1:0] wmask,
    input logic             re,
    input logic [   AW-1:0] raddr,
    input logic [WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // SHADOW
  // Written from the first cycle on, so addresses never written are not compared. The shadow is
  // set by plain always blocks because it also has an initial value.
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [DEPTH-1:0] written;
  logic expect_valid;
  logic [WIDTH-1:0] expect_data;

  initial begin
    written = '0;
    expect_valid = 1'b0;
  end

  always @(posedge clk) begin
    expect_valid <= re && written[raddr];
    if (re) begin
      expect_data <= shadow[raddr];
    end
    if (we) begin
      shadow[waddr]  <= (shadow[waddr] & ~wmask) | (wdata & wmask);
      written[waddr] <= written[waddr] || (&wmask);
    end
  end

  read_returns_last_write :
  assert property (@(posedge clk) expect_valid |-> rdata == expect_data)
  else $error("read returned %h, last write was %h", rdata, expect_data);

  if (DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_macros
    whole_words :
    assert property (@(posedge clk) we |-> &wmask)
    else $error("masked write into macro banks, which have no write mask");
  end

endmodule
