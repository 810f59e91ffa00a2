// Exception unit: one cause per frame end, counters, sticky first cause and the punt queue.
module cal_exception
  import cal_pkg::*;
(
    input logic              clk,
    input logic              rst,
          cal_seg_bus_if.mon punt_lanes,
          cal_seg_bus_if.src punt_bus,
          cal_event_if.exc   events,
          cal_stat_if.exc    stat
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned INC_W = 4;
  localparam int unsigned OUTCOME_DEPTH = 8;
  localparam int unsigned OUTCOME_IDX_W = $clog2(OUTCOME_DEPTH);
  localparam int unsigned OUTCOME_PTR_W = OUTCOME_IDX_W + 1;

  // Places and frame numbers are compared by the sign of their difference on the low bits alone. A
  // pending place is ahead of the frames ended by at most the frames in flight and those in the
  // editor and the event pipeline, far below half the range of these bits.
  localparam int unsigned PLACE_W = 11;

  // Frame end event without the sequence number, which nothing here uses
  typedef struct packed {
    logic        valid;
    cal_action_e action;
    cal_cause_e  cause;
    cal_abort_e  abort_kind;
    logic        mac_error;
  } frame_end_t;

  typedef logic [PLACE_W-1:0] place_t;

  typedef struct packed {
    frame_end_t [EVENTS-1:0] ev;
    logic [REFUSED_W-1:0]    refused_contract;
    logic [REFUSED_W-1:0]    refused_overflow;
    logic [RUNS_W-1:0]       contract_events;
    logic                    input_valid;
    cal_cause_e              input_cause;
    place_t                  input_place;
  } event_beat_t;

  typedef struct packed {logic overflow;} outcome_t;

  typedef logic [OUTCOME_PTR_W-1:0] outcome_ptr_t;

  // PUNT QUEUE
  cal_cause_e   [        SEGS-1:0]                lane_cause;
  logic         [        SEGS-1:0]                end_valid;
  logic         [        SEGS-1:0]                end_overflow;

  // EVENT PIPELINE
  // verilator lint_off UNUSEDSIGNAL
  // Only the low bits of a place are compared
  logic         [       SEQ_W-1:0]                input_place;
  // verilator lint_on UNUSEDSIGNAL
  event_beat_t                                    event_in;
  event_beat_t                                    event_q         [       STAGES];
  event_beat_t                                    event_now;

  // PUNT OUTCOMES
  outcome_t                                       outcome         [OUTCOME_DEPTH];
  outcome_ptr_t                                   outcome_wr_ptr;
  outcome_ptr_t                                   outcome_rd_ptr;
  outcome_ptr_t                                   outcome_wr_next;
  outcome_ptr_t                                   outcome_rd_next;
  outcome_ptr_t                                   outcome_level;
  outcome_ptr_t [        SEGS-1:0]                outcome_slot;
  // Read only by the bound checker
  logic                                           outcome_missing;

  // ATTRIBUTION
  cal_cause_e   [      EVENTS-1:0]                event_cause;
  logic         [      EVENTS-1:0]                event_upstream;
  logic         [NUM_COUNTERS-1:0]                event_hit       [       EVENTS];
  logic         [NUM_COUNTERS-1:0][    INC_W-1:0] increment;
  logic         [NUM_COUNTERS-1:0][    INC_W-1:0] increment_q;

  // FIRST CAUSE OF THE CYCLE
  logic         [      EVENTS-1:0]                event_named;

  // COUNTERS
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic         [NUM_COUNTERS-1:0][COUNTER_W-1:0] counter;
  // verilator lint_on UNUSEDSIGNAL
  logic         [   COUNTER_W-1:0]                cnt_value_q;

  // STICKY FIRST CAUSE
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, under the names it binds
  place_t                                         ended_q;
  logic                                           pend_valid_q;
  place_t                                         pend_place_q;
  logic                                           edit_first;
  logic                                           take_input;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           sticky_valid_q;
  cal_cause_e                                     sticky_cause_q;

  // PUNT QUEUE
  // The queue registers the lanes after decoding them
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      lane_cause[s] = cal_cause_e'(punt_lanes.meta[s].cause);
    end
  end

  cal_punt_queue u_queue (
      .clk         (clk),
      .rst         (rst),
      .lane_seg    (punt_lanes.seg),
      .lane_cause  (lane_cause),
      .end_valid   (end_valid),
      .end_overflow(end_overflow),
      .punt_bus    (punt_bus)
  );

  // EVENT PIPELINE
  // Events wait one cycle longer than the punt outcome of their frame needs, so a punt event may
  // come one cycle before its end segment. Every source takes the same delay to keep the sticky
  // order across cycles.
  always_comb begin
    for (int i = 0; i < EVENTS; i++) begin
      event_in.ev[i] = '{
          valid: events.ev[i].valid,
          action: events.ev[i].action,
          cause: events.ev[i].cause,
          abort_kind: events.ev[i].abort,
          mac_error: events.ev[i].mac_error
      };
    end
    event_in.refused_contract = events.refused_contract;
    event_in.refused_overflow = events.refused_overflow;
    event_in.contract_events  = events.contract_events;
    event_in.input_valid      = events.input_valid;
    event_in.input_cause      = events.input_cause;
    event_in.input_place      = input_place[PLACE_W-1:0];
  end

  assign input_place = events.input_place;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int k = 0; k < STAGES; k++) begin
        event_q[k] <= '0;
      end
    end else begin
      event_q[0] <= event_in;
      for (int k = 1; k < STAGES; k++) begin
        event_q[k] <= event_q[k-1];
      end
    end
  end

  assign event_now = event_q[STAGES-1];

  // PUNT OUTCOMES
  always_comb begin
    outcome_ptr_t ptr;
    ptr = outcome_wr_ptr;
    for (int s = 0; s < SEGS; s++) begin
      outcome_slot[s] = ptr;
      if (end_valid[s]) begin
        ptr = ptr + 1'b1;
      end
    end
    outcome_wr_next = ptr;
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SEGS; s++) begin
      if (end_valid[s]) begin
        outcome[outcome_slot[s][OUTCOME_IDX_W-1:0]] <= '{overflow: end_overflow[s]};
      end
    end
  end

  assign outcome_level = outcome_wr_ptr - outcome_rd_ptr;

  // ATTRIBUTION
  always_comb begin
    outcome_ptr_t ptr;
    outcome_ptr_t taken;

    ptr             = outcome_rd_ptr;
    taken           = '0;
    outcome_missing = 1'b0;

    for (int i = 0; i < EVENTS; i++) begin
      frame_end_t ev;
      outcome_t   punt_outcome;

      ev                = event_now.ev[i];
      punt_outcome      = outcome[ptr[OUTCOME_IDX_W-1:0]];
      event_cause[i]    = CAUSE_NONE;
      event_upstream[i] = 1'b0;

      if (ev.valid && ev.action == ACT_PUNT) begin
        outcome_missing = outcome_missing || (taken >= outcome_level);
        ptr             = ptr + 1'b1;
        taken           = taken + 1'b1;
      end

      if (ev.valid) begin
        if (ev.abort_kind == ABORT_CONTRACT) begin
          event_cause[i] = CAUSE_CONTRACT;
        end else if (ev.abort_kind == ABORT_OVERFLOW) begin
          event_cause[i] = CAUSE_OVERFLOW;
        end else if (ev.action == ACT_FORWARD) begin
          event_upstream[i] = ev.mac_error;
        end else if (ev.mac_error) begin
          event_cause[i] = CAUSE_MAC_ERROR;
        end else if (ev.action == ACT_PUNT && punt_outcome.overflow) begin
          event_cause[i] = CAUSE_PUNT_OVERFLOW;
        end else begin
          event_cause[i] = ev.cause;
        end
      end

      event_hit[i] = '0;
      if (ev.valid) begin
        event_hit[i][event_cause[i]] = 1'b1;
      end
    end

    outcome_rd_next = ptr;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      outcome_wr_ptr <= '0;
      outcome_rd_ptr <= '0;
    end else begin
      outcome_wr_ptr <= outcome_wr_next;
      outcome_rd_ptr <= outcome_rd_next;
    end
  end

  // INCREMENTS
  always_comb begin
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      increment[c] = '0;
      for (int i = 0; i < EVENTS; i++) begin
        increment[c] = increment[c] + INC_W'(event_hit[i][c]);
      end
    end
    for (int i = 0; i < EVENTS; i++) begin
      increment[CNT_UPSTREAM_ERROR] = increment[CNT_UPSTREAM_ERROR] + INC_W'(event_upstream[i]);
    end
    increment[CAUSE_CONTRACT] = increment[CAUSE_CONTRACT] + INC_W'(event_now.refused_contract);
    increment[CAUSE_OVERFLOW] = increment[CAUSE_OVERFLOW] + INC_W'(event_now.refused_overflow);
    increment[CNT_CONTRACT_EVENT] = INC_W'(event_now.contract_events);
  end

  // FIRST CAUSE OF THE CYCLE
  // Only a frame forwarded whole names no cause, which is known from the event alone, so the
  // number is picked without waiting for the punt outcome.
  always_comb begin
    for (int i = 0; i < EVENTS; i++) begin
      event_named[i] = event_now.ev[i].valid &&
          (event_now.ev[i].abort_kind != ABORT_NONE || event_now.ev[i].action != ACT_FORWARD);
    end
  end

  // COUNTERS
  always_ff @(posedge clk) begin
    if (rst) begin
      increment_q <= '0;
    end else begin
      increment_q <= increment;
    end
  end

  cal_event_counters #(
      .COUNTERS(NUM_COUNTERS),
      .INC_W   (INC_W),
      .CNT_W   (COUNTER_W)
  ) u_counters (
      .clk      (clk),
      .rst      (rst),
      .increment(increment_q),
      .sel      (stat.cnt_sel),
      .value    (cnt_value_q),
      .count    (counter)
  );

  assign stat.cnt_value = cnt_value_q;

  // STICKY FIRST CAUSE
  logic [ EVENTS-1:0] event_end_valid;
  logic [CAUSE_W-1:0] sticky_cause_bits;

  always_comb begin
    for (int i = 0; i < EVENTS; i++) begin
      event_end_valid[i] = event_now.ev[i].valid;
    end
  end

  cal_sticky_first #(
      .ENDS   (EVENTS),
      .CAUSE_W(CAUSE_W),
      .PLACE_W(PLACE_W)
  ) u_sticky (
      .clk         (clk),
      .rst         (rst),
      .end_valid   (event_end_valid),
      .end_named   (event_named),
      .end_cause   (event_cause),
      .input_valid (event_now.input_valid),
      .input_cause (event_now.input_cause),
      .input_place (event_now.input_place),
      .clear       (stat.sticky_clear),
      .sticky_valid(sticky_valid_q),
      .sticky_cause(sticky_cause_bits),
      .ended       (ended_q),
      .pend_valid  (pend_valid_q),
      .pend_place  (pend_place_q),
      .edit_first  (edit_first),
      .take_input  (take_input)
  );

  assign stat.sticky_valid = sticky_valid_q;
  assign sticky_cause_q = cal_cause_e'(sticky_cause_bits);
  assign stat.sticky_cause = sticky_cause_q;

endmodule
