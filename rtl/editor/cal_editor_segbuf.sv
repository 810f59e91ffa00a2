// Segment buffer that takes several segments a cycle in order and shows the oldest four.
module cal_editor_segbuf
  import cal_pkg::*;
  import cal_editor_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned INPUTS  = MAIN_SLOTS,
    parameter  int unsigned WIDTH   = MAIN_SEG_W,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst,
    input  logic [ INPUTS-1:0]             in_valid,
    input  logic [ INPUTS-1:0][ WIDTH-1:0] in_entry,
    input  logic [ INPUTS-1:0][RANK_W-1:0] in_rank,   // place among this cycle's writes
    input  logic [COUNT_W-1:0]             in_count,  // valid inputs
    input  logic [ TAKE_W-1:0]             take,
    output logic [   SEGS-1:0][ WIDTH-1:0] head,
    output logic [LEVEL_W-1:0]             level
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [WIDTH-1:0] entry     [DEPTH];
  logic [WIDTH-1:0] entry_next[DEPTH];
  logic [DEPTH-1:0] entry_we;
  logic [PTR_W-1:0] head_ptr;
  logic [PTR_W-1:0] tail_ptr;

  // Pointers wrap at the power-of-two depth, so only the low bits of a sum are kept
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [PTR_W-1:0] wrap(input int unsigned value);
    return value[PTR_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // WRITE
  // Each entry takes the one input whose rank lands on it, so the select is an AND-OR.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      entry_we[e]   = 1'b0;
      entry_next[e] = '0;
      for (int c = 0; c < INPUTS; c++) begin
        logic hit;
        hit = in_valid[c] && (wrap(32'(tail_ptr) + 32'(in_rank[c])) == wrap(e));
        entry_we[e] = entry_we[e] || hit;
        entry_next[e] = entry_next[e] | ({WIDTH{hit}} & in_entry[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (entry_we[e]) begin
        entry[e] <= entry_next[e];
      end
    end
  end

  // READ
  always_comb begin
    for (int l = 0; l < SEGS; l++) begin
      head[l] = entry[wrap(32'(head_ptr)+l)];
    end
  end

  // LEVEL
  always_ff @(posedge clk) begin
    if (rst) begin
      head_ptr <= '0;
      tail_ptr <= '0;
      level    <= '0;
    end else begin
      head_ptr <= wrap(32'(head_ptr) + 32'(take));
      tail_ptr <= wrap(32'(tail_ptr) + 32'(in_count));
      level    <= LEVEL_W'(32'(level) + 32'(in_count) - 32'(take));
    end
  end

endmodule
