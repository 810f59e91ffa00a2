// Input segmented bus driven by the testbench.
interface cal_tb_in_if (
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

  clocking driver_cb @(posedge clk);
    default input #1step output #1;
    output valid, start, eop, empty, error, port, data;
    input rst;
  endclocking
endinterface
