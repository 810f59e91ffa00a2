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
endinterface
