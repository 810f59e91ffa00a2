// Output segmented bus of the resolver, seen by the testbench, which drives only ready.
interface cal_nhr_tb_out_if (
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
  logic [47:0]   dest;
  logic [63:0]   adj;
  logic [3:0]    backup;
  logic [31:0]   ttl;
  logic [3:0]    ttl_valid;
  logic          ready;

  clocking monitor_cb @(posedge clk);
    default input #1step;
    input valid, start, eop, empty, error, port, data, dest, adj, backup, ttl, ttl_valid, ready, rst;
  endclocking

  clocking ready_cb @(posedge clk);
    default input #1step output #1;
    output ready;
  endclocking

  // HOLD WHILE NOT READY
  a_hold_valid: assert property (@(posedge clk) disable iff (rst)
    (|valid && !ready) |=> $stable(valid) && $stable(start) && $stable(eop) && $stable(empty)
                           && $stable(error) && $stable(port) && $stable(data))
  else $error("output beat changed while out_ready was low");

  a_hold_meta: assert property (@(posedge clk) disable iff (rst)
    (|valid && !ready) |=> $stable(dest) && $stable(adj) && $stable(backup) && $stable(ttl)
                           && $stable(ttl_valid))
  else $error("output metadata changed while out_ready was low");

  // CONTROL KNOWN
  a_control_known: assert property (@(posedge clk) disable iff (rst)
    !$isunknown({valid, valid & start, valid & eop, valid & error}))
  else $error("output control unknown");

  // NOTHING VALID IN RESET
  bit reset_held = 1'b0;
  always @(posedge clk) reset_held <= rst;

  a_reset_quiet: assert property (@(posedge clk) rst && reset_held |-> valid == '0)
  else $error("output segment valid during reset");
endinterface
