// Bound checker for the RAM side of the RAM FIFO.
module cal_fifo_ram_chk #(
    parameter int unsigned DEPTH = 256
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     ram_write,
    input logic [$clog2(DEPTH)-1:0] wr_ptr,
    input logic                     ram_read,
    input logic [$clog2(DEPTH)-1:0] rd_ptr,
    input logic                     bypass,
    input logic                     read_pending,
    input logic [              1:0] out_count
);

  localparam int unsigned OUT_DEPTH = 3;

  no_read_during_write :
  assert property (@(posedge clk) disable iff (rst) !(ram_write && ram_read && (wr_ptr == rd_ptr)))
  else $error("RAM read of the address written in the same cycle");

  one_output_source :
  assert property (@(posedge clk) disable iff (rst) !(bypass && read_pending))
  else $error("bypass and RAM data arrive together");

  output_room :
  assert property (@(posedge clk) disable iff (rst)
      3'(out_count) + 3'(read_pending) <= 3'(OUT_DEPTH))
  else $error("output queue cannot take the read in flight");

  controls_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown({ram_write, ram_read, bypass}))
  else $error("unknown RAM control");

endmodule
