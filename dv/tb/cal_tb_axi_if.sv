// AXI4-Lite master side of the register port.
interface cal_tb_axi_if (
    input logic clk,
    input logic rst
);
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [2:0]  arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;

  clocking master_cb @(posedge clk);
    default input #1step output #1;
    output awaddr, awprot, wdata, wstrb, araddr, arprot;
    inout awvalid, wvalid, bready, arvalid, rready;  // sampled back for the handshake
    input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp, rst;
  endclocking

  // SLAVE HOLDS RESPONSES
  a_b_hold: assert property (@(posedge clk) disable iff (rst)
    (bvalid && !bready) |=> bvalid && $stable(bresp))
  else $error("AXI write response dropped or changed before bready");

  a_r_hold: assert property (@(posedge clk) disable iff (rst)
    (rvalid && !rready) |=> rvalid && $stable(rdata) && $stable(rresp))
  else $error("AXI read response dropped or changed before rready");

  // NO READY IN RESET
  // A known start value, so the first edge checks nothing whatever the simulator's start state
  bit reset_held = 1'b0;
  always @(posedge clk) reset_held <= rst;

  a_reset_ready: assert property (@(posedge clk) rst && reset_held |-> !awready && !wready && !arready)
  else $error("AXI ready asserted during reset");
endinterface
