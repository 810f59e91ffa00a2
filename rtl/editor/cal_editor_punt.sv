// Punt lanes and frame end events, each punt end in the same cycle as its event.
module cal_editor_punt
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    advance,
    input  cal_lane_t  [ LANES-1:0] lanes,
    input  logic       [ LANES-1:0] lane_punt,
    input  cal_frame_t [FRAMES-1:0] frames,
    input  cal_event_t [EVENTS-1:0] events,
    output cal_seg_t   [  SEGS-1:0] punt_seg,
    output cal_meta_t  [  SEGS-1:0] punt_meta,
    output cal_event_t [EVENTS-1:0] events_out
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned EVENT_PTR_W = $clog2(EVENT_DEPTH);
  localparam int unsigned EVENT_LEVEL_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENTS + 1);
  localparam int unsigned STARTS_W = $clog2(MAX_OUT_STARTS + 1);
  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);
  localparam int unsigned MOST_ENDS = SEGS - 1;  // only the first segment ends an older frame

  // Event as held in the queue
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    cal_action_e      action;
    cal_cause_e       cause;
    cal_abort_e       abort_kind;
    logic             mac_error;
  } held_event_t;

  // PUNT LANE AND EVENT REGISTER
  // The steering stage holds its beat while advance is low, so its lanes and events count only
  // in a cycle with advance. Events are registered here with the punt lanes and enter the queue
  // in the same cycle as their segments enter the buffer, so an event waits behind a punt event
  // only while that frame's end is really queued.
  cal_punt_seg_t [       LANES-1:0]             slot_next;
  logic          [       LANES-1:0][RANK_W-1:0] rank_next;
  logic          [LANE_COUNT_W-1:0]             count_next;
  logic          [       LANES-1:0]             slot_valid;
  cal_punt_seg_t [       LANES-1:0]             slots;
  logic          [       LANES-1:0][RANK_W-1:0] ranks;
  logic          [LANE_COUNT_W-1:0]             count;
  logic          [      EVENTS-1:0]             stage_valid;
  held_event_t   [      EVENTS-1:0]             stage_event;

  always_comb begin
    count_next = '0;
    for (int p = 0; p < LANES; p++) begin
      slot_next[p]       = '0;
      slot_next[p].start = lanes[p].start;
      slot_next[p].eop   = lanes[p].last;
      slot_next[p].empty = lanes[p].empty;
      slot_next[p].error = lanes[p].error;
      slot_next[p].port  = lanes[p].port;
      slot_next[p].data  = lanes[p].data;
      if (lanes[p].start) begin
        slot_next[p].cause = pick_frame(frames, lanes[p].frame).cause;
      end
      rank_next[p] = RANK_W'(count_next);
      count_next   = count_next + LANE_COUNT_W'(lane_punt[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_valid  <= '0;
      count       <= '0;
      stage_valid <= '0;
    end else begin
      slot_valid <= advance ? lane_punt : '0;
      count      <= advance ? count_next : '0;
      for (int e = 0; e < EVENTS; e++) begin
        stage_valid[e] <= advance && events[e].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    slots <= slot_next;
    ranks <= rank_next;
    for (int e = 0; e < EVENTS; e++) begin
      stage_event[e] <= '{
          seq: events[e].seq,
          action: events[e].action,
          cause: events[e].cause,
          abort_kind: events[e].abort,
          mac_error: events[e].mac_error
      };
    end
  end

  // SEGMENT BUFFER
  logic          [   SEGS-1:0][PUNT_SEG_W-1:0] head_bits;
  cal_punt_seg_t [   SEGS-1:0]                 head;
  logic          [LEVEL_W-1:0]                 level;
  logic          [ TAKE_W-1:0]                 take;

  cal_editor_segbuf #(
      .DEPTH (DEPTH),
      .INPUTS(LANES),
      .WIDTH (PUNT_SEG_W)
  ) u_buffer (
      .clk     (clk),
      .rst     (rst),
      .in_valid(slot_valid),
      .in_entry(slots),
      .in_rank (ranks),
      .in_count(COUNT_W'(count)),
      .take    (take),
      .head    (head_bits),
      .level   (level)
  );

  always_comb begin
    for (int l = 0; l < SEGS; l++) begin
      head[l] = cal_punt_seg_t'(head_bits[l]);
    end
  end

  // EVENT QUEUE
  held_event_t                     event_entry   [EVENT_DEPTH];
  logic        [  EVENT_PTR_W-1:0] event_head;
  logic        [  EVENT_PTR_W-1:0] event_tail;
  logic        [EVENT_LEVEL_W-1:0] event_level;
  logic        [EVENT_COUNT_W-1:0] event_written;
  logic        [EVENT_COUNT_W-1:0] event_taken;

  // Only the low bits of a pointer sum address the queue
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [EVENT_PTR_W-1:0] event_wrap(input int unsigned value);
    return value[EVENT_PTR_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Valid events of a beat always come first
  always_comb begin
    event_written = '0;
    for (int e = 0; e < EVENTS; e++) begin
      event_written = event_written + EVENT_COUNT_W'(stage_valid[e]);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < EVENTS; e++) begin
      if (stage_valid[e]) begin
        event_entry[event_wrap(32'(event_tail)+e)] <= stage_event[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      event_head  <= '0;
      event_tail  <= '0;
      event_level <= '0;
    end else begin
      event_head  <= event_wrap(32'(event_head) + 32'(event_taken));
      event_tail  <= event_wrap(32'(event_tail) + 32'(event_written));
      event_level <= event_level + EVENT_LEVEL_W'(event_written) - EVENT_LEVEL_W'(event_taken);
    end
  end

  // BEAT AND EVENT SELECTION
  // Segments follow the start rule first. Events then leave in order, a punt event only with
  // its end segment, and the segments stop before any end whose event cannot leave. The event
  // choice is worked out for every number of ends the segments could offer, and the segment
  // choice for every number of punt events, so that each count only selects.
  held_event_t [ EVENTS-1:0]                    event_head_entry;
  logic        [   SEGS-1:0]                    window;
  logic        [ TAKE_W-1:0]                    ends_ready;
  logic        [MOST_ENDS:0][EVENT_COUNT_W-1:0] taken_for;
  logic        [MOST_ENDS:0][       TAKE_W-1:0] punts_for;
  logic        [MOST_ENDS:0][         SEGS-1:0] before_end;
  logic        [ TAKE_W-1:0]                    punt_events;
  logic        [   SEGS-1:0]                    used;
  logic        [ TAKE_W-1:0]                    fit;

  always_comb begin
    for (int e = 0; e < EVENTS; e++) begin
      event_head_entry[e] = event_entry[event_wrap(32'(event_head)+e)];
    end
  end

  // Head segments inside the level and before a third start
  always_comb begin
    logic [STARTS_W-1:0] starts;
    logic                open;
    starts     = '0;
    open       = 1'b1;
    ends_ready = '0;
    for (int l = 0; l < SEGS; l++) begin
      if (LEVEL_W'(l) >= level || (head[l].start && starts == STARTS_W'(MAX_OUT_STARTS))) begin
        open = 1'b0;
      end
      window[l]  = open;
      starts     = starts + STARTS_W'(head[l].start);
      ends_ready = ends_ready + TAKE_W'(open && head[l].eop);
    end
  end

  // Window segments before the (k + 1)-th end, for each k
  always_comb begin
    for (int k = 0; k <= MOST_ENDS; k++) begin
      logic [TAKE_W-1:0] ends_seen;
      ends_seen = '0;
      for (int l = 0; l < SEGS; l++) begin
        ends_seen        = ends_seen + TAKE_W'(head[l].eop);
        before_end[k][l] = window[l] && ends_seen <= TAKE_W'(k);
      end
    end
  end

  // Events taken and punt events among them, for each number of ends offered
  always_comb begin
    for (int r = 0; r <= MOST_ENDS; r++) begin
      logic stop;
      logic punt;
      taken_for[r] = '0;
      punts_for[r] = '0;
      stop         = 1'b0;
      for (int e = 0; e < EVENTS; e++) begin
        punt = event_head_entry[e].action == ACT_PUNT;
        if (EVENT_LEVEL_W'(e) >= event_level || (punt && punts_for[r] == TAKE_W'(r))) begin
          stop = 1'b1;
        end
        if (!stop) begin
          taken_for[r] = taken_for[r] + 1'b1;
          punts_for[r] = punts_for[r] + TAKE_W'(punt);
        end
      end
    end
  end

  always_comb begin
    case (ends_ready)
      TAKE_W'(0): begin
        event_taken = taken_for[0];
        punt_events = punts_for[0];
      end
      TAKE_W'(1): begin
        event_taken = taken_for[1];
        punt_events = punts_for[1];
      end
      TAKE_W'(2): begin
        event_taken = taken_for[2];
        punt_events = punts_for[2];
      end
      default: begin
        event_taken = taken_for[MOST_ENDS];
        punt_events = punts_for[MOST_ENDS];
      end
    endcase
  end

  always_comb begin
    case (punt_events)
      TAKE_W'(0): used = before_end[0];
      TAKE_W'(1): used = before_end[1];
      TAKE_W'(2): used = before_end[2];
      default:    used = before_end[MOST_ENDS];
    endcase
  end

  // The segments used are always the first ones
  always_comb begin
    fit = '0;
    for (int l = 0; l < SEGS; l++) begin
      if (used[l]) begin
        fit = TAKE_W'(l + 1);
      end
    end
  end

  assign take = fit;

  // OUTPUT REGISTERS
  logic        [  SEGS-1:0]              seg_valid_q;
  logic        [  SEGS-1:0]              seg_start_q;
  logic        [  SEGS-1:0]              seg_eop_q;
  logic        [  SEGS-1:0][EMPTY_W-1:0] seg_empty_q;
  logic        [  SEGS-1:0]              seg_error_q;
  logic        [  SEGS-1:0][ PORT_W-1:0] seg_port_q;
  cal_cause_e  [  SEGS-1:0]              seg_cause_q;
  logic        [  SEGS-1:0][  SEG_W-1:0] seg_data_q;
  logic        [EVENTS-1:0]              event_valid_q;
  held_event_t [EVENTS-1:0]              event_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      seg_valid_q   <= '0;
      seg_start_q   <= '0;
      seg_eop_q     <= '0;
      seg_empty_q   <= '0;
      seg_error_q   <= '0;
      seg_port_q    <= '0;
      event_valid_q <= '0;
      event_q       <= '0;
      for (int l = 0; l < SEGS; l++) begin
        seg_cause_q[l] <= CAUSE_NONE;
      end
    end else begin
      for (int l = 0; l < SEGS; l++) begin
        seg_valid_q[l] <= used[l];
        seg_start_q[l] <= used[l] && head[l].start;
        seg_eop_q[l]   <= used[l] && head[l].eop;
        seg_empty_q[l] <= used[l] ? head[l].empty : '0;
        seg_error_q[l] <= used[l] && head[l].error;
        seg_port_q[l]  <= used[l] ? head[l].port : '0;
        seg_cause_q[l] <= used[l] ? head[l].cause : CAUSE_NONE;
      end
      for (int e = 0; e < EVENTS; e++) begin
        logic sent;
        sent = EVENT_COUNT_W'(e) < event_taken;
        event_valid_q[e] <= sent;
        event_q[e]       <= sent ? event_head_entry[e] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < SEGS; l++) begin
      seg_data_q[l] <= head[l].data;
    end
  end

  always_comb begin
    for (int l = 0; l < SEGS; l++) begin
      punt_seg[l].valid  = seg_valid_q[l];
      punt_seg[l].start  = seg_start_q[l];
      punt_seg[l].eop    = seg_eop_q[l];
      punt_seg[l].empty  = seg_empty_q[l];
      punt_seg[l].error  = seg_error_q[l];
      punt_seg[l].port   = seg_port_q[l];
      punt_seg[l].data   = seg_data_q[l];
      punt_meta[l]       = '0;
      punt_meta[l].cause = seg_cause_q[l];
    end
    for (int e = 0; e < EVENTS; e++) begin
      events_out[e].valid     = event_valid_q[e];
      events_out[e].seq       = event_q[e].seq;
      events_out[e].action    = event_q[e].action;
      events_out[e].cause     = event_q[e].cause;
      events_out[e].abort     = event_q[e].abort_kind;
      events_out[e].mac_error = event_q[e].mac_error;
    end
  end

endmodule
