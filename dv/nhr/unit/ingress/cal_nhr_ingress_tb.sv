// Self-checking testbench of the resolver's ingress and output around a stand-in lookup.
module cal_nhr_ingress_tb;
  import cal_pkg::*;
  import cal_nhr_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned DRAIN_CYCLES = 1000;
  localparam int unsigned LOOKUP_LATENCY = 17;  // window on the bus to result at the output
  localparam int unsigned WINDOW_EARLIEST = 3;  // beat taken to window on the bus
  localparam int unsigned WINDOW_LATEST = 4;
  localparam int unsigned EVENT_DELAY = 2;  // beat taken to its contract events
  localparam int unsigned LATENCY_LIMIT = 32;
  localparam int BIND_STEP_LIMIT = SEGS;  // numbers bound in one cycle, at most one a segment

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst;

  always #5 clk = !clk;

  cal_seg_bus_if in_bus ();
  cal_nhr_data_if data ();
  cal_nhr_window_if window ();
  cal_epoch_if epoch ();
  cal_nhr_event_if events ();
  cal_nhr_result_if result ();
  cal_nhr_out_bus_if out_bus ();

  cal_nhr_ingress u_ingress (
      .clk   (clk),
      .rst   (rst),
      .in_bus(in_bus.snk),
      .data  (data.wr),
      .windows(window.src),
      .epoch (epoch.ing),
      .events(events.ing)
  );

  cal_nhr_output u_output (
      .clk    (clk),
      .rst    (rst),
      .data   (data.rd),
      .result (result.snk),
      .out_bus(out_bus.src),
      .events (events.out)
  );

  // DRIVEN SIGNALS
  cal_seg_t [SEGS-1:0] drive_seg;
  cal_meta_t [SEGS-1:0] drive_meta;
  logic drive_tag;
  logic drive_ready;
  logic [1:0] drive_res_valid;
  nhr_result_t [1:0] drive_res;

  assign in_bus.seg = drive_seg;
  assign in_bus.meta = drive_meta;
  assign epoch.tag = drive_tag;
  assign epoch.base = '0;
  assign epoch.rd_next = '0;
  assign out_bus.ready = drive_ready;
  assign result.valid = drive_res_valid;
  assign result.result = drive_res;

  // RESULTS OF THE RUN
  longint cycle = 0;
  int checks = 0;
  int failures = 0;
  string test_name = "random";

  function automatic void check(input bit ok, input string what);
    checks += 1;
    if (!ok) begin
      failures += 1;
      if (failures <= 20) $display("ERROR [%s] cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  // KNOBS
  int gap_pct = 20;  // invalid input position
  int idle_pct = 10;  // whole input beat idle
  int ready_pct = 70;  // out_ready high
  int violation_pct = 8;  // frame broken on purpose
  int drop_pct = 15;  // lookup gives a drop cause
  int max_segs = 12;
  int extra_latency = 4;  // random cycles the lookup adds
  int epoch_pct = 5;  // tag toggles in a cycle
  int run_cycles = 20000;
  int reset_at = -1;  // cycle of a reset under traffic
  bit ready_always = 1'b0;

  // INPUT STREAM
  // Segments in the order the source sends them. Broken frames and stray segments are put in here
  // and the model works out what the contract makes of them.
  typedef struct {
    cal_seg_t  seg;
    cal_meta_t meta;
  } item_t;

  item_t stream[$];
  int third_start_allowed = 0;

  function automatic logic [SEG_W-1:0] random_data();
    logic [SEG_W-1:0] d;
    for (int w = 0; w < SEG_W / 32; w++) d[w*32+:32] = $urandom;
    return d;
  endfunction

  function automatic item_t random_item(bit start);
    item_t it;
    it.seg.valid = 1'b1;
    it.seg.start = start;
    it.seg.eop = 1'b0;
    it.seg.empty = '0;
    it.seg.error = 1'b0;
    it.seg.port = PORT_W'($urandom);
    it.seg.data = random_data();
    it.meta.nh = NH_W'($urandom);
    it.meta.ttl = TTL_W'($urandom);
    it.meta.ttl_valid = 1'($urandom);
    it.meta.cause = CAUSE_W'($urandom);
    return it;
  endfunction

  task automatic add_frame();
    int n;
    int kind;
    item_t segs[$];
    n = 1 + ($urandom % max_segs);
    if ($urandom % 8 == 0) n = 1 + ($urandom % 3);
    for (int i = 0; i < n; i++) segs.push_back(random_item(i == 0));
    segs[n-1].seg.eop = 1'b1;
    segs[n-1].seg.empty = (n == 1) ? EMPTY_W'($urandom % 4) : EMPTY_W'($urandom);
    segs[n-1].seg.error = ($urandom % 20 == 0);
    kind = ($urandom % 100 < violation_pct) ? int'($urandom % 5) : -1;
    case (kind)
      0:
      if (n >= 2) begin  // cut short, the next start aborts it
        n = 1 + ($urandom % (n - 1));
        while (segs.size() > n) void'(segs.pop_back());
      end
      1: if (n >= 3) segs[1+($urandom%(n-2))].seg.empty = EMPTY_W'(1 + $urandom % 31);
      2: if (n >= 2) segs[0].seg.empty = EMPTY_W'(1 + $urandom % 31);
      3: begin
        item_t stray;
        stray = random_item(1'b0);
        stray.seg.eop = $urandom % 2;
        stream.push_back(stray);
      end
      4: third_start_allowed += 1;
      default: ;
    endcase
    foreach (segs[i]) stream.push_back(segs[i]);
  endtask

  // Next input beat, at most two starts unless a third is allowed
  task automatic next_beat(output cal_seg_t [SEGS-1:0] seg, output cal_meta_t [SEGS-1:0] meta);
    int starts = 0;
    bit blocked = 1'b0;
    seg  = '0;
    meta = '0;
    for (int s = 0; s < SEGS; s++) meta[s] = cal_meta_t'({$urandom, $urandom});
    if ($urandom % 100 < idle_pct) return;
    for (int s = 0; s < SEGS; s++) begin
      if (blocked || $urandom % 100 < gap_pct) begin
        seg[s].data  = random_data();
        seg[s].empty = EMPTY_W'($urandom);
        continue;
      end
      if (stream.size() == 0) add_frame();
      if (stream[0].seg.start && starts == 2) begin
        if (third_start_allowed == 0) begin
          blocked = 1'b1;
          continue;
        end
        third_start_allowed -= 1;
      end
      seg[s]  = stream[0].seg;
      meta[s] = stream[0].meta;
      starts += int'(stream[0].seg.start);
      void'(stream.pop_front());
    end
  endtask

  // REFERENCE MODEL OF THE CONTRACT, NUMBERING AND WINDOWS
  typedef enum {
    M_IDLE,
    M_OPEN,
    M_DROP,
    M_HUNT
  } mode_e;

  typedef struct {
    logic [SEG_W-1:0]   data;
    logic [EMPTY_W-1:0] empty;
    logic               eop;
    logic               error;
    logic [PORT_W-1:0]  port;
  } seg_rec_t;

  class frame_c;
    int num;
    logic [NH_W-1:0] nh;
    logic [TTL_W-1:0] ttl;
    logic ttl_valid;
    seg_rec_t segs[$];
    bit aborted;
    bit closed;
    bit win_done;
    longint win_cycle;
    bit win_aborted;
    int win_len;
    longint start_cycle;
    // lookup result
    bit has_result;
    nhr_result_t res;
  endclass

  frame_c frames[$];  // by number
  mode_e mode;
  int open_num;

  typedef struct {
    int refused;
    int runs;
    bit valid;
    int place;
  } beat_events_t;

  beat_events_t event_line[$];  // expected contract events, one a cycle

  int stat_refused = 0;
  int stat_runs = 0;
  int stat_aborted = 0;

  function automatic void complete_window(frame_c f, bit aborted);
    int len = 0;
    if (f.win_done) return;
    foreach (f.segs[i]) len += f.segs[i].eop ? SEG_BYTES - int'(f.segs[i].empty) : SEG_BYTES;
    f.win_done    = 1'b1;
    f.win_cycle   = cycle;
    f.win_aborted = aborted;
    f.win_len     = len;
  endfunction

  function automatic void model_beat(input cal_seg_t [SEGS-1:0] seg,
                                     input cal_meta_t [SEGS-1:0] meta, output beat_events_t ev);
    int starts = 0;
    ev = '{refused: 0, runs: 0, valid: 1'b0, place: 0};
    for (int s = 0; s < SEGS; s++) begin
      bit bad;
      bit cause_here = 1'b0;
      if (!seg[s].valid) continue;
      bad = (seg[s].empty != 0) && !seg[s].eop;
      if (seg[s].start) begin
        if (mode == M_OPEN) begin
          frames[open_num].aborted = 1'b1;
          frames[open_num].closed  = 1'b1;
          complete_window(frames[open_num], 1'b1);
          stat_aborted += 1;
        end
        starts += 1;
        if (starts > 2 || bad) begin
          ev.refused += 1;
          cause_here = 1'b1;
          mode = seg[s].eop ? M_IDLE : M_DROP;
        end else begin
          frame_c f = new();
          f.num = frames.size();
          f.nh = meta[s].nh;
          f.ttl = meta[s].ttl;
          f.ttl_valid = meta[s].ttl_valid;
          f.start_cycle = cycle;
          f.segs.push_back('{seg[s].data, seg[s].empty, seg[s].eop, seg[s].error, seg[s].port});
          frames.push_back(f);
          open_num = f.num;
          mode = M_OPEN;
          if (seg[s].eop) begin
            f.closed = 1'b1;
            complete_window(f, 1'b0);
            mode = M_IDLE;
          end
        end
      end else begin
        case (mode)
          M_OPEN: begin
            frame_c f = frames[open_num];
            if (bad) begin
              f.aborted = 1'b1;
              f.closed  = 1'b1;
              complete_window(f, 1'b1);
              stat_aborted += 1;
              ev.runs += 1;
              cause_here = 1'b1;
              mode = M_HUNT;
            end else begin
              f.segs.push_back('{seg[s].data, seg[s].empty, seg[s].eop, seg[s].error, seg[s].port});
              if (seg[s].eop || f.segs.size() == NHR_WINDOW_SEGS) complete_window(f, 1'b0);
              if (seg[s].eop) begin
                f.closed = 1'b1;
                mode = M_IDLE;
              end
            end
          end
          M_DROP: begin
            if (bad) begin
              ev.runs += 1;
              cause_here = 1'b1;
              mode = M_HUNT;
            end else if (seg[s].eop) begin
              mode = M_IDLE;
            end
          end
          M_IDLE: begin
            ev.runs += 1;
            cause_here = 1'b1;
            mode = M_HUNT;
          end
          default: ;
        endcase
      end
      if (cause_here && !ev.valid) begin
        ev.valid = 1'b1;
        ev.place = frames.size();
      end
    end
    stat_refused += ev.refused;
    stat_runs += ev.runs;
  endfunction

  // STAND-IN LOOKUP
  // Each window becomes a result after a fixed latency plus a random delay that keeps order.
  typedef struct {
    longint      ready_at;
    nhr_result_t res;
  } pending_t;

  pending_t pending[$];
  longint last_ready_at = 0;
  int windows_seen = 0;
  longint bind_seq_prev = 0;
  longint bind_step;
  bit bind_tag_prev = 1'b0;
  bit bind_tag[int];

  function automatic void take_window(nhr_window_t w);
    frame_c f;
    pending_t p;
    int k;
    k = windows_seen;
    windows_seen += 1;
    check(w.seq == SEQ_W'(k), $sformatf("window seq %0d, expected %0d", w.seq, k));
    if (k >= frames.size()) begin
      check(1'b0, $sformatf("window %0d has no frame in the model", k));
      return;
    end
    f = frames[k];
    check(f.win_done, $sformatf("window %0d before the model completed it", k));
    check(cycle - f.win_cycle >= WINDOW_EARLIEST && cycle - f.win_cycle <= WINDOW_LATEST, $sformatf(
          "window %0d after %0d cycles", k, cycle - f.win_cycle));
    check(w.nh == f.nh, $sformatf("window %0d next hop %h, expected %h", k, w.nh, f.nh));
    check(w.aborted == f.win_aborted, $sformatf("window %0d aborted %b", k, w.aborted));
    check(int'(w.len) == f.win_len, $sformatf(
          "window %0d len %0d, expected %0d", k, w.len, f.win_len));
    for (int b = 0; b < f.win_len && b < NHR_WINDOW_BYTES; b++) begin
      logic [7:0] want;
      want = f.segs[b/SEG_BYTES].data[(b%SEG_BYTES)*8+:8];
      if (w.bytes[b*8+:8] !== want) begin
        check(1'b0, $sformatf("window %0d byte %0d is %h, expected %h", k, b, w.bytes[b*8+:8], want
              ));
        break;
      end
    end
    if (bind_tag.exists(k)) begin
      check(w.epoch == bind_tag[k], $sformatf(
            "window %0d epoch %b, tag at binding %b", k, w.epoch, bind_tag[k]));
    end else begin
      check(1'b0, $sformatf("window %0d shown before seq_next passed it", k));
    end

    p.res.seq = w.seq;
    p.res.cause = ($urandom % 100 < drop_pct) ? nhr_cause_e'(2 + $urandom % 5) : NCAUSE_NONE;
    p.res.backup = 1'($urandom);
    p.res.dest = DEST_W'($urandom);
    p.res.adj = ADJ_W'($urandom);
    p.ready_at = cycle + LOOKUP_LATENCY + (extra_latency > 0 ? $urandom % (extra_latency + 1) : 0);
    if (p.ready_at < last_ready_at) p.ready_at = last_ready_at;
    last_ready_at = p.ready_at;
    f.has_result = 1'b1;
    f.res = p.res;
    pending.push_back(p);
  endfunction

  // OUTPUT SCOREBOARD
  int out_next = 0;  // first frame not yet matched at the output
  int out_open = -1;  // frame being received
  int out_seg_index = 0;
  int out_frames = 0;
  int out_cut = 0;
  int ends_next = 0;
  int max_latency = 0;
  int latency_frames = 0;

  // Expected cause of a frame at its end
  function automatic nhr_cause_e end_cause(frame_c f);
    return f.aborted ? NCAUSE_CONTRACT : f.res.cause;
  endfunction

  function automatic void out_segment(cal_seg_t seg, nhr_meta_t meta);
    frame_c f;
    if (seg.start) begin
      check(out_open < 0, "start inside an output frame");
      // Frames dropped by the lookup never show. An aborted frame may be dropped whole.
      while (out_next < frames.size()) begin
        f = frames[out_next];
        if (!f.has_result) break;
        if (f.res.cause != NCAUSE_NONE) begin
          out_next += 1;
        end else if (f.aborted && seg.data !== f.segs[0].data) begin
          out_next += 1;
        end else begin
          break;
        end
      end
      if (out_next >= frames.size() || !frames[out_next].has_result) begin
        check(1'b0, "output start with no frame expected");
        return;
      end
      f = frames[out_next];
      out_open = out_next;
      out_next += 1;
      out_seg_index = 0;
      check(meta.dest == f.res.dest && meta.adj == f.res.adj && meta.backup == f.res.backup,
            $sformatf(
            "frame %0d result on the output %h %h %b", f.num, meta.dest, meta.adj, meta.backup));
      check(
          meta.ttl == f.ttl && meta.ttl_valid == f.ttl_valid, $sformatf(
          "frame %0d TTL %h/%b, expected %h/%b", f.num, meta.ttl, meta.ttl_valid, f.ttl, f.ttl_valid
          ));
      if (out_frames < 2000 && !f.aborted && ready_always) begin
        int latency = int'(cycle - f.start_cycle);
        if (f.win_cycle == f.start_cycle) begin
          latency_frames += 1;
          if (latency > max_latency) max_latency = latency;
        end
      end
      out_frames += 1;
    end else begin
      check(meta == '0, "metadata on a segment that is not a start");
      if (out_open < 0) begin
        check(1'b0, "output segment outside a frame");
        return;
      end
    end
    f = frames[out_open];
    if (out_seg_index >= f.segs.size()) begin
      check(1'b0, $sformatf("frame %0d longer on the output", f.num));
      out_open = -1;
      return;
    end
    check(seg.data === f.segs[out_seg_index].data && seg.port == f.segs[out_seg_index].port,
          $sformatf("frame %0d segment %0d data", f.num, out_seg_index));
    if (f.aborted) begin
      // cut with error somewhere before the abort
      if (seg.eop) begin
        check(seg.error && seg.empty == '0, $sformatf("frame %0d cut without error", f.num));
        out_cut += 1;
        out_open = -1;
      end else begin
        check(!seg.error && seg.empty == '0, $sformatf("frame %0d error or empty inside", f.num));
        check(out_seg_index + 1 < f.segs.size(), $sformatf(
              "aborted frame %0d left whole without its end", f.num));
      end
    end else begin
      seg_rec_t want;
      want = f.segs[out_seg_index];
      check(seg.eop == want.eop, $sformatf(
            "frame %0d segment %0d end %b", f.num, out_seg_index, seg.eop));
      check(seg.empty == (want.eop ? want.empty : '0) && seg.error == (want.eop && want.error),
            $sformatf("frame %0d segment %0d empty or error", f.num, out_seg_index));
      if (seg.eop) out_open = -1;
    end
    out_seg_index += 1;
  endfunction

  function automatic void frame_end(nhr_end_t e);
    frame_c f;
    if (ends_next >= frames.size()) begin
      check(1'b0, "frame end with no frame");
      return;
    end
    f = frames[ends_next];
    check(e.seq == SEQ_W'(ends_next), $sformatf("end seq %0d, expected %0d", e.seq, ends_next));
    check(f.closed, $sformatf("frame %0d ended before its end arrived", ends_next));
    check(e.cause == end_cause(f), $sformatf(
          "frame %0d end cause %0d, expected %0d", f.num, e.cause, end_cause(f)));
    check(e.backup == (end_cause(f) == NCAUSE_NONE && f.res.backup), $sformatf(
          "frame %0d end backup %b", f.num, e.backup));
    check(e.mac_error == (!f.aborted && f.segs[f.segs.size()-1].error), $sformatf(
          "frame %0d end MAC error %b", f.num, e.mac_error));
    ends_next += 1;
  endfunction

  // RESET OF THE MODEL
  function automatic void model_reset();
    frames.delete();
    pending.delete();
    event_line.delete();
    bind_tag.delete();
    mode = M_IDLE;
    open_num = -1;
    windows_seen = 0;
    last_ready_at = 0;
    bind_seq_prev = 0;
    out_next = 0;
    out_open = -1;
    ends_next = 0;
    third_start_allowed = 0;
  endfunction

  // CYCLE PROCESS
  // Everything is sampled at the edge and driven with nonblocking assignments, so the testbench
  // sees each cycle as the DUT does.
  bit in_ready_low_seen = 1'b0;
  longint ready_after_reset = 0;
  bit rst_prev = 1'b1;

  always @(posedge clk) begin
    cal_seg_t [SEGS-1:0] next_seg;
    cal_meta_t [SEGS-1:0] next_meta;
    beat_events_t ev;
    int pops;
    int out_starts;

    cycle <= cycle + 1;

    if (rst) begin
      model_reset();
      drive_seg <= '0;
      drive_res_valid <= '0;
      rst_prev = 1'b1;
    end else begin
      if (rst_prev) ready_after_reset = cycle;
      rst_prev = 1'b0;

      // input ready and events
      if (!in_bus.ready && cycle > ready_after_reset + 1) in_ready_low_seen = 1'b1;
      if (cycle == ready_after_reset + 1) check(in_bus.ready, "in_ready low after reset");

      // numbers bound last cycle take last cycle's tag
      // A number that goes back or leaps is reported and taken as the new start, so that a faulty
      // count cannot fill the tag table with billions of entries.
      bind_step = longint'(epoch.seq_next) - bind_seq_prev;
      if (bind_step < 0 || bind_step > BIND_STEP_LIMIT) begin
        check(1'b0, $sformatf("seq_next moved from %0d to %0d in one cycle", bind_seq_prev, epoch.seq_next));
      end else begin
        for (longint n = bind_seq_prev; n < longint'(epoch.seq_next); n++)
        bind_tag[int'(n)] = bind_tag_prev;
      end
      bind_seq_prev = epoch.seq_next;
      bind_tag_prev = epoch.tag;

      // windows
      check(!(window.valid[1] && !window.valid[0]), "window lane 1 without lane 0");
      for (int l = 0; l < 2; l++) if (window.valid[l]) take_window(window.window[l]);

      // contract events of the beat taken two cycles ago
      if (event_line.size() > 0) begin
        beat_events_t want;
        want = event_line.pop_front();
        check(
            int'(events.refused_contract) == want.refused && int'(events.contract_events) ==
              want.runs,
            $sformatf(
            "contract counts %0d %0d, expected %0d %0d",
            events.refused_contract,
            events.contract_events,
            want.refused,
            want.runs
            ));
        check(events.input_valid == want.valid, "input cause valid");
        if (want.valid) begin
          check(int'(events.input_place) == want.place, $sformatf(
                "input place %0d, expected %0d", events.input_place, want.place));
        end
      end

      // input beat
      ev = '{refused: 0, runs: 0, valid: 1'b0, place: 0};
      if (in_bus.ready) model_beat(in_bus.seg, in_bus.meta, ev);
      if (event_line.size() == 0) event_line.push_back('{0, 0, 1'b0, 0});
      event_line.push_back(ev);

      // results popped
      pops = 0;
      check(!(result.pop[1] && !result.pop[0]), "result pop lane 1 without lane 0");
      for (int l = 0; l < 2; l++) begin
        if (result.pop[l]) begin
          check(drive_res_valid[l], "result popped while not valid");
          pops += 1;
        end
      end
      repeat (pops) void'(pending.pop_front());

      // output beat and frame ends
      if (out_bus.ready) begin
        out_starts = 0;
        for (int s = 0; s < SEGS; s++) begin
          if (out_bus.seg[s].valid) begin
            out_starts += int'(out_bus.seg[s].start);
            out_segment(out_bus.seg[s], out_bus.meta[s]);
          end else begin
            check(out_bus.meta[s] == '0, "metadata on an invalid segment");
          end
        end
        check(out_starts <= 2, "more than two starts in an output beat");
      end
      for (int l = 0; l < NHR_ENDS; l++) begin
        if (events.ends[l].valid) begin
          for (int m = 0; m < l; m++) check(events.ends[m].valid, "frame ends not packed");
          frame_end(events.ends[l]);
        end
      end
    end

    // The run ends with one whole frame, so that a frame cut short before it is closed, and the
    // output drains at full speed
    if (cycle == run_cycles) begin
      ready_pct = 100;
      violation_pct = 0;
      third_start_allowed = 0;
      add_frame();
    end

    // next input beat, held while refused
    if (!rst && (in_bus.ready || drive_seg == '0)) begin
      if (cycle < run_cycles || stream.size() > 0) begin
        next_beat(next_seg, next_meta);
      end else begin
        next_seg  = '0;
        next_meta = '0;
      end
      drive_seg  <= next_seg;
      drive_meta <= next_meta;
    end

    // results shown for the next cycle
    begin
      logic [1:0] vld;
      nhr_result_t [1:0] res;
      vld = '0;
      res = '0;
      for (int l = 0; l < 2 && l < pending.size(); l++) begin
        if (pending[l].ready_at <= cycle + 1 && (l == 0 || vld[0])) begin
          vld[l] = 1'b1;
          res[l] = pending[l].res;
        end
      end
      drive_res_valid <= rst ? 2'b00 : vld;
      drive_res <= res;
    end

    drive_ready <= ready_always || ($urandom % 100 < ready_pct);
    if ($urandom % 100 < epoch_pct) drive_tag <= !drive_tag;
  end

  // SEQUENCE
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", run_cycles));
    case (test_name)
      "throughput": begin
        ready_always = 1'b1;
        gap_pct = 0;
        idle_pct = 0;
        violation_pct = 0;
        extra_latency = 0;
        max_segs = 40;
      end
      "contract": begin
        violation_pct = 40;
        max_segs = 6;
      end
      "short": begin
        max_segs  = 3;
        gap_pct   = 10;
        idle_pct  = 0;
        ready_pct = 90;
      end
      "short_stall": begin
        max_segs  = 1;
        gap_pct   = 0;
        idle_pct  = 0;
        ready_pct = 10;
      end
      "stall": begin
        ready_pct = 15;
      end
      "reset": begin
        reset_at = run_cycles / 2;
      end
      default: ;
    endcase

    drive_seg = '0;
    drive_meta = '0;
    drive_tag = 1'b0;
    drive_ready = 1'b0;
    drive_res_valid = '0;
    drive_res = '0;
    model_reset();

    rst = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 1'b0;

    if (reset_at > 0) begin
      wait (cycle == reset_at);
      @(posedge clk);
      rst <= 1'b1;
      repeat (RESET_CYCLES) @(posedge clk);
      rst <= 1'b0;
    end

    wait (cycle >= run_cycles + DRAIN_CYCLES);
    @(posedge clk);

    // every frame accounted for
    check(stream.size() == 0 || cycle >= run_cycles, "input stream");
    check(ends_next == frames.size(), $sformatf(
          "%0d frame ends for %0d frames", ends_next, frames.size()));
    check(windows_seen == frames.size(), $sformatf(
          "%0d windows for %0d frames", windows_seen, frames.size()));
    while (out_next < frames.size() && (frames[out_next].res.cause != NCAUSE_NONE ||
                                        frames[out_next].aborted)) begin
      out_next += 1;
    end
    check(out_next == frames.size() && out_open < 0, $sformatf(
          "output stopped at frame %0d of %0d", out_next, frames.size()));
    if (ready_always) begin
      check(!in_ready_low_seen, "in_ready fell while out_ready was high");
      check(max_latency <= LATENCY_LIMIT, $sformatf("start to start latency %0d", max_latency));
    end

    $display("%s %s: %0d checks, %0d failures", failures == 0 ? "PASS" : "FAIL", test_name, checks,
             failures);
    $display("%0d frames, %0d out, %0d cut, %0d aborted, %0d refused, %0d runs", frames.size(),
             out_frames, out_cut, stat_aborted, stat_refused, stat_runs);
    $display("start to start latency max %0d cycles over %0d frames", max_latency, latency_frames);
    if (failures != 0) $fatal(1, "resolver ingress unit test failed");
    $finish;
  end

endmodule
