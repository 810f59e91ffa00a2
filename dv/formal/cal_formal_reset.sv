// Reset rule of the proofs: the run starts in reset, and reset may come again in any later cycle.
module cal_formal_reset (
    input  logic clk,
    input  logic rst,
    output logic first_cycle,
    output logic checking      // reset has been seen and is low now
);

  logic first = 1'b1;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    if (rst) begin
      started <= 1'b1;
    end
  end

  always_comb begin
    if (first) begin
      assume (rst);
    end
  end

  assign first_cycle = first;
  assign checking    = started && !rst;

endmodule
