// Input segmented bus of the resolver, driven by the testbench.
interface cal_nhr_tb_in_if (
    input logic clk,
    input logic rst
);
  logic [3:0]    valid;
  logic [3:0]    start;
  logic [3:0]    eop;
  logic [19:0]   empty;
  logic [3:0]    error;
  logic [7:0]    port;
  logic [1023:0] data;
  logic [63:0]   nh;
  logic [31:0]   ttl;
  logic [3:0]    ttl_valid;
  logic          ready;      // driven by the device

  clocking driver_cb @(posedge clk);
    default input #1step output #1;
    output valid, start, eop, empty, error, port, data, nh, ttl, ttl_valid;
    input ready, rst;
  endclocking

  // Another block drives the bus in the chained test
  clocking monitor_cb @(posedge clk);
    default input #1step;
    input valid, start, eop, empty, error, port, data, nh, ttl, ttl_valid, ready, rst;
  endclocking

  // NO READY IN RESET
  // A known start value, so the first edge checks nothing whatever the simulator's start state
  bit reset_held = 1'b0;
  always @(posedge clk) reset_held <= rst;

  a_reset_ready: assert property (@(posedge clk) rst && reset_held |-> !ready)
  else $error("in_ready high during reset");

  // in_ready is defined from the first edge with rst high, which a netlist started from X needs
  bit reset_seen = 1'b0;
  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  a_ready_known: assert property (@(posedge clk) reset_seen |-> !$isunknown(ready))
  else $error("in_ready unknown");
endinterface
