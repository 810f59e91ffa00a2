// Bank of 64-bit event counters with several increments a cycle.
module cal_event_counters
  import cal_pkg::*;
#(
    parameter int unsigned COUNTERS = 16,
    parameter int unsigned INC_W = 4,
    parameter int unsigned CNT_W = 64,
    localparam int unsigned SEL_W = $clog2(COUNTERS)
) (
    input  logic                           clk,
    input  logic                           rst,
    input  logic [COUNTERS-1:0][INC_W-1:0] increment,  // registered by the caller
    input  logic [   SEL_W-1:0]            sel,
    output logic [   CNT_W-1:0]            value,      // counter sel of the previous cycle
    output logic [COUNTERS-1:0][CNT_W-1:0] count       // every counter, three cycles late
);

  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = CNT_W / CHUNK_W;

  typedef logic [CHUNK_W-1:0] chunk_t;

  // Each chunk takes the carry of the chunk below one cycle later, so no carry chain is longer
  // than a chunk. Chunk k is delayed CHUNKS-1-k cycles for the view, which then holds the exact
  // count of three cycles ago.
  chunk_t [COUNTERS-1:0][CHUNKS-1:0] chunk;
  logic   [COUNTERS-1:0][CHUNKS-2:0] carry;
  chunk_t [COUNTERS-1:0][CHUNKS-2:0] delayed [CHUNKS-1];
  logic   [   CNT_W-1:0]             value_q;

  // Every select is in range, and a select past the last counter reads zero
  logic   [2**SEL_W-1:0][ CNT_W-1:0] readable;

  // CHUNKS
  always_ff @(posedge clk) begin
    if (rst) begin
      chunk <= '0;
      carry <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        {carry[c][0], chunk[c][0]} <= chunk[c][0] + CHUNK_W'(increment[c]);
        for (int k = 1; k < CHUNKS; k++) begin
          if (k < CHUNKS - 1) begin
            {carry[c][k], chunk[c][k]} <= chunk[c][k] + CHUNK_W'(carry[c][k-1]);
          end else begin
            chunk[c][k] <= chunk[c][k] + CHUNK_W'(carry[c][k-1]);
          end
        end
      end
    end
  end

  // DELAY LINES
  // delayed[d][c][k] is chunk k of counter c, d + 1 cycles late
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int d = 0; d < CHUNKS - 1; d++) begin
        delayed[d] <= '0;
      end
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        for (int k = 0; k < CHUNKS - 1; k++) begin
          delayed[0][c][k] <= chunk[c][k];
        end
      end
      for (int d = 1; d < CHUNKS - 1; d++) begin
        delayed[d] <= delayed[d-1];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      count[c][CNT_W-1-:CHUNK_W] = chunk[c][CHUNKS-1];
      for (int k = 0; k < CHUNKS - 1; k++) begin
        count[c][k*CHUNK_W+:CHUNK_W] = delayed[CHUNKS-2-k][c][k];
      end
    end
  end

  // READ PORT
  always_comb begin
    readable = '0;
    readable[COUNTERS-1:0] = count;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      value_q <= '0;
    end else begin
      value_q <= readable[sel];
    end
  end

  assign value = value_q;

endmodule
