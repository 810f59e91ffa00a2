// Protection event lanes, driven by the testbench.
interface cal_nhr_tb_prot_if (
    input logic clk,
    input logic rst
);
  logic [3:0]  valid;
  logic [39:0] group;

  clocking driver_cb @(posedge clk);
    default input #1step output #1;
    output valid, group;
  endclocking
endinterface
