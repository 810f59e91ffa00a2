// First cause in input order, from frame ends in number order and causes named at the input.
module cal_sticky_first #(
    parameter int unsigned ENDS = 3,  // frame ends a cycle
    parameter int unsigned CAUSE_W = 4,
    parameter int unsigned PLACE_W = 11
) (
    input  logic                            clk,
    input  logic                            rst,
    input  logic [   ENDS-1:0]              end_valid,     // in number order, registered
    input  logic [   ENDS-1:0]              end_named,     // the end names a cause
    input  logic [   ENDS-1:0][CAUSE_W-1:0] end_cause,
    input  logic                            input_valid,   // registered with the ends
    input  logic [CAUSE_W-1:0]              input_cause,
    input  logic [PLACE_W-1:0]              input_place,
    input  logic                            clear,
    output logic                            sticky_valid,
    output logic [CAUSE_W-1:0]              sticky_cause,
    // observed by the bound checkers
    output logic [PLACE_W-1:0]              ended,
    output logic                            pend_valid,
    output logic [PLACE_W-1:0]              pend_place,
    output logic                            edit_first,
    output logic                            take_input
);

  localparam int unsigned END_COUNT_W = $clog2(ENDS + 1);
  localparam logic [CAUSE_W-1:0] NO_CAUSE = '0;

  typedef logic [PLACE_W-1:0] place_t;

  // FIRST CAUSE OF THE CYCLE
  place_t                   ended_q;
  place_t [         ENDS:0] ended_plus;
  logic   [END_COUNT_W-1:0] ends_now;
  logic                     edit_valid;
  logic   [    CAUSE_W-1:0] edit_cause;
  place_t                   edit_seq;

  // STICKY FIRST CAUSE
  logic                     edit_valid_q;
  logic   [    CAUSE_W-1:0] edit_cause_q;
  place_t                   edit_seq_q;
  logic                     input_valid_q;
  logic   [    CAUSE_W-1:0] input_cause_q;
  place_t                   input_place_q;
  logic                     pend_valid_q;
  logic   [    CAUSE_W-1:0] pend_cause_q;
  place_t                   pend_place_q;
  logic                     sticky_valid_q;
  logic   [    CAUSE_W-1:0] sticky_cause_q;

  // FIRST CAUSE OF THE CYCLE
  // Every frame ends once and in number order, so a count of the ends gives the number of each.
  // Only a frame forwarded whole names no cause.
  always_comb begin
    for (int k = 0; k <= ENDS; k++) begin
      ended_plus[k] = ended_q + PLACE_W'(k);
    end
  end

  always_comb begin
    ends_now   = '0;
    edit_valid = 1'b0;
    edit_cause = NO_CAUSE;
    edit_seq   = ended_q;
    for (int i = 0; i < ENDS; i++) begin
      if (!edit_valid && end_named[i]) begin
        edit_valid = 1'b1;
        edit_cause = end_cause[i];
        edit_seq   = ended_plus[ends_now];
      end
      ends_now = ends_now + END_COUNT_W'(end_valid[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ended_q       <= '0;
      edit_valid_q  <= 1'b0;
      edit_cause_q  <= NO_CAUSE;
      edit_seq_q    <= '0;
      input_valid_q <= 1'b0;
      input_cause_q <= NO_CAUSE;
      input_place_q <= '0;
    end else begin
      ended_q       <= ended_plus[ends_now];
      edit_valid_q  <= edit_valid;
      edit_cause_q  <= edit_cause;
      edit_seq_q    <= edit_seq;
      input_valid_q <= input_valid;
      input_cause_q <= input_cause;
      input_place_q <= input_place;
    end
  end

  // STICKY FIRST CAUSE
  // Input causes arrive in place order, so only the earliest since the clear is kept. It waits
  // until every frame placed before it has ended, because any of those may still name a cause.
  // Here ended_q counts the frames ended up to and including the ends in this stage.
  place_t [        1:0] edit_gap;  // frame number minus the pending and the new place
  place_t [        1:0] ended_gap;  // frames ended minus the pending and the new place
  logic                 pend_live;
  logic                 candidate_valid;
  logic   [CAUSE_W-1:0] candidate_cause;
  place_t               candidate_place;
  logic                 candidate_reached;
  logic                 edit_before;
  logic                 armed;
  logic                 sticky_take;

  assign edit_gap[0] = edit_seq_q - pend_place_q;
  assign edit_gap[1] = edit_seq_q - input_place_q;
  assign ended_gap[0] = ended_q - pend_place_q;
  assign ended_gap[1] = ended_q - input_place_q;

  // A clear drops the pending cause, which was named before it
  assign pend_live = pend_valid_q && !clear;
  assign candidate_valid = pend_live || input_valid_q;
  assign candidate_cause = pend_live ? pend_cause_q : input_cause_q;
  assign candidate_place = pend_live ? pend_place_q : input_place_q;
  assign candidate_reached = pend_live ? !ended_gap[0][PLACE_W-1] : !ended_gap[1][PLACE_W-1];
  assign edit_before = pend_live ? edit_gap[0][PLACE_W-1] : edit_gap[1][PLACE_W-1];
  assign edit_first = edit_valid_q && (!candidate_valid || edit_before);
  assign take_input = candidate_valid && candidate_reached && !edit_first;

  // A clear and a new cause in the same cycle leave the new cause held, so none is missed.
  assign armed = clear || !sticky_valid_q;
  assign sticky_take = armed && (edit_first || take_input);

  always_ff @(posedge clk) begin
    if (rst) begin
      sticky_valid_q <= 1'b0;
      sticky_cause_q <= NO_CAUSE;
    end else if (sticky_take) begin
      sticky_valid_q <= 1'b1;
      sticky_cause_q <= edit_first ? edit_cause_q : candidate_cause;
    end else if (clear) begin
      sticky_valid_q <= 1'b0;
      sticky_cause_q <= NO_CAUSE;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_valid_q <= 1'b0;
      pend_cause_q <= NO_CAUSE;
      pend_place_q <= '0;
    end else if (armed) begin
      pend_valid_q <= candidate_valid && !edit_first && !candidate_reached;
      pend_cause_q <= candidate_cause;
      pend_place_q <= candidate_place;
    end
  end

  assign sticky_valid = sticky_valid_q;
  assign sticky_cause = sticky_cause_q;
  assign ended        = ended_q;
  assign pend_valid   = pend_valid_q;
  assign pend_place   = pend_place_q;

endmodule
