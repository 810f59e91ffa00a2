// Steers each data buffer segment to forward, punt or drop, in frame order.
module cal_editor_steer
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic advance,

    // DATA BUFFER AND RESULTS
    input  logic                          dbuf_valid,
    input  cal_dseg_t   [       SEGS-1:0] dbuf_seg,
    output logic                          dbuf_pop,
    input  logic        [BEAT_STARTS-1:0] result_valid,
    input  cal_result_t [BEAT_STARTS-1:0] result_res,
    output logic        [BEAT_STARTS-1:0] result_pop,
    input  logic        [      TTL_W-1:0] pipe_ttl,

    // STEERED BEAT
    output cal_lane_t  [ LANES-1:0]              lanes,
    output logic       [ LANES-1:0][CARRY_W-1:0] carries,    // top bytes of the previous segment
    output cal_ahead_t [ LANES-1:0]              aheads,
    output logic       [ LANES-1:0]              lane_main,
    output logic       [ LANES-1:0]              lane_punt,
    output cal_frame_t [FRAMES-1:0]              frames,
    output cal_event_t [EVENTS-1:0]              events
);

  localparam int unsigned SEG_IDX_W = $clog2(SEGS);
  localparam int unsigned STARTS_W = $clog2(SEGS + 1);
  localparam int unsigned SHORT_EMPTY = SEG_BYTES - AHEAD_BYTES;
  localparam int unsigned EVENT_SLOT_W = $clog2(LANES + 1);

  // ACCEPT
  logic [    SEGS-1:0] head_start;
  logic [STARTS_W-1:0] head_starts;
  logic                results_ready;

  always_comb begin
    head_starts = '0;
    for (int s = 0; s < SEGS; s++) begin
      head_start[s] = dbuf_seg[s].seg.valid && dbuf_seg[s].seg.start;
      head_starts   = head_starts + STARTS_W'(head_start[s]);
    end
  end

  always_comb begin
    case (head_starts)
      STARTS_W'(0): results_ready = 1'b1;
      STARTS_W'(1): results_ready = result_valid[0];
      default:      results_ready = result_valid[0] && result_valid[1];
    endcase
  end

  assign dbuf_pop      = advance && dbuf_valid && results_ready;
  assign result_pop[0] = dbuf_pop && (head_starts != '0);
  assign result_pop[1] = dbuf_pop && (head_starts > STARTS_W'(1));

  // BEAT REGISTER
  logic                                          beat_valid;
  cal_dseg_t        [       SEGS-1:0]            beat;
  cal_edit_result_t [BEAT_STARTS-1:0]            beat_res;
  logic             [BEAT_STARTS-1:0][SEQ_W-1:0] beat_seq;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_valid <= 1'b0;
    end else if (advance) begin
      beat_valid <= dbuf_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (dbuf_pop) begin
      beat <= dbuf_seg;
      for (int r = 0; r < BEAT_STARTS; r++) begin
        beat_res[r] <= edit_result(result_res[r]);
        beat_seq[r] <= result_res[r].seq;
      end
    end
  end

  // FRAME PLANS
  cal_frame_t                          frame_first;
  cal_frame_t                          frame_second;
  cal_frame_t  [FRAMES-1:0]            frame_table;
  logic        [FRAMES-1:0][SEQ_W-1:0] seq_table;
  cal_action_e [FRAMES-1:0]            action_table;

  cal_editor_label u_label_first (
      .result  (beat_res[0]),
      .pipe_ttl(pipe_ttl),
      .frame   (frame_first)
  );

  cal_editor_label u_label_second (
      .result  (beat_res[1]),
      .pipe_ttl(pipe_ttl),
      .frame   (frame_second)
  );

  // HELD SEGMENT
  // The last segment seen of the open frame waits for the next one, so that an abort marker can
  // still make it the end of the frame.
  logic                     held;
  cal_frame_t               held_frame;
  logic       [  SEQ_W-1:0] held_seq;
  logic                     held_start;
  logic       [ PORT_W-1:0] held_port;
  logic       [INDEX_W-1:0] held_index;
  logic                     held_error;
  logic       [  SEG_W-1:0] held_data;
  logic       [CARRY_W-1:0] held_carry;

  always_comb begin
    frame_table[FRAME_OPEN]   = held_frame;
    frame_table[FRAME_FIRST]  = frame_first;
    frame_table[FRAME_SECOND] = frame_second;
    seq_table[FRAME_OPEN]     = held_seq;
    seq_table[FRAME_FIRST]    = beat_seq[0];
    seq_table[FRAME_SECOND]   = beat_seq[1];
    for (int f = 0; f < FRAMES; f++) begin
      action_table[f] = cause_action(frame_table[f].cause);
    end
  end

  // SEGMENT FLAGS
  logic       [SEGS-1:0] seg_valid;
  logic       [SEGS-1:0] seg_start;
  logic       [SEGS-1:0] seg_close;
  logic       [SEGS-1:0] seg_touch;
  cal_abort_e [SEGS-1:0] seg_kind;

  // A start closes an open frame even without a marker, as a contract abort.
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      seg_valid[s] = beat_valid && beat[s].seg.valid;
      seg_start[s] = seg_valid[s] && beat[s].seg.start;
      seg_close[s] = (beat_valid && beat[s].abort != ABORT_NONE) || seg_start[s];
      seg_kind[s]  = (beat[s].abort != ABORT_NONE) ? beat[s].abort : ABORT_CONTRACT;
      seg_touch[s] = seg_valid[s] || seg_close[s];
    end
  end

  // FRAME MEMBERSHIP
  // Position 0 is the held segment and position s + 1 is segment s of the beat.
  logic       [LANES-1:0]                pos_member;
  logic       [LANES-1:0]                pos_eop;
  logic       [LANES-1:0]                pos_has_next;
  logic       [LANES-1:0][SEG_IDX_W-1:0] pos_next;
  logic       [LANES-1:0]                pos_closed;
  logic       [LANES-1:0]                pos_follow;
  logic       [LANES-1:0]                pos_keep;
  logic       [LANES-1:0]                pos_last;
  cal_abort_e [LANES-1:0]                pos_abort;

  always_comb begin
    logic open;
    open          = held;
    pos_member[0] = held;
    pos_eop[0]    = 1'b0;
    for (int s = 0; s < SEGS; s++) begin
      if (seg_close[s]) begin
        open = 1'b0;
      end
      pos_member[s+1] = seg_valid[s] && (seg_start[s] || open);
      pos_eop[s+1]    = beat[s].seg.eop;
      if (pos_member[s+1]) begin
        open = !beat[s].seg.eop;
      end
    end
  end

  // Next segment or marker after each position
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      pos_has_next[p] = 1'b0;
      pos_next[p]     = '0;
      for (int s = SEGS - 1; s >= p; s--) begin
        if (seg_touch[s]) begin
          pos_has_next[p] = 1'b1;
          pos_next[p]     = SEG_IDX_W'(s);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      logic open_after;
      open_after    = pos_member[p] && !pos_eop[p];
      pos_closed[p] = open_after && pos_has_next[p] && seg_close[pos_next[p]];
      pos_follow[p] = open_after && pos_has_next[p] && !seg_close[pos_next[p]];
      pos_keep[p]   = open_after && !pos_has_next[p];
      pos_last[p]   = pos_member[p] && (pos_eop[p] || pos_closed[p]);
      pos_abort[p]  = pos_closed[p] ? seg_kind[pos_next[p]] : ABORT_NONE;
    end
  end

  // RUNNING FRAME STATE
  logic           [LANES-1:0][INDEX_W-1:0] pos_index;
  logic           [LANES-1:0]              pos_error;
  logic           [LANES-1:0][CARRY_W-1:0] pos_carry;
  cal_frame_sel_e [LANES-1:0]              pos_frame;

  always_comb begin
    logic           [INDEX_W-1:0] run_index;
    logic                         run_error;
    logic           [CARRY_W-1:0] run_carry;
    cal_frame_sel_e               run_frame;
    logic                         seen_start;

    pos_index[0] = held_index;
    pos_error[0] = held_error;
    pos_carry[0] = held_carry;
    pos_frame[0] = FRAME_OPEN;
    run_index    = held_index;
    run_error    = held_error;
    run_carry    = held_data[SEG_W-1-:CARRY_W];
    run_frame    = FRAME_OPEN;
    seen_start   = 1'b0;

    for (int s = 0; s < SEGS; s++) begin
      pos_carry[s+1] = run_carry;
      if (seg_start[s]) begin
        pos_frame[s+1] = seen_start ? FRAME_SECOND : FRAME_FIRST;
        pos_index[s+1] = INDEX_FIRST;
        pos_error[s+1] = beat[s].seg.error;
        seen_start     = 1'b1;
      end else begin
        pos_frame[s+1] = run_frame;
        pos_index[s+1] = (run_index == INDEX_FIRST) ? INDEX_SECOND : INDEX_LATER;
        pos_error[s+1] = run_error || beat[s].seg.error;
      end
      if (pos_member[s+1]) begin
        run_index = pos_index[s+1];
        run_error = pos_error[s+1];
        run_carry = beat[s].seg.data[SEG_W-1-:CARRY_W];
        run_frame = pos_frame[s+1];
      end
    end
  end

  // LANES
  cal_lane_t   [LANES-1:0] lane_next;
  logic        [LANES-1:0] main_next;
  logic        [LANES-1:0] punt_next;
  cal_action_e [LANES-1:0] pos_action;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      logic released;

      case (pos_frame[p])
        FRAME_FIRST:  pos_action[p] = action_table[FRAME_FIRST];
        FRAME_SECOND: pos_action[p] = action_table[FRAME_SECOND];
        default:      pos_action[p] = action_table[FRAME_OPEN];
      endcase
      released           = pos_member[p] && !pos_keep[p];
      main_next[p]       = released && (pos_action[p] == ACT_FORWARD);
      punt_next[p]       = released && (pos_action[p] == ACT_PUNT);

      lane_next[p]       = '0;
      lane_next[p].last  = pos_last[p];
      lane_next[p].error = pos_last[p] && (pos_error[p] || pos_closed[p]);
      lane_next[p].index = pos_index[p];
      lane_next[p].frame = pos_frame[p];

      if (p == 0) begin
        lane_next[p].start = held_start;
        lane_next[p].port  = held_port;
        lane_next[p].data  = held_data;
      end else begin
        lane_next[p].start = seg_start[p-1];
        lane_next[p].port  = beat[p-1].seg.port;
        lane_next[p].data  = beat[p-1].seg.data;
        lane_next[p].empty = beat[p-1].seg.eop ? beat[p-1].seg.empty : '0;
      end
    end
  end

  // NEXT SEGMENTS
  // The last lane has no later segment in its beat, so it is released only as an end and its
  // shift reads nothing past it.
  cal_ahead_t [SEGS-1:0] ahead_next;

  always_comb begin
    for (int p = 0; p < SEGS; p++) begin
      int unsigned next;
      next = 32'(pos_next[p]);
      ahead_next[p].data = beat[next].seg.data[AHEAD_W-1:0];
      ahead_next[p].short_end = pos_follow[p] && beat[next].seg.eop &&
          (beat[next].seg.empty >= EMPTY_W'(SHORT_EMPTY));
      ahead_next[p].empty = beat[next].seg.empty;
      ahead_next[p].error = pos_error[next+1];
    end
  end

  // FRAME END EVENTS
  // Ends fill the event slots in lane order. A lane's slot is the number of ends before it, so
  // each slot is an AND-OR over the lanes. A beat closes at most three frames.
  cal_event_t [EVENTS-1:0] event_next;

  always_comb begin
    logic [EVENT_SLOT_W-1:0] slot;
    slot       = '0;
    event_next = '0;
    for (int p = 0; p < LANES; p++) begin
      cal_event_t lane_event;
      lane_event.valid     = 1'b1;
      lane_event.seq       = pick_seq(seq_table, pos_frame[p]);
      lane_event.action    = pos_action[p];
      lane_event.cause     = pick_frame(frame_table, pos_frame[p]).cause;
      lane_event.abort     = pos_abort[p];
      lane_event.mac_error = pos_error[p];
      for (int e = 0; e < EVENTS; e++) begin
        if (pos_last[p] && slot == EVENT_SLOT_W'(e)) begin
          event_next[e] = event_next[e] | lane_event;
        end
      end
      slot = slot + EVENT_SLOT_W'(pos_last[p]);
    end
  end

  // HELD SEGMENT UPDATE
  logic                 keep_new;
  logic [SEG_IDX_W-1:0] keep_seg;

  always_comb begin
    keep_new = 1'b0;
    keep_seg = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (pos_keep[s+1]) begin
        keep_new = 1'b1;
        keep_seg = SEG_IDX_W'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= 1'b0;
    end else if (advance && beat_valid) begin
      held <= keep_new || pos_keep[0];
    end
  end

  always_ff @(posedge clk) begin
    if (advance && keep_new) begin
      held_frame <= pick_frame(frame_table, pos_frame[keep_seg+1]);
      held_seq   <= pick_seq(seq_table, pos_frame[keep_seg+1]);
      held_start <= seg_start[keep_seg];
      held_port  <= beat[keep_seg].seg.port;
      held_index <= pos_index[keep_seg+1];
      held_error <= pos_error[keep_seg+1];
      held_data  <= beat[keep_seg].seg.data;
      held_carry <= pos_carry[keep_seg+1];
    end
  end

  // STEERED BEAT REGISTER
  always_ff @(posedge clk) begin
    if (rst) begin
      lane_main <= '0;
      lane_punt <= '0;
      for (int e = 0; e < EVENTS; e++) begin
        events[e].valid <= 1'b0;
      end
    end else if (advance) begin
      lane_main <= main_next;
      lane_punt <= punt_next;
      events    <= event_next;
    end
  end

  // Lane 1 follows the held segment, so its carry is the top of lane 0's data.
  logic       [LANES-2:0][CARRY_W-1:0] carry_q;
  cal_ahead_t [ SEGS-1:0]              ahead_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      lanes      <= lane_next;
      frames     <= frame_table;
      carry_q[0] <= pos_carry[0];
      for (int p = 2; p < LANES; p++) begin
        carry_q[p-1] <= pos_carry[p];
      end
      ahead_q <= ahead_next;
    end
  end

  always_comb begin
    carries[0] = carry_q[0];
    carries[1] = lanes[0].data[SEG_W-1-:CARRY_W];
    for (int p = 2; p < LANES; p++) begin
      carries[p] = carry_q[p-1];
    end
    for (int p = 0; p < SEGS; p++) begin
      aheads[p] = ahead_q[p];
    end
    aheads[LANES-1] = '0;
  end

endmodule
