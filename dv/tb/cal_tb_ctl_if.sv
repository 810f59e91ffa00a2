// Reset of the device under test, driven by the testbench.
interface cal_tb_ctl_if (
    input logic clk
);
  logic rst = 1'b1;  // in reset from time zero
  logic irq;         // driven by the device

  clocking cb @(posedge clk);
    default output #1;
    output rst;
  endclocking

  // A known start value, so the first edge checks nothing whatever the simulator's start state
  bit reset_held = 1'b0;
  always @(posedge clk) reset_held <= rst;

  a_reset_irq_low: assert property (@(posedge clk) rst && reset_held |-> !irq)
  else $error("interrupt raised during reset");
endinterface
