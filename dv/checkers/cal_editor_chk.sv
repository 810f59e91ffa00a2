// Bound checker for the label editor.
module cal_editor_chk
  import cal_pkg::*;
#(
    parameter int unsigned MAIN_DEPTH  = 16,
    parameter int unsigned PUNT_DEPTH  = 8,
    parameter int unsigned EVENT_DEPTH = 8
) (
    input logic clk,
    input logic rst,

    // data buffer and results
    input logic                   dbuf_valid,
    input cal_dseg_t   [SEGS-1:0] dbuf_seg,
    input logic                   dbuf_pop,
    input logic        [     1:0] result_valid,
    input cal_result_t [     1:0] result_res,
    input logic        [     1:0] result_pop,

    // outputs
    input cal_seg_t   [  SEGS-1:0] out_seg,
    input cal_meta_t  [  SEGS-1:0] out_meta,
    input logic                    out_ready,
    input cal_seg_t   [  SEGS-1:0] punt_seg,
    input cal_meta_t  [  SEGS-1:0] punt_meta,
    input cal_event_t [EVENTS-1:0] ev,

    // buffer levels
    input logic [ $clog2(MAIN_DEPTH+1)-1:0] main_level,
    input logic [ $clog2(PUNT_DEPTH+1)-1:0] punt_level,
    input logic [$clog2(EVENT_DEPTH+1)-1:0] event_level,

    // buffer writes and takes of this cycle
    input logic [3:0] punt_written,
    input logic [2:0] punt_taken,
    input logic [1:0] event_written,
    input logic [1:0] event_taken
);

  localparam int unsigned MAX_STARTS = 2;
  localparam int unsigned ETH_BYTES = 14;
  localparam int unsigned LABEL_BYTES = 4;

  // BEAT SUMMARIES
  logic [  SEGS-1:0] head_start;
  logic [  SEGS-1:0] out_valid;
  logic [  SEGS-1:0] out_start;
  logic [  SEGS-1:0] punt_valid;
  logic [  SEGS-1:0] punt_start;
  logic [  SEGS-1:0] punt_end;
  logic [EVENTS-1:0] ev_valid;
  logic [EVENTS-1:0] ev_punt;
  logic              out_beat;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      head_start[s] = dbuf_seg[s].seg.valid && dbuf_seg[s].seg.start;
      out_valid[s]  = out_seg[s].valid;
      out_start[s]  = out_seg[s].valid && out_seg[s].start;
      punt_valid[s] = punt_seg[s].valid;
      punt_start[s] = punt_seg[s].valid && punt_seg[s].start;
      punt_end[s]   = punt_seg[s].valid && punt_seg[s].eop;
    end
    for (int e = 0; e < EVENTS; e++) begin
      ev_valid[e] = ev[e].valid;
      ev_punt[e]  = ev[e].valid && ev[e].action == ACT_PUNT;
    end
  end

  assign out_beat = out_valid != '0;

  // DATA BUFFER AND RESULTS
  pop_needs_beat :
  assert property (@(posedge clk) disable iff (rst) dbuf_pop |-> dbuf_valid)
  else $error("data buffer popped while empty");

  one_result_per_start :
  assert property (@(posedge clk) disable iff (rst)
    32'(result_pop[0]) + 32'(result_pop[1]) == (dbuf_pop ? $countones(
      head_start
  ) : 0))
  else $error("results popped do not match the starts of the popped beat");

  result_pop_order :
  assert property (@(posedge clk) disable iff (rst) result_pop[1] |-> result_pop[0])
  else $error("second result popped without the first");

  result_pop_valid :
  assert property (@(posedge clk) disable iff (rst) (result_pop & ~result_valid) == '0)
  else $error("result popped while not valid");

  // MAIN OUTPUT CONTRACT
  out_two_starts :
  assert property (@(posedge clk) disable iff (rst) $countones(out_start) <= MAX_STARTS)
  else $error("more than two starts in one output beat");

  out_beat_held :
  assert property (@(posedge clk) disable iff (rst) out_beat && !out_ready |=> $stable(
      out_seg
  ) && $stable(
      out_meta
  ))
  else $error("output beat changed while ready was low");

  for (genvar s = 0; s < SEGS; s++) begin : g_lane
    out_empty_on_end :
    assert property (@(posedge clk) disable iff (rst)
      out_seg[s].valid && !out_seg[s].eop |-> out_seg[s].empty == '0 && !out_seg[s].error)
    else $error("output segment %0d has empty or error before the end", s);

    out_meta_on_start :
    assert property (@(posedge clk) disable iff (rst) !out_start[s] |-> out_meta[s] == '0)
    else $error("output metadata on segment %0d, which is not a start", s);

    punt_cause_on_start :
    assert property (@(posedge clk) disable iff (rst) punt_start[s] |-> cause_action(
        cal_cause_e'(punt_meta[s].cause)
    ) == ACT_PUNT)
    else $error("punt start on segment %0d without a punt cause", s);
  end

  // PUNT LANES AND EVENTS
  punt_two_starts :
  assert property (@(posedge clk) disable iff (rst) $countones(punt_start) <= MAX_STARTS)
  else $error("more than two starts on the punt lanes");

  punt_end_with_event :
  assert property (@(posedge clk) disable iff (rst) $countones(punt_end) == $countones(ev_punt))
  else $error("punt frame ends and punt events differ in one cycle");

  events_packed :
  assert property (@(posedge clk) disable iff (rst)
    (!ev_valid[1] || ev_valid[0]) && (!ev_valid[2] || ev_valid[1]))
  else $error("event slots are not filled from slot 0");

  // RESET
  // The checker keeps its own record of a reset edge, with a known start value, because a
  // simulator that starts every variable at random may also start $past(rst) high.
  bit reset_seen = 1'b0;

  always @(posedge clk) reset_seen <= rst;

  idle_in_reset :
  assert property (@(posedge clk) rst && reset_seen |-> !out_beat && punt_valid == '0 && ev_valid == '0)
  else $error("output valid during reset");

  // BUFFERS
  // Only the main buffer can hold the pipeline. The punt buffer and the event queue have no room
  // flag, so an overflow there would overwrite entries that have not left.
  main_bounded :
  assert property (@(posedge clk) disable iff (rst) 32'(main_level) <= MAIN_DEPTH)
  else $error("main buffer holds more than %0d segments", MAIN_DEPTH);

  punt_bounded :
  assert property (@(posedge clk) disable iff (rst) 32'(punt_level) <= PUNT_DEPTH)
  else $error("punt buffer holds more than %0d segments", PUNT_DEPTH);

  events_bounded :
  assert property (@(posedge clk) disable iff (rst) 32'(event_level) <= EVENT_DEPTH)
  else $error("event queue holds more than %0d events", EVENT_DEPTH);

  // The level after this cycle's writes and take is summed without wrapping, so a write onto an
  // entry that has not left shows as a sum above the depth.
  punt_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
    32'(punt_level) + 32'(punt_written) - 32'(punt_taken) <= PUNT_DEPTH)
  else $error("punt buffer written past %0d segments", PUNT_DEPTH);

  punt_no_underflow :
  assert property (@(posedge clk) disable iff (rst) 32'(punt_taken) <= 32'(punt_level))
  else $error("punt buffer takes more segments than it holds");

  events_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
    32'(event_level) + 32'(event_written) - 32'(event_taken) <= EVENT_DEPTH)
  else $error("event queue written past %0d events", EVENT_DEPTH);

  events_no_underflow :
  assert property (@(posedge clk) disable iff (rst) 32'(event_taken) <= 32'(event_level))
  else $error("event queue takes more events than it holds");

  // FRAME MODEL
  // Frames are rebuilt from the popped beats and results. For every forwarded frame, the bytes
  // before the top label and after the rewritten labels must leave unaltered, moved by the
  // frame's length change, and punted frames must leave whole.
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    int               delta;      // length change
    int               keep_head;  // bytes before the rewritten labels
    int               tail_out;   // first output byte after them
  } start_rec_t;

  typedef struct packed {
    int   in_len;
    logic error;
  } end_rec_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    cal_action_e      action;
    cal_cause_e       cause;
    cal_abort_e       abort;
    logic             mac_error;
  } event_rec_t;

  cal_result_t  popped     [$];
  start_rec_t   fwd_starts [$];
  end_rec_t     fwd_ends   [$];
  byte unsigned fwd_bytes  [$];
  start_rec_t   punt_starts[$];
  end_rec_t     punt_ends  [$];
  byte unsigned punt_bytes [$];
  event_rec_t   expected_ev[$];

  logic         in_open;
  cal_result_t  in_res;
  int           in_len;
  logic         in_error;

  logic         fwd_open;
  start_rec_t   fwd_cur;
  int           fwd_at;
  logic         punt_open;
  start_rec_t   punt_cur;
  int           punt_at;

  function automatic start_rec_t plan(input cal_result_t res, input logic forward);
    start_rec_t rec;
    int         top;
    rec.seq = res.seq;
    top     = ETH_BYTES + LABEL_BYTES * 32'(res.hdr.ntags);
    if (!forward) begin
      rec.delta     = 0;
      rec.keep_head = 0;
      rec.tail_out  = 0;
    end else begin
      case (res.slot.op)
        OP_SWAP_PUSH1: rec.delta = LABEL_BYTES;
        OP_SWAP_PUSH2: rec.delta = 2 * LABEL_BYTES;
        OP_POP:        rec.delta = -LABEL_BYTES;
        default:       rec.delta = 0;
      endcase
      if (res.slot.op == OP_POP && res.hdr.bos) begin
        rec.keep_head = top - 2;
        rec.tail_out  = top;
      end else if (res.slot.op == OP_POP) begin
        rec.keep_head = top;
        rec.tail_out  = top + LABEL_BYTES;
      end else begin
        rec.keep_head = top;
        rec.tail_out  = top + LABEL_BYTES + rec.delta;
      end
    end
    return rec;
  endfunction

  function automatic void close_frame(input cal_abort_e abort);
    event_rec_t ev_rec;
    end_rec_t   end_rec;
    ev_rec.seq       = in_res.seq;
    ev_rec.action    = cause_action(in_res.cause);
    ev_rec.cause     = in_res.cause;
    ev_rec.abort     = abort;
    ev_rec.mac_error = in_error;
    expected_ev.push_back(ev_rec);
    end_rec.in_len = in_len;
    end_rec.error  = in_error || (abort != ABORT_NONE);
    if (ev_rec.action == ACT_FORWARD) begin
      fwd_ends.push_back(end_rec);
    end else if (ev_rec.action == ACT_PUNT) begin
      punt_ends.push_back(end_rec);
    end
    in_open = 1'b0;
  endfunction

  // INPUT SIDE
  always @(posedge clk) begin
    if (rst) begin
      popped.delete();
      fwd_starts.delete();
      fwd_ends.delete();
      fwd_bytes.delete();
      punt_starts.delete();
      punt_ends.delete();
      punt_bytes.delete();
      expected_ev.delete();
      in_open = 1'b0;
    end else begin
      if (result_pop[0]) popped.push_back(result_res[0]);
      if (result_pop[1]) popped.push_back(result_res[1]);
      if (dbuf_pop) begin
        for (int s = 0; s < SEGS; s++) begin
          cal_dseg_t d;
          d = dbuf_seg[s];
          if (d.seg.valid && d.seg.start && in_open && d.abort == ABORT_NONE) begin
            $error("data buffer start inside an open frame without an abort marker");
          end
          if (in_open && (d.abort != ABORT_NONE || (d.seg.valid && d.seg.start))) begin
            close_frame((d.abort != ABORT_NONE) ? d.abort : ABORT_CONTRACT);
          end
          if (d.seg.valid && d.seg.start) begin
            if (popped.size() == 0) begin
              $error("frame start without a result");
            end else begin
              cal_action_e action;
              in_res   = popped.pop_front();
              in_open  = 1'b1;
              in_len   = 0;
              in_error = 1'b0;
              action   = cause_action(in_res.cause);
              if (action == ACT_FORWARD) begin
                fwd_starts.push_back(plan(in_res, 1'b1));
              end else if (action == ACT_PUNT) begin
                punt_starts.push_back(plan(in_res, 1'b0));
              end
            end
          end
          if (d.seg.valid && in_open) begin
            int bytes;
            bytes    = d.seg.eop ? SEG_BYTES - 32'(d.seg.empty) : SEG_BYTES;
            in_len   = in_len + bytes;
            in_error = in_error || d.seg.error;
            for (int i = 0; i < bytes; i++) begin
              if (cause_action(in_res.cause) == ACT_FORWARD) begin
                fwd_bytes.push_back(d.seg.data[8*i+:8]);
              end else if (cause_action(in_res.cause) == ACT_PUNT) begin
                punt_bytes.push_back(d.seg.data[8*i+:8]);
              end
            end
            if (d.seg.eop) begin
              close_frame(ABORT_NONE);
            end
          end
        end
        if (popped.size() != 0) begin
          $error("result popped without a frame start");
          popped.delete();
        end
      end
    end
  end

  // OUTPUT SIDE
  function automatic void check_byte(input string path, input start_rec_t rec, input int at,
                                     input byte unsigned got, ref byte unsigned bytes[$]);
    int from;
    from = -1;
    if (at < rec.keep_head) begin
      from = at;
    end else if (at >= rec.tail_out) begin
      from = at - rec.delta;
    end
    if (from >= 0) begin
      if (from >= bytes.size()) begin
        $error("%s frame %0d byte %0d leaves before it arrived", path, rec.seq, at);
      end else if (bytes[from] != got) begin
        $error("%s frame %0d byte %0d is %02x, expected %02x", path, rec.seq, at, got, bytes[from]);
      end
    end
  endfunction

  function automatic void end_frame(input string path, input start_rec_t rec, input int length,
                                    input logic error, ref end_rec_t ends[$],
                                    ref byte unsigned bytes[$]);
    end_rec_t end_rec;
    if (ends.size() == 0) begin
      $error("%s frame %0d ended before its input end", path, rec.seq);
      return;
    end
    end_rec = ends.pop_front();
    if (length != end_rec.in_len + rec.delta) begin
      $error("%s frame %0d is %0d bytes, expected %0d", path, rec.seq, length,
             end_rec.in_len + rec.delta);
    end
    if (error != end_rec.error) begin
      $error("%s frame %0d ends with error %0d, expected %0d", path, rec.seq, error, end_rec.error);
    end
    for (int i = 0; i < end_rec.in_len && bytes.size() != 0; i++) begin
      void'(bytes.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      fwd_open  = 1'b0;
      punt_open = 1'b0;
    end else begin
      if (out_ready) begin
        for (int s = 0; s < SEGS; s++) begin
          if (out_seg[s].valid) begin
            int bytes;
            if (out_seg[s].start) begin
              if (fwd_open) $error("output start inside a frame");
              if (fwd_starts.size() == 0) begin
                $error("output frame that no input frame forwards");
              end else begin
                fwd_cur = fwd_starts.pop_front();
              end
              fwd_open = 1'b1;
              fwd_at   = 0;
            end else if (!fwd_open) begin
              $error("output segment outside a frame");
            end
            bytes = out_seg[s].eop ? SEG_BYTES - 32'(out_seg[s].empty) : SEG_BYTES;
            for (int i = 0; i < bytes; i++) begin
              check_byte("output", fwd_cur, fwd_at, out_seg[s].data[8*i+:8], fwd_bytes);
              fwd_at = fwd_at + 1;
            end
            if (out_seg[s].eop) begin
              end_frame("output", fwd_cur, fwd_at, out_seg[s].error, fwd_ends, fwd_bytes);
              fwd_open = 1'b0;
            end
          end
        end
      end

      for (int s = 0; s < SEGS; s++) begin
        if (punt_seg[s].valid) begin
          int bytes;
          if (punt_seg[s].start) begin
            if (punt_open) $error("punt start inside a frame");
            if (punt_starts.size() == 0) begin
              $error("punt frame that no input frame punts");
            end else begin
              punt_cur = punt_starts.pop_front();
            end
            punt_open = 1'b1;
            punt_at   = 0;
          end else if (!punt_open) begin
            $error("punt segment outside a frame");
          end
          bytes = punt_seg[s].eop ? SEG_BYTES - 32'(punt_seg[s].empty) : SEG_BYTES;
          for (int i = 0; i < bytes; i++) begin
            check_byte("punt", punt_cur, punt_at, punt_seg[s].data[8*i+:8], punt_bytes);
            punt_at = punt_at + 1;
          end
          if (punt_seg[s].eop) begin
            end_frame("punt", punt_cur, punt_at, punt_seg[s].error, punt_ends, punt_bytes);
            punt_open = 1'b0;
          end
        end
      end

      // One event per frame, in frame order
      for (int e = 0; e < EVENTS; e++) begin
        if (ev[e].valid) begin
          if (expected_ev.size() == 0) begin
            $error("event for seq %0d without a frame end", ev[e].seq);
          end else begin
            event_rec_t want;
            want = expected_ev.pop_front();
            if (ev[e].seq != want.seq || ev[e].action != want.action ||
                ev[e].cause != want.cause || ev[e].abort != want.abort ||
                ev[e].mac_error != want.mac_error) begin
              $error("event seq %0d differs from the frame end of seq %0d", ev[e].seq, want.seq);
            end
          end
        end
      end
    end
  end

endmodule
