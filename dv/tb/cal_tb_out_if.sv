// Output segmented bus seen by the testbench, which drives only ready.
interface cal_tb_out_if (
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
  logic [63:0]   nh;          // main output only
  logic [31:0]   ttl;         // main output only
  logic [3:0]    ttl_valid;   // main output only
  logic [15:0]   cause;       // punt output only
  logic          ready;

  clocking monitor_cb @(posedge clk);
    default input #1step;
    input valid, start, eop, empty, error, port, data, nh, ttl, ttl_valid, cause, ready, rst;
  endclocking

  clocking ready_cb @(posedge clk);
    default input #1step output #1;
    output ready;
  endclocking

  // HOLD WHILE NOT READY
  a_hold_valid: assert property (@(posedge clk) disable iff (rst)
    (|valid && !ready) |=> $stable(valid) && $stable(start) && $stable(eop) && $stable(empty)
                           && $stable(error) && $stable(port) && $stable(data))
  else $error("output beat changed while ready was low");

  a_hold_meta: assert property (@(posedge clk) disable iff (rst)
    (|valid && !ready) |=> $stable(nh) && $stable(ttl) && $stable(ttl_valid) && $stable(cause))
  else $error("output metadata changed while ready was low");

  // NOTHING VALID IN RESET
  // A known start value, so the first edge checks nothing whatever the simulator's start state
  bit reset_held = 1'b0;
  always @(posedge clk) reset_held <= rst;

  a_reset_quiet: assert property (@(posedge clk) rst && reset_held |-> valid == '0)
  else $error("output segment valid during reset");
endinterface
