// Resolver output: attaches results to frame starts, drops unresolved frames, reports frame ends.
module cal_nhr_output
  import cal_pkg::*;
  import cal_nhr_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
          cal_nhr_data_if.rd     data,
          cal_nhr_result_if.snk  result,
          cal_nhr_out_bus_if.src out_bus,
          cal_nhr_event_if.out   events
);

  localparam int unsigned BUF_DEPTH = 12;  // segments and abort markers waiting to leave
  localparam int unsigned BUF_COUNT_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned WALK = SEGS;  // elements taken a cycle
  localparam int unsigned WALK_W = $clog2(WALK + 1);
  localparam int unsigned POS_W = $clog2(WALK);
  localparam int unsigned LANES = 2;  // results and starts a cycle

  // ELEMENT BUFFER
  // The data FIFO's valid segments and abort markers, packed in order.
  nhr_dseg_t [  BUF_DEPTH-1:0] buf_q;
  logic      [BUF_COUNT_W-1:0] buf_count_q;
  logic      [     WALK_W-1:0] consumed;  // elements taken by the walk this cycle
  logic                        fifo_take;
  nhr_dseg_t [       SEGS-1:0] incoming;
  logic      [     WALK_W-1:0] incoming_count;

  // A beat is taken only when the buffer holds room for it before this cycle's walk, so the FIFO
  // side needs nothing from the walk. Twelve places keep four elements a cycle moving.
  assign fifo_take = data.valid && (buf_count_q <= BUF_COUNT_W'(BUF_DEPTH - SEGS));
  assign data.pop  = fifo_take;

  always_comb begin
    incoming       = '0;
    incoming_count = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (data.seg[s].dseg.seg.valid || data.seg[s].dseg.abort != ABORT_NONE) begin
        incoming[incoming_count[POS_W-1:0]] = data.seg[s];
        incoming_count                      = incoming_count + 1'b1;
      end
    end
  end

  logic [BUF_COUNT_W-1:0] kept;

  assign kept = buf_count_q - BUF_COUNT_W'(consumed);

  always_ff @(posedge clk) begin
    if (rst) begin
      buf_count_q <= '0;
    end else begin
      buf_count_q <= kept + (fifo_take ? BUF_COUNT_W'(incoming_count) : '0);
    end
  end

  nhr_dseg_t [BUF_DEPTH-1:0] shifted;

  always_comb begin
    for (int i = 0; i < BUF_DEPTH; i++) begin
      shifted[i] = buf_q[i];
      for (int c = 1; c <= WALK; c++) begin
        if (consumed == WALK_W'(c) && i + c < BUF_DEPTH) begin
          shifted[i] = buf_q[i+c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BUF_DEPTH; i++) begin
      if (BUF_COUNT_W'(i) < kept) begin
        buf_q[i] <= shifted[i];
      end else if (BUF_COUNT_W'(i) - kept < BUF_COUNT_W'(SEGS)) begin
        buf_q[i] <= incoming[POS_W'(BUF_COUNT_W'(i)-kept)];
      end
    end
  end

  // FRAME STATE
  logic open_q;  // a frame's start has been taken and its end has not
  logic drop_q;  // the open frame is being dropped
  nhr_cause_e cause_q;
  logic [SEQ_W-1:0] seq_q;
  logic backup_q;

  // WALK
  // Elements are taken in order. A segment of a forwarded frame that is not its end leaves only
  // together with the element after it, so an abort found there turns it into the frame's end with
  // error. A frame whose abort follows its start segment is dropped whole.
  logic advance;  // the output register can take a beat
  logic open;
  logic drop;
  nhr_cause_e cause;
  logic [SEQ_W-1:0] seq;
  logic backup;
  logic stop;
  logic [WALK_W-1:0] taken;
  logic [1:0] starts;
  logic [WALK_W-1:0] sent;
  logic [SEGS-1:0] send_valid;
  logic [SEGS-1:0][POS_W-1:0] send_from;
  logic [SEGS-1:0] send_cut;  // aborted after this segment
  logic [SEGS-1:0] send_lane;  // result lane of a start
  logic [1:0] ends;
  nhr_end_t [NHR_ENDS-1:0] ends_d;

  always_comb begin
    open       = open_q;
    drop       = drop_q;
    cause      = cause_q;
    seq        = seq_q;
    backup     = backup_q;
    stop       = !advance;
    taken      = '0;
    starts     = '0;
    sent       = '0;
    send_valid = '0;
    send_from  = '0;
    send_cut   = '0;
    send_lane  = '0;
    ends       = '0;
    ends_d     = '0;

    for (int e = 0; e < WALK; e++) begin
      cal_dseg_t                 el;
      logic                      present;
      logic                      next_present;
      logic                      next_abort;
      logic                      ok;
      logic                      e_open;
      logic                      e_drop;
      nhr_cause_e                e_cause;
      logic       [   SEQ_W-1:0] e_seq;
      logic                      e_backup;
      logic                      e_send;
      logic                      e_cut;
      logic                      e_start;
      logic       [         1:0] e_ends;
      nhr_end_t   [NHR_ENDS-1:0] e_ends_d;

      el           = buf_q[e].dseg;
      present      = BUF_COUNT_W'(e) < buf_count_q;
      next_present = BUF_COUNT_W'(e + 1) < buf_count_q;
      next_abort   = buf_q[e+1].dseg.abort != ABORT_NONE;
      ok           = !stop && present;
      e_open       = open;
      e_drop       = drop;
      e_cause      = cause;
      e_seq        = seq;
      e_backup     = backup;
      e_send       = 1'b0;
      e_cut        = 1'b0;
      e_start      = 1'b0;
      e_ends       = ends;
      e_ends_d     = ends_d;

      // An abort closes a frame that is being dropped. Forwarded frames took theirs already.
      if (el.abort != ABORT_NONE && e_open) begin
        e_ends_d[e_ends] = '{
            valid: 1'b1,
            seq: e_seq,
            cause: NCAUSE_CONTRACT,
            backup: 1'b0,
            mac_error: 1'b0
        };
        e_ends = e_ends + 1'b1;
        e_open = 1'b0;
      end

      if (el.seg.valid && el.seg.start) begin
        e_start = 1'b1;
        if (starts == 2'(LANES) || !result.valid[starts[0]]) begin
          ok = 1'b0;
        end else begin
          e_seq    = result.result[starts[0]].seq;
          e_cause  = result.result[starts[0]].cause;
          e_backup = result.result[starts[0]].backup;
          e_drop   = e_cause != NCAUSE_NONE;
          e_open   = 1'b1;
          if (!e_drop && !el.seg.eop) begin
            if (!next_present) begin
              ok = 1'b0;
            end else if (next_abort) begin
              e_drop = 1'b1;
              e_cause = NCAUSE_CONTRACT;
              e_ends_d[e_ends] = '{
                  valid: 1'b1,
                  seq: e_seq,
                  cause: NCAUSE_CONTRACT,
                  backup: 1'b0,
                  mac_error: 1'b0
              };
              e_ends = e_ends + 1'b1;
              e_open = 1'b0;
            end else begin
              e_send = 1'b1;
            end
          end else if (!e_drop) begin
            e_send = 1'b1;
          end
        end
      end else if (el.seg.valid && e_open && !e_drop && !el.seg.eop) begin
        if (!next_present) begin
          ok = 1'b0;
        end else begin
          e_send = 1'b1;
          e_cut  = next_abort;
        end
      end else if (el.seg.valid && e_open && !e_drop) begin
        e_send = 1'b1;
      end

      if (e_send && sent == WALK_W'(SEGS)) begin
        ok = 1'b0;
      end

      // the frame's end
      if (el.seg.valid && e_open && (el.seg.eop || e_cut)) begin
        e_ends_d[e_ends] = '{
            valid: 1'b1,
            seq: e_seq,
            cause: e_cut ? NCAUSE_CONTRACT : (e_drop ? e_cause : NCAUSE_NONE),
            backup: e_backup && !e_drop && !e_cut,
            mac_error: el.seg.error && !e_cut
        };
        e_ends = e_ends + 1'b1;
        e_open = 1'b0;
      end

      if (ok) begin
        open   = e_open;
        drop   = e_drop;
        cause  = e_cause;
        seq    = e_seq;
        backup = e_backup;
        ends   = e_ends;
        ends_d = e_ends_d;
        if (e_send) begin
          send_valid[sent[POS_W-1:0]] = 1'b1;
          send_from[sent[POS_W-1:0]]  = POS_W'(e);
          send_cut[sent[POS_W-1:0]]   = e_cut;
          send_lane[sent[POS_W-1:0]]  = starts[0];
          sent                        = sent + 1'b1;
        end
        if (e_start) begin
          starts = starts + 1'b1;
        end
        taken = taken + 1'b1;
      end else begin
        stop = 1'b1;
      end
    end
  end

  assign consumed           = taken;
  assign result.pop         = {starts == 2'd2, starts != '0};
  assign data.frame_release = NHR_RELEASE_W'(starts);

  always_ff @(posedge clk) begin
    if (rst) begin
      open_q   <= 1'b0;
      drop_q   <= 1'b0;
      cause_q  <= NCAUSE_NONE;
      seq_q    <= '0;
      backup_q <= 1'b0;
    end else begin
      open_q   <= open;
      drop_q   <= drop;
      cause_q  <= cause;
      seq_q    <= seq;
      backup_q <= backup;
    end
  end

  // OUTPUT BEAT
  cal_seg_t  [SEGS-1:0] beat_seg;
  nhr_meta_t [SEGS-1:0] beat_meta;

  always_comb begin
    for (int j = 0; j < SEGS; j++) begin
      nhr_dseg_t el;
      logic      lane;
      el           = buf_q[send_from[j]];
      lane         = send_lane[j];
      beat_seg[j]  = '0;
      beat_meta[j] = '0;
      if (send_valid[j]) begin
        beat_seg[j]       = el.dseg.seg;
        beat_seg[j].eop   = el.dseg.seg.eop || send_cut[j];
        beat_seg[j].error = send_cut[j] || (el.dseg.seg.eop && el.dseg.seg.error);
        beat_seg[j].empty = el.dseg.seg.eop ? el.dseg.seg.empty : '0;
        if (el.dseg.seg.start) begin
          beat_meta[j].dest      = result.result[lane].dest;
          beat_meta[j].adj       = result.result[lane].adj;
          beat_meta[j].backup    = result.result[lane].backup;
          beat_meta[j].ttl       = el.ttl;
          beat_meta[j].ttl_valid = el.ttl_valid;
        end
      end
    end
  end

  // OUTPUT REGISTER
  // A second register takes the beat made in a cycle in which the held beat is refused, so the
  // walk waits on a flop and never on out_ready.
  logic                 out_valid_q;
  cal_seg_t  [SEGS-1:0] out_seg_q;
  nhr_meta_t [SEGS-1:0] out_meta_q;
  logic                 skid_valid_q;
  cal_seg_t  [SEGS-1:0] skid_seg_q;
  nhr_meta_t [SEGS-1:0] skid_meta_q;
  logic                 made;
  logic                 out_free;

  assign advance  = !skid_valid_q;
  assign made     = send_valid[0];
  assign out_free = !out_valid_q || out_bus.ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || made;
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_q || made;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      out_seg_q  <= skid_valid_q ? skid_seg_q : beat_seg;
      out_meta_q <= skid_valid_q ? skid_meta_q : beat_meta;
    end
    if (!out_free && !skid_valid_q) begin
      skid_seg_q  <= beat_seg;
      skid_meta_q <= beat_meta;
    end
  end

  always_comb begin
    for (int j = 0; j < SEGS; j++) begin
      out_bus.seg[j]  = out_valid_q ? out_seg_q[j] : '0;
      out_bus.meta[j] = out_valid_q ? out_meta_q[j] : '0;
    end
  end

  // FRAME ENDS
  always_ff @(posedge clk) begin
    if (rst) begin
      events.ends <= '0;
    end else begin
      events.ends <= ends_d;
    end
  end

endmodule
