// Bound checker for an ILM replica: write queue, write slots and RAM port use.
module cal_ilm_replica_chk
  import cal_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   wr_valid,
    input logic                                   wr_ready,
    input logic                                   wr_sweep,
    input logic [$clog2(WRITE_QUEUE_DEPTH+1)-1:0] queue_level,
    input logic                                   queue_empty,
    input logic                                   write_now,
    input logic                                   ram_read,
    input logic                                   accept,
    input logic                                   access_ram_read,
    input logic                                   access_ctrl_we,
    input logic [                            1:0] access_slot_we,
    input logic                                   rsp_valid
);

  localparam int unsigned QUEUE_LEVEL_W = $clog2(WRITE_QUEUE_DEPTH + 1);
  localparam int unsigned RSP_LATENCY = 4;

  // WRITE QUEUE
  queue_bound :
  assert property (@(posedge clk) disable iff (rst)
      queue_level <= QUEUE_LEVEL_W'(WRITE_QUEUE_DEPTH))
  else $error("write queue over depth");

  push_when_ready :
  assert property (@(posedge clk) disable iff (rst) wr_valid |-> wr_ready)
  else $error("write pushed while the queue is full");

  write_slot_bound :
  assert property (@(posedge clk) disable iff (rst)
      !queue_empty |-> ##[0:WRITE_SLOT_PERIOD-1] write_now)
  else $error("a waiting write missed its reserved slot");

  sweep_takes_every_cycle :
  assert property (@(posedge clk) disable iff (rst) wr_sweep && !queue_empty |-> write_now)
  else $error("write waited during the sweep");

  // RAM PORT
  write_cycle_no_read :
  assert property (@(posedge clk) disable iff (rst) !(write_now && ram_read))
  else $error("write and read issued together");

  macro_write_no_read :
  assert property (@(posedge clk) disable iff (rst)
      !(access_ram_read && (access_ctrl_we || (access_slot_we != '0))))
  else $error("macro column read and written together");

  one_slot_written :
  assert property (@(posedge clk) disable iff (rst) !(&access_slot_we))
  else $error("both slots written in one cycle");

  sweep_no_read :
  assert property (@(posedge clk) disable iff (rst) wr_sweep |-> !ram_read)
  else $error("RAM read during the sweep");

  // RESPONSES
  fixed_latency :
  assert property (@(posedge clk) disable iff (rst) accept |-> ##RSP_LATENCY rsp_valid)
  else $error("response not four cycles after the request");

endmodule
