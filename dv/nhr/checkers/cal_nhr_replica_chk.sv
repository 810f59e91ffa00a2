// Bound checker for a resolver replica: write queue, write slots and RAM port use.
module cal_nhr_replica_chk
  import cal_pkg::WRITE_QUEUE_DEPTH;
  import cal_pkg::WRITE_SLOT_PERIOD;
(
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   wr_valid,
    input logic                                   wr_ready,
    input logic                                   wr_sweep,
    input logic                                   wr_idle,
    input logic [$clog2(WRITE_QUEUE_DEPTH+1)-1:0] queue_level,
    input logic                                   queue_empty,
    input logic                                   write_now,
    input logic                                   read_request,
    input logic                                   nh_read,
    input logic                                   nh_access_read,
    input logic                                   nh_access_ctrl_we,
    input logic [                            1:0] nh_access_slot_we,
    input logic                                   bucket_read,
    input logic                                   bucket_write,
    input logic                                   path_read,
    input logic                                   path_write,
    input logic                                   bucket_access_read,
    input logic                                   bucket_access_we,
    input logic                                   path_access_read,
    input logic                                   path_access_we
);

  localparam int unsigned QUEUE_LEVEL_W = $clog2(WRITE_QUEUE_DEPTH + 1);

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

  idle_means_empty :
  assert property (@(posedge clk) disable iff (rst) wr_idle |-> queue_empty)
  else $error("idle with a write queued");

  // RAM PORTS
  write_not_with_read :
  assert property (@(posedge clk) disable iff (rst) !(write_now && nh_read))
  else $error("write and read issued in one slot");

  no_read_during_sweep :
  assert property (@(posedge clk) disable iff (rst) wr_sweep |-> !nh_read && !read_request)
  else $error("table read during the sweep");

  nh_port_shared :
  assert property (@(posedge clk) disable iff (rst)
      !(nh_access_read && (nh_access_ctrl_we || (nh_access_slot_we != '0))))
  else $error("NH macros read and written together");

  one_slot_written :
  assert property (@(posedge clk) disable iff (rst) !(&nh_access_slot_we))
  else $error("both slot columns written in one cycle");

  // A frame's read reaching an access stage in the cycle of a write would lose its index to the
  // write, so the write delays must match the pipe's stages.
  bucket_read_not_with_write :
  assert property (@(posedge clk) disable iff (rst) !(bucket_read && bucket_write))
  else $error("bucket read and bucket write at the access stage in one cycle");

  path_read_not_with_write :
  assert property (@(posedge clk) disable iff (rst) !(path_read && path_write))
  else $error("path read and path write at the access stage in one cycle");

  bucket_port_shared :
  assert property (@(posedge clk) disable iff (rst) !(bucket_access_read && bucket_access_we))
  else $error("bucket macros read and written together");

  path_port_shared :
  assert property (@(posedge clk) disable iff (rst) !(path_access_read && path_access_we))
  else $error("path macros read and written together");

endmodule
