// Bound checker for the exception unit and its punt queue.
module cal_exception_chk
  import cal_pkg::*;
#(
    parameter int unsigned EVENTS = 3,
    parameter int unsigned OUTCOME_PTR_W = 4,
    parameter int unsigned OUTCOME_DEPTH = 8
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
    input logic [ NUM_COUNTERS-1:0]       event_hit      [EVENTS],
    input logic                           outcome_missing,
    input logic [OUTCOME_PTR_W-1:0]       outcome_level,
    input logic [ NUM_COUNTERS-1:0][63:0] counter,

    // sticky
    input logic       sticky_valid,
    input cal_cause_e sticky_cause,
    input logic       sticky_clear
);

  localparam int unsigned MAX_STARTS = 2;
  localparam int unsigned PTR_W = $clog2(PUNT_BEATS) + 1;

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

    upstream_only_forwarded :
    assert property (@(posedge clk) disable iff (rst)
      event_upstream[i] |-> event_valid[i] && event_hit[i][CNT_FORWARDED])
    else $error("upstream error counted for a frame not forwarded in slot %0d", i);
  end

  // COUNTERS
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    counter_never_decreases :
    assert property (@(posedge clk) disable iff (rst)
      !$past(rst) |-> counter[c] >= $past(counter[c]))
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

  sticky_names_a_cause :
  assert property (@(posedge clk) disable iff (rst) sticky_valid |-> sticky_cause != CAUSE_NONE)
  else $error("sticky set without a cause");

endmodule
