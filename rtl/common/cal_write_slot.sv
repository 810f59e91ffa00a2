// Reserved write slot of a replica and the choice between a read and a waiting write.
module cal_write_slot #(
    parameter int unsigned PERIOD = cal_pkg::WRITE_SLOT_PERIOD
) (
    input  logic clk,
    input  logic rst,
    input  logic write_waiting,  // the write queue holds a write
    input  logic read_request,   // a read wants the RAM this cycle
    output logic write_now,
    output logic read_ready      // no write takes the cycle from the read
);

  localparam int unsigned PHASE_W = $clog2(PERIOD);
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PERIOD - 1);

  // RESERVED WRITE SLOT
  logic [PHASE_W-1:0] phase;
  logic slot_due;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  assign slot_due   = (phase == LAST_PHASE);

  // ISSUE
  assign write_now  = write_waiting && (!read_request || slot_due);
  assign read_ready = !(write_now && read_request);

endmodule
