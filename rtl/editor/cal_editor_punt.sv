// Punt lanes and frame end events, each punt end in the same cycle as its event.
module cal_editor_punt
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    advance,
    input  cal_lane_t  [ LANES-1:0] lanes,
    input  cal_frame_t [FRAMES-1:0] frames,
    input  cal_event_t [EVENTS-1:0] events,
    output cal_seg_t   [  SEGS-1:0] punt_seg,
    output cal_meta_t  [  SEGS-1:0] punt_meta,
    output cal_event_t [EVENTS-1:0] events_out,
    output logic                    room
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned EVENT_PTR_W = $clog2(EVENT_DEPTH);
  localparam int unsigned EVENT_LEVEL_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENTS + 1);
  localparam int unsigned STARTS_W = 2;

  // PUNT LANE REGISTER
  cal_out_seg_t [  LANES-1:0]             slot_next;
  logic         [  LANES-1:0][RANK_W-1:0] rank_next;
  logic         [COUNT_W-1:0]             count_next;
  cal_out_seg_t [  LANES-1:0]             slot_q;
  logic         [  LANES-1:0]             valid_q;
  logic         [  LANES-1:0][RANK_W-1:0] rank_q;
  logic         [COUNT_W-1:0]             count_q;
  cal_out_seg_t [  LANES-1:0]             slots;

  always_comb begin
    count_next = '0;
    for (int p = 0; p < LANES; p++) begin
      slot_next[p]           = '0;
      slot_next[p].seg.valid = lanes[p].punt;
      slot_next[p].seg.start = lanes[p].start;
      slot_next[p].seg.eop   = lanes[p].last;
      slot_next[p].seg.empty = lanes[p].empty;
      slot_next[p].seg.error = lanes[p].error;
      slot_next[p].seg.port  = lanes[p].port;
      slot_next[p].seg.data  = lanes[p].data;
      if (lanes[p].start) begin
        slot_next[p].meta.cause = pick_frame(frames, lanes[p].frame).cause;
      end
      rank_next[p] = RANK_W'(count_next);
      count_next   = count_next + COUNT_W'(lanes[p].punt);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
      count_q <= '0;
    end else if (advance) begin
      for (int p = 0; p < LANES; p++) begin
        valid_q[p] <= lanes[p].punt;
      end
      count_q <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      slot_q <= slot_next;
      rank_q <= rank_next;
    end
  end

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      slots[p]           = slot_q[p];
      slots[p].seg.valid = valid_q[p];
    end
  end

  // SEGMENT BUFFER
  cal_out_seg_t [   SEGS-1:0] head;
  logic         [LEVEL_W-1:0] level;
  logic         [ TAKE_W-1:0] take;
  logic                       segs_room;

  cal_editor_segbuf #(
      .DEPTH (DEPTH),
      .INPUTS(LANES),
      .MOST  (PUNT_MOST)
  ) u_buffer (
      .clk     (clk),
      .rst     (rst),
      .write   (advance),
      .in_seg  (slots),
      .in_rank (rank_q),
      .in_count(count_q),
      .take    (take),
      .head    (head),
      .level   (level),
      .room    (segs_room)
  );

  // EVENT QUEUE
  cal_event_t                     event_entry      [EVENT_DEPTH];
  logic       [  EVENT_PTR_W-1:0] event_head;
  logic       [  EVENT_PTR_W-1:0] event_tail;
  logic       [EVENT_LEVEL_W-1:0] event_level;
  logic       [EVENT_LEVEL_W-1:0] event_level_next;
  logic       [EVENT_COUNT_W-1:0] event_written;
  logic       [EVENT_COUNT_W-1:0] event_taken;
  logic                           event_room;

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
      event_written = event_written + EVENT_COUNT_W'(advance && events[e].valid);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < EVENTS; e++) begin
      if (advance && events[e].valid) begin
        event_entry[event_wrap(32'(event_tail)+e)] <= events[e];
      end
    end
  end

  assign event_level_next = event_level + EVENT_LEVEL_W'(event_written) -
      EVENT_LEVEL_W'(event_taken);

  always_ff @(posedge clk) begin
    if (rst) begin
      event_head  <= '0;
      event_tail  <= '0;
      event_level <= '0;
      event_room  <= 1'b0;
    end else begin
      event_head  <= event_wrap(32'(event_head) + 32'(event_taken));
      event_tail  <= event_wrap(32'(event_tail) + 32'(event_written));
      event_level <= event_level_next;
      event_room  <= event_level_next <= EVENT_LEVEL_W'(EVENT_DEPTH - EVENTS);
    end
  end

  assign room = segs_room && event_room;

  // BEAT AND EVENT SELECTION
  // Segments follow the start rule first. Events then leave in order, a punt event only with
  // its end segment, and the segments stop before any end whose event cannot leave.
  cal_event_t [EVENTS-1:0] event_head_entry;
  logic       [TAKE_W-1:0] fit;
  logic       [TAKE_W-1:0] ends_ready;
  logic       [TAKE_W-1:0] punt_events;

  always_comb begin
    for (int e = 0; e < EVENTS; e++) begin
      event_head_entry[e] = event_entry[event_wrap(32'(event_head)+e)];
    end
  end

  always_comb begin
    logic [STARTS_W-1:0] starts;
    logic                stop;
    logic [  TAKE_W-1:0] room_segs;
    logic [  TAKE_W-1:0] ends_seen;

    room_segs  = '0;
    ends_ready = '0;
    starts     = '0;
    stop       = 1'b0;
    for (int l = 0; l < SEGS; l++) begin
      if (LEVEL_W'(l) >= level || (head[l].seg.start && starts == STARTS_W'(MAX_OUT_STARTS))) begin
        stop = 1'b1;
      end
      if (!stop) begin
        room_segs  = room_segs + 1'b1;
        starts     = starts + STARTS_W'(head[l].seg.start);
        ends_ready = ends_ready + TAKE_W'(head[l].seg.eop);
      end
    end

    event_taken = '0;
    punt_events = '0;
    stop        = 1'b0;
    for (int e = 0; e < EVENTS; e++) begin
      if (EVENT_LEVEL_W'(e) >= event_level) begin
        stop = 1'b1;
      end else if (event_head_entry[e].action == ACT_PUNT) begin
        if (punt_events == ends_ready) begin
          stop = 1'b1;
        end else if (!stop) begin
          punt_events = punt_events + 1'b1;
        end
      end
      if (!stop) begin
        event_taken = event_taken + 1'b1;
      end
    end

    fit       = '0;
    ends_seen = '0;
    stop      = 1'b0;
    for (int l = 0; l < SEGS; l++) begin
      if (TAKE_W'(l) >= room_segs || (head[l].seg.eop && ends_seen == punt_events)) begin
        stop = 1'b1;
      end
      if (!stop) begin
        fit       = fit + 1'b1;
        ends_seen = ends_seen + TAKE_W'(head[l].seg.eop);
      end
    end
  end

  assign take = fit;

  // OUTPUT REGISTERS
  logic       [  SEGS-1:0]              seg_valid_q;
  logic       [  SEGS-1:0]              seg_start_q;
  logic       [  SEGS-1:0]              seg_eop_q;
  logic       [  SEGS-1:0][EMPTY_W-1:0] seg_empty_q;
  logic       [  SEGS-1:0]              seg_error_q;
  logic       [  SEGS-1:0][ PORT_W-1:0] seg_port_q;
  logic       [  SEGS-1:0][        3:0] seg_cause_q;
  logic       [  SEGS-1:0][  SEG_W-1:0] seg_data_q;
  cal_event_t [EVENTS-1:0]              event_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      seg_valid_q <= '0;
      seg_start_q <= '0;
      seg_eop_q   <= '0;
      seg_empty_q <= '0;
      seg_error_q <= '0;
      seg_port_q  <= '0;
      seg_cause_q <= '0;
      event_q     <= '0;
    end else begin
      for (int l = 0; l < SEGS; l++) begin
        logic used;
        used = TAKE_W'(l) < fit;
        seg_valid_q[l] <= used;
        seg_start_q[l] <= used && head[l].seg.start;
        seg_eop_q[l]   <= used && head[l].seg.eop;
        seg_empty_q[l] <= used ? head[l].seg.empty : '0;
        seg_error_q[l] <= used && head[l].seg.error;
        seg_port_q[l]  <= used ? head[l].seg.port : '0;
        seg_cause_q[l] <= used ? head[l].meta.cause : '0;
      end
      for (int e = 0; e < EVENTS; e++) begin
        event_q[e] <= (EVENT_COUNT_W'(e) < event_taken) ? event_head_entry[e] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < SEGS; l++) begin
      seg_data_q[l] <= head[l].seg.data;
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
  end

  assign events_out = event_q;

endmodule
