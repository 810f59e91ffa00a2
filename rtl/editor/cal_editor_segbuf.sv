// Segment buffer that takes several segments a cycle in order and shows the oldest four.
module cal_editor_segbuf
  import cal_pkg::*;
  import cal_editor_pkg::*;
#(
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned INPUTS  = MAIN_SLOTS,
    parameter int unsigned MOST    = MAIN_MOST,  // most segments written in one cycle
    parameter int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                                   clk,
    input  logic                                   rst,
    input  logic                                   write,
    input  cal_out_seg_t [ INPUTS-1:0]             in_seg,
    input  logic         [ INPUTS-1:0][RANK_W-1:0] in_rank,
    input  logic         [COUNT_W-1:0]             in_count,
    input  logic         [ TAKE_W-1:0]             take,
    output cal_out_seg_t [   SEGS-1:0]             head,
    output logic         [LEVEL_W-1:0]             level,
    output logic                                   room       // MOST more fit next cycle
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned ENTRY_W = $bits(cal_out_seg_t);

  logic [ENTRY_W-1:0] entry      [DEPTH];
  logic [ENTRY_W-1:0] entry_next [DEPTH];
  logic [  DEPTH-1:0] entry_we;
  logic [  PTR_W-1:0] head_ptr;
  logic [  PTR_W-1:0] tail_ptr;
  logic [COUNT_W-1:0] written;
  logic [LEVEL_W-1:0] level_next;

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
        hit = write && in_seg[c].seg.valid && (wrap(32'(tail_ptr) + 32'(in_rank[c])) == wrap(e));
        entry_we[e] = entry_we[e] || hit;
        entry_next[e] = entry_next[e] | ({ENTRY_W{hit}} & in_seg[c]);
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
  assign written    = write ? in_count : '0;
  assign level_next = LEVEL_W'(32'(level) + 32'(written) - 32'(take));

  always_ff @(posedge clk) begin
    if (rst) begin
      head_ptr <= '0;
      tail_ptr <= '0;
      level    <= '0;
      room     <= 1'b0;
    end else begin
      head_ptr <= wrap(32'(head_ptr) + 32'(take));
      tail_ptr <= wrap(32'(tail_ptr) + 32'(written));
      level    <= level_next;
      room     <= level_next <= LEVEL_W'(DEPTH - MOST);
    end
  end

endmodule
