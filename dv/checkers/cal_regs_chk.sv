// Bound checker for the AXI4-Lite register block.
module cal_regs_chk
  import cal_pkg::*;
(
    input logic clk,
    input logic rst,

    // AXI4-Lite
    input logic        awvalid,
    input logic        awready,
    input logic [11:0] awaddr,
    input logic        wvalid,
    input logic        wready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic [11:0] araddr,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,

    // command push
    input logic                   push,
    input logic                   refused,
    input logic                   full,
    input logic [ERR_FLAGS_W-1:0] err_flags,
    input logic                   sticky_clear
);

  // READY LOW IN RESET
  // Ready comes from a flop, so it falls at the first clock edge with rst high and rises one cycle
  // after rst falls.
  no_ready_in_reset :
  assert property (@(posedge clk) $past(rst) |-> !awready && !wready && !arready)
  else $error("AXI ready high during reset");

  // SLAVE SIDE
  bvalid_held :
  assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("write response dropped or changed before bready");

  rvalid_held :
  assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("read response dropped or changed before rready");

  // MASTER SIDE, checks the testbench
  awvalid_held :
  assert property (@(posedge clk) disable iff (rst) !rst && awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $error("awvalid dropped or awaddr changed before awready");

  wvalid_held :
  assert property (@(posedge clk) disable iff (rst) !rst && wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else $error("wvalid dropped or wdata changed before wready");

  arvalid_held :
  assert property (@(posedge clk) disable iff (rst) !rst && arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $error("arvalid dropped or araddr changed before arready");

  // COMMAND PUSH
  push_or_refuse :
  assert property (@(posedge clk) disable iff (rst) !(push && refused))
  else $error("a push both accepted and refused");

  push_never_full :
  assert property (@(posedge clk) disable iff (rst) push |-> $past(!full))
  else $error("command pushed into a full FIFO");

  refuse_sets_flag :
  assert property (@(posedge clk) disable iff (rst) refused |-> err_flags[ERR_PUSH_FULL])
  else $error("refused push without ERR_PUSH_FULL");

  no_push_while_flagged :
  assert property (@(posedge clk) disable iff (rst) push |-> $past(!err_flags[ERR_PUSH_FULL]))
  else $error("command pushed while ERR_PUSH_FULL was set");

  sticky_clear_pulse :
  assert property (@(posedge clk) disable iff (rst) sticky_clear |=> !sticky_clear)
  else $error("sticky clear longer than one cycle");

endmodule
