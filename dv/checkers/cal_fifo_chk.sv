// Bound checker for the show-ahead FIFOs.
module cal_fifo_chk #(
    parameter  int unsigned DEPTH = 4,
    parameter  bit          FLOPS = 1'b1,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       push,
    input logic                       full,
    input logic                       pop,
    input logic                       empty,
    input logic [$clog2(DEPTH+1)-1:0] level,
    input logic [          PTR_W-1:0] wr_ptr,
    input logic [          PTR_W-1:0] rd_ptr
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  no_overflow :
  assert property (@(posedge clk) disable iff (rst) push |-> !full)
  else $error("push into a full FIFO");

  no_underflow :
  assert property (@(posedge clk) disable iff (rst) pop |-> !empty)
  else $error("pop from an empty FIFO");

  level_in_range :
  assert property (@(posedge clk) disable iff (rst) level <= LEVEL_W'(DEPTH))
  else $error("FIFO level %0d over depth %0d", level, DEPTH);

  full_at_depth :
  assert property (@(posedge clk) disable iff (rst) full == (level == LEVEL_W'(DEPTH)))
  else $error("full flag disagrees with the level");

  pointers_in_range :
  assert property (@(posedge clk) disable iff (rst) int'(wr_ptr) < DEPTH && int'(rd_ptr) < DEPTH)
  else $error("FIFO pointer past depth %0d", DEPTH);

  // A RAM FIFO may hold entries that are not yet visible, so only the flop FIFO ties empty to level
  if (FLOPS) begin : g_flops
    empty_at_zero :
    assert property (@(posedge clk) disable iff (rst) empty == (level == '0))
    else $error("empty flag disagrees with the level");

    pointers_level_apart :
    assert property (@(posedge clk) disable iff (rst)
      (int'(rd_ptr) + int'(level)) % DEPTH == int'(wr_ptr))
    else $error("FIFO pointers %0d and %0d disagree with level %0d", wr_ptr, rd_ptr, level);
  end else begin : g_ram
    empty_when_level :
    assert property (@(posedge clk) disable iff (rst) (level == '0) |-> empty)
    else $error("data shown by an empty FIFO");

    drains :
    assert property (@(posedge clk) disable iff (rst) (level != '0) |-> ##[0:3] !empty)
    else $error("FIFO holds data but shows none");
  end

  level_step :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> level == $past(
      level
  ) + LEVEL_W'($past(
      push && !full
  )) - LEVEL_W'($past(
      pop && !empty
  )))
  else $error("FIFO level does not follow push and pop");

endmodule
