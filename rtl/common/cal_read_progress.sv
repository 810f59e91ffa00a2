// Number of the next frame a pipe completes, counted in steps of two.
module cal_read_progress
  import cal_pkg::SEQ_W;
#(
    parameter bit PIPE = 1'b0
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             advance,
    output logic [SEQ_W-1:0] rd_next
);

  localparam logic [SEQ_W-1:0] PIPE_STRIDE = SEQ_W'(2);
  localparam int unsigned PROGRESS_LOW_W = 6;
  localparam int unsigned PROGRESS_HIGH_W = SEQ_W - PROGRESS_LOW_W;

  // The pipe carries every number of its parity in order, so rd_next counts its frames instead of
  // adding the stride to a frame's number. The upper bits move only when the lower bits wrap, at
  // most once in 32 frames, so their next value is registered ahead and an advance only selects it.
  // That keeps the advance off a 32-bit carry.
  logic [PROGRESS_HIGH_W-1:0] rd_next_upper;  // upper bits of rd_next plus one

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_next       <= SEQ_W'(PIPE);
      rd_next_upper <= PROGRESS_HIGH_W'(1);
    end else begin
      rd_next_upper <= rd_next[SEQ_W-1:PROGRESS_LOW_W] + 1'b1;
      if (advance) begin
        rd_next[PROGRESS_LOW_W-1:0] <= rd_next[PROGRESS_LOW_W-1:0] + PROGRESS_LOW_W'(PIPE_STRIDE);
        if (rd_next[PROGRESS_LOW_W-1:1] == '1) begin
          rd_next[SEQ_W-1:PROGRESS_LOW_W] <= rd_next_upper;
        end
      end
    end
  end

endmodule
