// Bound checker for the exception unit and its punt queue.
module cal_exception_chk
  import cal_pkg::*;
#(
    parameter int unsigned EVENTS = 3,
    parameter int unsigned OUTCOME_PTR_W = 4,
    parameter int unsigned OUTCOME_DEPTH = 8,
    parameter int unsigned PLACE_W = 11,
    parameter int unsigned STAGES = 4
) (
    input logic clk,
    input logic rst,

    // punt port
    input cal_seg_t  [SEGS-1:0] punt_seg,
    input cal_meta_t [SEGS-1:0] punt_meta,
    input logic                 punt_ready,

    // queue pointers
    input logic [$clog2(PUNT_BEATS):0] wr_ptr,
    input logic [$clog2(PUNT_BEATS):0] rel_ptr,
    input logic [$clog2(PUNT_BEATS):0] rd_ptr,

    // attribution
    input logic [       EVENTS-1:0]       event_valid,
    input logic [       EVENTS-1:0]       event_forward,
    input logic [       EVENTS-1:0]       event_upstream,
    input logic [       EVENTS-1:0]       event_named,
    input logic [ NUM_COUNTERS-1:0]       event_hit      [EVENTS],
    input logic                           outcome_missing,
    input logic [OUTCOME_PTR_W-1:0]       outcome_level,
    input logic [ NUM_COUNTERS-1:0][63:0] counter,

    // event inputs
    input cal_event_t [EVENTS-1:0] end_event,
    input logic                    input_valid,
    input cal_cause_e              input_cause,
    input logic       [ SEQ_W-1:0] input_place,

    // sticky
    input logic                     pend_valid,
    input logic       [PLACE_W-1:0] pend_place,
    input logic       [PLACE_W-1:0] ended,
    input logic                     edit_first,
    input logic                     take_input,
    input logic                     sticky_valid,
    input cal_cause_e               sticky_cause,
    input logic                     sticky_clear
);

  localparam int unsigned MAX_STARTS = 2;
  localparam int unsigned PTR_W = $clog2(PUNT_BEATS) + 1;

  // Frames in flight, plus those the editor holds and the event pipeline carries
  localparam int unsigned PLACE_BOUND = MAX_IN_FLIGHT + 64;

  initial begin
    place_width :
    assert (PLACE_BOUND + EVENTS < 2 ** (PLACE_W - 1))
    else $error("places of %0d bits cannot order a lead of %0d frames", PLACE_W, PLACE_BOUND);
  end

  logic [SEGS-1:0] punt_valid;
  logic [SEGS-1:0] punt_start;
  logic            punt_beat;
  logic            punt_frame_open;
  logic            punt_framing_error;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      punt_valid[s] = punt_seg[s].valid;
      punt_start[s] = punt_seg[s].valid && punt_seg[s].start;
    end
  end

  assign punt_beat = |punt_valid;

  // PUNT PORT CONTRACT
  punt_beat_held :
  assert property (@(posedge clk) disable iff (rst) punt_beat && !punt_ready |=> $stable(
      punt_seg
  ) && $stable(
      punt_meta
  ))
  else $error("punt beat changed while not ready");

  punt_two_starts :
  assert property (@(posedge clk) disable iff (rst) $countones(punt_start) <= MAX_STARTS)
  else $error("more than two starts on the punt port");

  for (genvar s = 0; s < SEGS; s++) begin : g_lane
    punt_start_cause :
    assert property (@(posedge clk) disable iff (rst) punt_start[s] |-> cause_action(
        cal_cause_e'(punt_meta[s].cause)
    ) == ACT_PUNT)
    else $error("punt start segment %0d without a punt cause", s);

    punt_end_clean :
    assert property (@(posedge clk) disable iff (rst)
      punt_seg[s].valid && punt_seg[s].eop |-> !punt_seg[s].error)
    else $error("punt port released a frame that ends with error");
  end

  // Frames on the punt port open and close in order across transferred beats
  always_ff @(posedge clk) begin
    if (rst) begin
      punt_frame_open <= 1'b0;
    end else if (punt_beat && punt_ready) begin
      logic open;
      open = punt_frame_open;
      for (int s = 0; s < SEGS; s++) begin
        if (punt_seg[s].valid) begin
          if (punt_seg[s].start) begin
            open = 1'b1;
          end
          if (punt_seg[s].eop) begin
            open = 1'b0;
          end
        end
      end
      punt_frame_open <= open;
    end
  end

  always_comb begin
    logic open;
    open               = punt_frame_open;
    punt_framing_error = 1'b0;
    for (int s = 0; s < SEGS; s++) begin
      if (punt_seg[s].valid) begin
        if (punt_seg[s].start == open) begin
          punt_framing_error = 1'b1;
        end
        open = !punt_seg[s].eop;
      end
    end
  end

  punt_framing :
  assert property (@(posedge clk) disable iff (rst) punt_beat |-> !punt_framing_error)
  else $error("punt port frame starts inside a frame or continues outside one");

  // QUEUE CAPACITY
  queue_capacity :
  assert property (@(posedge clk) disable iff (rst) (wr_ptr - rd_ptr) <= PTR_W'(PUNT_BEATS))
  else $error("punt queue holds more than %0d rows", PUNT_BEATS);

  queue_release_order :
  assert property (@(posedge clk) disable iff (rst) (rel_ptr - rd_ptr) <= (wr_ptr - rd_ptr))
  else $error("punt queue released rows that were never written");

  // PUNT OUTCOMES
  outcome_present :
  assert property (@(posedge clk) disable iff (rst) !outcome_missing)
  else $error("punt event arrived before its frame end on the punt lanes");

  outcome_bounded :
  assert property (@(posedge clk) disable iff (rst) outcome_level <= OUTCOME_PTR_W'(OUTCOME_DEPTH))
  else $error("punt outcome record overflowed");

  // ATTRIBUTION
  for (genvar i = 0; i < EVENTS; i++) begin : g_event
    one_cause_per_event :
    assert property (@(posedge clk) disable iff (rst) event_valid[i] |-> $onehot(event_hit[i]))
    else $error("event %0d does not name exactly one counter", i);

    no_cause_without_event :
    assert property (@(posedge clk) disable iff (rst) !event_valid[i] |-> event_hit[i] == '0)
    else $error("counter hit without an event in slot %0d", i);

    forward_only_in_forwarded :
    assert property (@(posedge clk) disable iff (rst)
      event_valid[i] && event_hit[i][CNT_FORWARDED] |-> event_forward[i])
    else $error("a discarded frame in slot %0d was counted as forwarded", i);

    named_when_counted_as_cause :
    assert property (@(posedge clk) disable iff (rst)
      event_valid[i] |-> event_named[i] == !event_hit[i][CNT_FORWARDED])
    else $error("event %0d named for STICKY disagrees with its counter", i);

    upstream_only_forwarded :
    assert property (@(posedge clk) disable iff (rst)
      event_upstream[i] |-> event_valid[i] && event_hit[i][CNT_FORWARDED])
    else $error("upstream error counted for a frame not forwarded in slot %0d", i);
  end

  // COUNTERS
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    counter_never_decreases :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) |-> counter[c] >= $past(
        counter[c]
    ))
    else $error("counter %0d decreased", c);
  end

  // STICKY
  sticky_set_only_when_clear :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && $past(
      sticky_valid
  ) && !$past(
      sticky_clear
  ) |-> sticky_valid && $stable(
      sticky_cause
  ))
  else $error("sticky cause changed while set");

  // FRAME NUMBERS AND PLACES
  // The unit numbers frame ends by counting them, and compares places on their low bits only.
  logic [  SEQ_W-1:0] ends_seen_q;
  logic [  SEQ_W-1:0] ends_next;
  logic [  SEQ_W-1:0] last_place_q;
  logic [ EVENTS-1:0] end_number_ok;
  logic [  SEQ_W-1:0] place_step;
  logic [  SEQ_W-1:0] place_lead;
  logic [PLACE_W-1:0] pend_lead;
  logic [PLACE_W-1:0] ends_history  [STAGES];

  assign place_step = input_place - last_place_q;
  assign place_lead = input_place - ends_seen_q;
  assign pend_lead  = pend_place - ended + PLACE_W'(EVENTS - 1);

  always_comb begin
    ends_next = ends_seen_q;
    for (int i = 0; i < EVENTS; i++) begin
      end_number_ok[i] = !end_event[i].valid || end_event[i].seq == ends_next;
      if (end_event[i].valid) begin
        ends_next = ends_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ends_seen_q  <= '0;
      last_place_q <= '0;
      ends_history <= '{default: '0};
    end else begin
      ends_seen_q     <= ends_next;
      ends_history[0] <= ends_seen_q[PLACE_W-1:0];
      for (int k = 1; k < STAGES; k++) begin
        ends_history[k] <= ends_history[k-1];
      end
      if (input_valid) begin
        last_place_q <= input_place;
      end
    end
  end

  // The unit's count includes an end once it has left the event pipeline and the stage after it
  ended_count :
  assert property (@(posedge clk) disable iff (rst) ended == ends_history[STAGES-1])
  else $error("unit counts %0d frames ended, expected %0d", ended, ends_history[STAGES-1]);

  end_numbers_counted :
  assert property (@(posedge clk) disable iff (rst) &end_number_ok)
  else $error("frame end out of number order");

  input_place_order :
  assert property (@(posedge clk) disable iff (rst) input_valid |-> !place_step[SEQ_W-1])
  else $error("input cause at place %0d after one at place %0d", input_place, last_place_q);

  input_place_ahead :
  assert property (@(posedge clk) disable iff (rst)
    input_valid |-> place_lead <= SEQ_W'(PLACE_BOUND))
  else $error("input cause at place %0d named after frame %0d ended", input_place, ends_seen_q - 1);

  input_cause_kind :
  assert property (@(posedge clk) disable iff (rst)
    input_valid |-> input_cause inside {CAUSE_CONTRACT, CAUSE_OVERFLOW})
  else $error("input cause %0d is neither CONTRACT nor OVERFLOW", input_cause);

  // STICKY ORDER
  // A pending cause is checked against the frames ended through the beat now in the last stage,
  // and is taken in the cycle the count reaches its place. That beat may end up to EVENTS frames,
  // so the count may then pass the place by EVENTS - 1, which pend_lead is offset by.
  pending_within_bound :
  assert property (@(posedge clk) disable iff (rst)
    pend_valid |-> pend_lead <= PLACE_W'(PLACE_BOUND + EVENTS - 1))
  else $error("pending input cause at place %0d with %0d frames ended", pend_place, ended);

  pending_taken_when_reached :
  assert property (@(posedge clk) disable iff (rst)
    pend_valid && pend_lead <= PLACE_W'(EVENTS - 1) && !sticky_clear |-> edit_first || take_input)
  else $error("input cause at place %0d kept pending after its frames ended", pend_place);

  pending_only_while_clear :
  assert property (@(posedge clk) disable iff (rst) pend_valid |-> !sticky_valid)
  else $error("input cause pending while STICKY is set");

  c_edit_before_pending :
  cover property (@(posedge clk) disable iff (rst) pend_valid && edit_first && !sticky_clear);

  c_pending_taken :
  cover property (@(posedge clk) disable iff (rst) pend_valid && take_input && !sticky_clear);

  sticky_names_a_cause :
  assert property (@(posedge clk) disable iff (rst) sticky_valid |-> sticky_cause != CAUSE_NONE)
  else $error("sticky set without a cause");

endmodule
