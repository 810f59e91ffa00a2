// Unit testbench of the punt queue against a model of frames, end reports and queue rows.
module cal_punt_queue_tb;
  import cal_pkg::*;
  import cal_punt_queue_tb_pkg::*;

  localparam longint MAX_CYCLES = 4_000_000;
  localparam int unsigned LATENCY_MAX = 8;  // cycles from an eop beat to its end report, at most
  localparam int unsigned SETTLE_LIMIT = 5_000;
  localparam int unsigned HELD_IDLE = 50;  // idle cycles after a held run, before the release

  // The bound check counts a frame that left within this many cycles before a drop as still held,
  // because the rows of a frame read out may take a few cycles to return.
  localparam int unsigned FREE_MARGIN = 4;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = !clk;

  cal_seg_t [SEGS-1:0] lane_seg;
  cal_cause_e [SEGS-1:0] lane_cause;
  logic [SEGS-1:0] end_valid;
  logic [SEGS-1:0] end_overflow;
  cal_seg_bus_if punt ();

  cal_punt_queue u_dut (
      .clk         (clk),
      .rst         (rst),
      .lane_seg    (lane_seg),
      .lane_cause  (lane_cause),
      .end_valid   (end_valid),
      .end_overflow(end_overflow),
      .punt_bus    (punt.src)
  );

  // RESULTS
  longint cycle = 0;
  int unsigned checks = 0;
  int unsigned failures = 0;
  string test_name = "";

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 30) $display("ERROR [%s] cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  // INPUT DRIVER
  // Beats carry a prefix of valid lanes, at most two starts, with the size of each beat given by
  // the prefix list first and then by the shape.

  typedef enum int {
    SHAPE_FULL,
    SHAPE_CYCLE,
    SHAPE_RANDOM
  } shape_e;

  segment_plan plan = new();
  item_t next_items[$];  // plan that starts in the first cycle after a reset
  shape_e shape = SHAPE_FULL;
  int unsigned shape_prefix[$];
  int unsigned shape_cycle[$];
  int unsigned cycle_index = 0;
  int unsigned idle_percent = 0;  // chance of an idle beat, random shape
  bit junk_lanes = 1'b0;  // random fields in invalid lanes
  bit drive_in_reset = 1'b0;
  int unsigned reset_left = 0;
  bit swap_after_reset = 1'b0;

  // OUTPUT READY
  typedef enum int {
    READY_LOW,
    READY_HIGH,
    READY_RANDOM,
    READY_STALLS
  } ready_e;

  ready_e ready_mode = READY_LOW;
  int unsigned ready_percent = 50;
  int unsigned stall_per_mille = 10;
  int unsigned stall_left = 0;

  function automatic int unsigned beat_size();
    int unsigned size;
    if (shape_prefix.size() != 0) return shape_prefix.pop_front();
    case (shape)
      SHAPE_CYCLE: begin
        size = shape_cycle[cycle_index];
        cycle_index = (cycle_index + 1) % shape_cycle.size();
        return size;
      end
      SHAPE_RANDOM: return $urandom_range(99) < idle_percent ? 0 : $urandom_range(1, SEGS);
      default: return SEGS;
    endcase
  endfunction

  function automatic cal_seg_t junk_segment();
    cal_seg_t seg;
    seg = '0;
    if (junk_lanes) begin
      seg.start = $urandom_range(1);
      seg.eop   = $urandom_range(1);
      seg.empty = EMPTY_W'($urandom);
      seg.error = $urandom_range(1);
      seg.port  = PORT_W'($urandom);
      seg.data  = random_data($urandom, 0);
    end
    return seg;
  endfunction

  always @(negedge clk) begin
    int unsigned size;
    int unsigned lane;
    int unsigned starts;

    // reset, then the plan of the first cycle after it
    if (reset_left != 0) begin
      rst = 1'b1;
      reset_left--;
    end else begin
      if (rst && swap_after_reset) begin
        plan.items = next_items;
        next_items.delete();
        shape_prefix.push_front(SEGS);
        swap_after_reset = 1'b0;
      end
      rst = 1'b0;
    end

    // ready
    case (ready_mode)
      READY_LOW: punt.ready = 1'b0;
      READY_HIGH: punt.ready = 1'b1;
      READY_RANDOM: punt.ready = $urandom_range(99) < ready_percent;
      default: begin
        if (stall_left != 0) begin
          stall_left--;
          punt.ready = 1'b0;
        end else if ($urandom_range(999) < stall_per_mille) begin
          stall_left = $urandom_range(20, 400);
          punt.ready = 1'b0;
        end else begin
          punt.ready = 1'b1;
        end
      end
    endcase

    // input beat
    for (int s = 0; s < SEGS; s++) begin
      lane_seg[s]   = junk_segment();
      lane_cause[s] = any_cause();
    end
    if (plan.size() != 0 && (!rst || drive_in_reset)) begin
      size   = beat_size();
      lane   = 0;
      starts = 0;
      while (lane < size && plan.size() != 0) begin
        if (plan.items[0].seg.start && starts == 2) break;
        starts += plan.items[0].seg.start;
        lane_seg[lane]   = plan.items[0].seg;
        lane_cause[lane] = plan.items[0].cause;
        void'(plan.items.pop_front());
        lane++;
      end
    end
  end

  // MODEL STATE
  class end_beat;
    longint               cycle;
    logic      [SEGS-1:0] mask;
    punt_frame            frame [SEGS];
  endclass

  punt_frame frames[$];  // frames that can still count against the rows, in arrival order
  punt_frame out_queue[$];  // ended frames that may leave, in arrival order
  punt_frame open_frame;
  punt_frame out_frame;  // frame leaving at the output
  end_beat pending[$];  // eop beats waiting for their end reports
  int latency = -1;
  int unsigned next_id = 0;
  bit reset_seen = 1'b0;
  bit after_reset = 1'b0;
  int unsigned reset_starts = 0;  // frames that start in the first cycle after a reset

  // held output from an empty queue
  bit held_mode = 1'b0;
  int unsigned held_rows;  // rows of the frames kept so far
  int unsigned greedy_rows;
  int unsigned held_kept;
  int unsigned greedy_kept;
  int unsigned held_dropped;

  // output beat waiting for ready
  bit out_waiting = 1'b0;
  cal_seg_t [SEGS-1:0] waiting_seg;
  cal_meta_t [SEGS-1:0] waiting_meta;

  // STATISTICS
  longint frames_in = 0;
  longint frames_out = 0;
  longint segs_in = 0;
  longint segs_out = 0;
  longint overflows = 0;
  longint rolled_back = 0;
  longint cuts = 0;
  longint outside = 0;
  longint two_start_beats = 0;
  longint end_start_beats = 0;
  longint one_beat_frames = 0;
  longint short_beats_in_frame = 0;
  longint idle_beats_in_frame = 0;
  longint three_end_beats = 0;
  longint starts_by_lane[SEGS];
  longint ends_by_lane[SEGS];
  longint two_start_out_beats = 0;
  int unsigned max_rows = 0;
  int unsigned max_segs = 0;
  int least_bound = -1;  // least upper bound of rows held at a drop

  function automatic void clear_stats();
    frames_in = 0;
    frames_out = 0;
    segs_in = 0;
    segs_out = 0;
    overflows = 0;
    rolled_back = 0;
    cuts = 0;
    outside = 0;
    two_start_beats = 0;
    end_start_beats = 0;
    one_beat_frames = 0;
    short_beats_in_frame = 0;
    idle_beats_in_frame = 0;
    three_end_beats = 0;
    two_start_out_beats = 0;
    for (int s = 0; s < SEGS; s++) begin
      starts_by_lane[s] = 0;
      ends_by_lane[s]   = 0;
    end
    max_rows = 0;
    max_segs = 0;
    least_bound = -1;
  endfunction

  function automatic void forget();
    frames.delete();
    out_queue.delete();
    pending.delete();
    open_frame  = null;
    out_frame   = null;
    out_waiting = 1'b0;
    held_rows   = 0;
    greedy_rows = 0;
  endfunction

  // ROW BOUND
  // Upper bound of the rows held when a frame started: every earlier frame that was not rolled
  // back, not reported dropped by then, and had not left by then.
  function automatic int unsigned rows_before(punt_frame f);
    int unsigned held;
    held = 0;
    foreach (frames[i]) begin
      if (frames[i] == f) break;
      if (frames[i].state == FRAME_CUT || frames[i].error) continue;
      if (frames[i].report == REPORT_OVERFLOW && frames[i].report_cycle < f.start_cycle) continue;
      if (frames[i].out_end_cycle >= 0 && frames[i].out_end_cycle + FREE_MARGIN < f.start_cycle)
        continue;
      held += frames[i].rows();
    end
    return held;
  endfunction

  // END REPORTS
  function automatic void take_report(punt_frame f, bit overflow);
    bit fits;
    int unsigned held;
    f.report_cycle = cycle;
    if (held_mode) begin
      held = held_rows;
      fits = held_rows + f.rows() <= QUEUE_ROWS;
    end else begin
      held = rows_before(f);
      fits = held + f.rows() <= QUEUE_ROWS;
    end
    if (overflow) begin
      f.report = REPORT_OVERFLOW;
      overflows++;
      check(f.out_count == 0 && f != out_frame, $sformatf(
            "%s reported dropped after it began to leave", f.describe()));
      if (f.error) begin
        check(!fits, $sformatf(
              "%s, an error frame, reported as overflow with at most %0d of %0d rows held",
              f.describe(),
              held,
              QUEUE_ROWS
              ));
      end else begin
        check(!fits, $sformatf(
              "%s dropped with at most %0d of %0d rows held", f.describe(), held, QUEUE_ROWS));
      end
      if (!held_mode && (least_bound < 0 || held < least_bound)) least_bound = held;
    end else begin
      f.report = REPORT_KEPT;
      if (!f.error) begin
        check(!f.must_drop, $sformatf("%s reported kept but the output passed over it", f.describe()
              ));
        if (held_mode) held_rows += f.rows();
      end
    end
    if (held_mode && !f.error) begin
      if (greedy_rows + f.rows() <= QUEUE_ROWS) begin
        greedy_rows += f.rows();
        greedy_kept++;
      end
      if (overflow) held_dropped++;
      else held_kept++;
    end
  endfunction

  // Reports appear a fixed number of cycles after the eop beat; the first one sets that number.
  function automatic void observe_ends();
    end_beat beat;
    logic [SEGS-1:0] want;
    check((end_overflow & ~end_valid) == '0, $sformatf(
          "end_overflow %b without end_valid %b", end_overflow, end_valid));
    if (latency < 0) begin
      if (end_valid != '0) begin
        if (pending.size() == 0) begin
          check(1'b0, $sformatf("end report %b with no frame end before it", end_valid));
        end else begin
          latency = int'(cycle - pending[0].cycle);
          $display("MEASURE end report %0d cycles after its eop beat", latency);
          check(latency >= 1 && latency <= LATENCY_MAX, $sformatf(
                "first end report %0d cycles after its eop beat", latency));
        end
      end else if (pending.size() != 0 && cycle - pending[0].cycle > LATENCY_MAX) begin
        check(1'b0, $sformatf(
              "no end report within %0d cycles of the eop beat of cycle %0d",
              LATENCY_MAX,
              pending[0].cycle
              ));
        while (pending.size() != 0 && cycle - pending[0].cycle > LATENCY_MAX) begin
          beat = pending.pop_front();
          for (int s = 0; s < SEGS; s++) if (beat.mask[s]) beat.frame[s].report = REPORT_MISSING;
        end
      end
    end
    if (latency < 0) return;

    beat = null;
    while (pending.size() != 0 && pending[0].cycle + latency < cycle) begin
      check(1'b0, "an end report was passed over");
      void'(pending.pop_front());
    end
    if (pending.size() != 0 && pending[0].cycle + latency == cycle) beat = pending.pop_front();
    want = beat == null ? '0 : beat.mask;
    check(
        end_valid == want, $sformatf(
        "end_valid %b, expected %b for the eop beat of cycle %0d", end_valid, want, cycle - latency
        ));
    if (beat == null) return;
    for (int s = 0; s < SEGS; s++) begin
      if (!beat.mask[s]) continue;
      if (end_valid[s]) take_report(beat.frame[s], end_overflow[s]);
      else beat.frame[s].report = REPORT_MISSING;
    end
  endfunction

  // OUTPUT
  function automatic punt_frame match_start(cal_seg_t seg, int unsigned lane);
    int found;
    punt_frame f;
    found = -1;
    foreach (out_queue[i]) begin
      if (out_queue[i].segs[0].data == seg.data) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      check(1'b0, $sformatf(
            "unexpected start segment in output lane %0d (serial %0d, index %0d)",
            lane,
            seg.data[31:0],
            seg.data[47:32]
            ));
      return null;
    end
    for (int i = 0; i < found; i++) begin
      f = out_queue.pop_front();
      check(f.report != REPORT_KEPT, $sformatf(
            "%s was kept, but a later frame left before it", f.describe()));
      if (f.report == REPORT_NONE) f.must_drop = 1'b1;
    end
    f = out_queue.pop_front();
    check(f.report != REPORT_OVERFLOW, $sformatf("%s was reported dropped, but leaves", f.describe()
          ));
    return f;
  endfunction

  function automatic void take_segment(cal_seg_t seg, cal_meta_t meta, int unsigned lane);
    cal_seg_t want;
    want = out_frame.segs[out_frame.out_count];
    check(
        seg.start == want.start && seg.eop == want.eop && seg.empty == want.empty
          && seg.error == want.error && seg.data == want.data,
        $sformatf(
        "%s segment %0d in output lane %0d: start %0d eop %0d empty %0d error %0d data %h, expected start %0d eop %0d empty %0d error %0d data %h",
        out_frame.describe(),
        out_frame.out_count,
        lane,
        seg.start,
        seg.eop,
        seg.empty,
        seg.error,
        seg.data[63:0],
        want.start,
        want.eop,
        want.empty,
        want.error,
        want.data[63:0]
        ));
    if (want.start) begin
      check(seg.port == want.port && meta.cause == out_frame.cause, $sformatf(
            "%s start: port %0d cause %0d, expected port %0d cause %0d",
            out_frame.describe(),
            seg.port,
            meta.cause,
            want.port,
            out_frame.cause
            ));
    end
    out_frame.out_count++;
    if (out_frame.out_count == out_frame.segs.size()) begin
      out_frame.out_end_cycle = cycle;
      frames_out++;
      out_frame = null;
    end
  endfunction

  function automatic void observe_output();
    bit any;
    int unsigned starts;
    cal_seg_t seg;
    any = 1'b0;
    for (int s = 0; s < SEGS; s++) any |= punt.seg[s].valid;

    // a beat not taken stays as it is
    if (out_waiting) begin
      for (int s = 0; s < SEGS; s++) begin
        check(
            punt.seg[s].valid == waiting_seg[s].valid
              && (!waiting_seg[s].valid || punt.seg[s] == waiting_seg[s]
                  && (!waiting_seg[s].start || punt.meta[s].cause == waiting_meta[s].cause)),
            $sformatf("output lane %0d changed while ready was low", s));
      end
    end
    out_waiting  = any && !punt.ready;
    waiting_seg  = punt.seg;
    waiting_meta = punt.meta;
    if (!any || !punt.ready) return;

    starts = 0;
    for (int s = 0; s < SEGS; s++) begin
      seg = punt.seg[s];
      if (!seg.valid) continue;
      segs_out++;
      starts += seg.start;
      if (seg.start) begin
        if (out_frame != null) begin
          check(1'b0, $sformatf(
                "start in output lane %0d while %s has %0d of %0d segments out",
                s,
                out_frame.describe(),
                out_frame.out_count,
                out_frame.segs.size()
                ));
        end
        out_frame = match_start(seg, s);
      end else if (out_frame == null) begin
        check(1'b0, $sformatf("segment outside a frame in output lane %0d", s));
      end
      if (out_frame != null) take_segment(seg, punt.meta[s], s);
    end
    check(starts <= 2, $sformatf("%0d starts in one output beat", starts));
    if (starts == 2) two_start_out_beats++;
  endfunction

  // INPUT
  function automatic void observe_input();
    end_beat beat;
    bit gap;
    bit ended;
    int unsigned starts;
    int unsigned valid;
    int unsigned eops;
    cal_seg_t seg;
    beat = new();
    gap = 1'b0;
    ended = 1'b0;
    starts = 0;
    valid = 0;
    eops = 0;
    beat.cycle = cycle;
    beat.mask = '0;
    for (int s = 0; s < SEGS; s++) valid += lane_seg[s].valid;
    if (open_frame != null && valid < SEGS) begin
      if (valid == 0) idle_beats_in_frame++;
      else short_beats_in_frame++;
    end
    for (int s = 0; s < SEGS; s++) begin
      seg = lane_seg[s];
      if (!seg.valid) begin
        gap = 1'b1;
        continue;
      end
      check(!gap, "testbench: valid input lanes are not a prefix");
      segs_in++;
      if (seg.start) begin
        starts++;
        starts_by_lane[s]++;
        if (ended) end_start_beats++;
        if (open_frame != null) begin
          open_frame.state = FRAME_CUT;
          cuts++;
        end
        open_frame = new(next_id, int'(lane_cause[s]), s, cycle);
        next_id++;
        frames.push_back(open_frame);
        frames_in++;
      end
      if (open_frame == null) begin
        outside++;
        continue;
      end
      open_frame.segs.push_back(seg);
      check(open_frame.segs.size() <= MAX_SEGMENTS, "testbench: frame above 288 segments");
      if (seg.eop) begin
        open_frame.state = FRAME_ENDED;
        open_frame.end_cycle = cycle;
        open_frame.error = seg.error;
        if (open_frame.start_cycle == cycle) one_beat_frames++;
        if (seg.error) rolled_back++;
        else out_queue.push_back(open_frame);
        beat.mask[s]  = 1'b1;
        beat.frame[s] = open_frame;
        ends_by_lane[s]++;
        eops++;
        ended = 1'b1;
        open_frame = null;
      end
    end
    if (starts == 2) two_start_beats++;
    if (eops >= 3) three_end_beats++;
    if (beat.mask != '0) pending.push_back(beat);
  endfunction

  // OCCUPANCY
  // Rows and segments of the frames in the queue that are neither rolled back nor dropped, an
  // upper bound because frames not yet reported count as kept.
  function automatic void measure();
    int unsigned rows;
    int unsigned segs;
    rows = 0;
    segs = 0;
    foreach (frames[i]) begin
      if (frames[i].gone() || frames[i].out_end_cycle >= 0) continue;
      rows += frames[i].rows();
      segs += frames[i].segs.size() - frames[i].out_count;
    end
    if (rows > max_rows) max_rows = rows;
    if (segs > max_segs) max_segs = segs;
  endfunction

  // A frame stops counting once it and everything about it is settled and it cannot be one of
  // the earlier frames of a frame still to be reported.
  function automatic void prune();
    longint oldest;
    punt_frame f;
    oldest = cycle + 1;
    foreach (frames[i]) begin
      if (frames[i].state != FRAME_CUT && frames[i].report == REPORT_NONE) begin
        oldest = frames[i].start_cycle;
        break;
      end
    end
    while (frames.size() != 0) begin
      f = frames[0];
      if (f.state == FRAME_OPEN || f.state == FRAME_ENDED && f.report == REPORT_NONE) break;
      if (f.state == FRAME_ENDED && !f.error && f.report != REPORT_MISSING) begin
        if (f.report == REPORT_OVERFLOW && f.report_cycle >= oldest) break;
        if (f.report == REPORT_KEPT && (f.out_end_cycle < 0 || f.out_end_cycle + FREE_MARGIN
                                        >= oldest))
          break;
      end
      void'(frames.pop_front());
    end
  endfunction

  function automatic void check_controls();
    for (int s = 0; s < SEGS; s++) begin
      check(!$isunknown({punt.seg[s].valid, punt.seg[s].start, punt.seg[s].eop}), $sformatf(
            "output lane %0d control unknown", s));
      if (punt.seg[s].valid === 1'b1) begin
        check(!$isunknown({punt.seg[s].empty, punt.seg[s].error}), $sformatf(
              "output lane %0d empty or error unknown", s));
        if (punt.seg[s].start === 1'b1)
          check(!$isunknown(punt.meta[s].cause), $sformatf("output lane %0d cause unknown", s));
      end
    end
    check(!$isunknown({end_valid, end_overflow}), "end report unknown");
  endfunction

  // CYCLE MODEL
  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      forget();
      reset_seen  = 1'b1;
      after_reset = 1'b1;
    end else if (reset_seen) begin
      check_controls();
      if (after_reset) begin
        if (lane_seg[0].valid && lane_seg[0].start) reset_starts++;
        for (int s = 0; s < SEGS; s++) begin
          check(punt.seg[s].valid === 1'b0, $sformatf(
                "output lane %0d valid in the first cycle after reset", s));
        end
        check(end_valid === '0, "end report in the first cycle after reset");
        after_reset = 1'b0;
      end
      observe_ends();
      observe_output();
      observe_input();
      measure();
      if (frames.size() > 64) prune();
    end
  end

  // TEST STEPS
  task automatic run_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic apply_reset(int unsigned n);
    @(posedge clk);
    reset_left = n;
    wait (reset_left == 0);
    @(posedge clk);
    @(posedge clk);
  endtask

  // Nothing left to leave, report or drive
  function automatic bit drained();
    if (plan.size() != 0 || open_frame != null || pending.size() != 0 || out_frame != null)
      return 1'b0;
    foreach (out_queue[i]) begin
      if (out_queue[i].report == REPORT_NONE || out_queue[i].report == REPORT_KEPT) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit reported();
    if (plan.size() != 0 || open_frame != null || pending.size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_plan();
    while (plan.size() != 0) @(posedge clk);
  endtask

  // Release the output and wait until every kept frame has left. A queue that does not drain is
  // reset with the model, so that the rest of the test starts in step.
  task automatic settle();
    int unsigned waited;
    ready_mode = READY_HIGH;
    wait_plan();
    waited = 0;
    while (!drained() && waited < SETTLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited == SETTLE_LIMIT) begin
      check(1'b0, $sformatf(
            "queue did not drain in %0d cycles: %0d frames to leave, %0d reports due, %s open",
            SETTLE_LIMIT,
            out_queue.size(),
            pending.size(),
            open_frame == null ? "none" : "a frame"
            ));
      apply_reset(2);
      return;
    end
    run_cycles(8);
    foreach (out_queue[i]) begin
      check(out_queue[i].report == REPORT_OVERFLOW || out_queue[i].report == REPORT_MISSING,
            $sformatf("%s was kept and never left", out_queue[i].describe()));
    end
    out_queue.delete();
    if (out_frame != null) begin
      check(1'b0, $sformatf(
            "%s left only %0d of %0d segments",
            out_frame.describe(),
            out_frame.out_count,
            out_frame.segs.size()
            ));
      out_frame = null;
    end
    open_frame = null;
    frames.delete();
  endtask

  // Hold the output from an empty queue
  task automatic begin_held();
    settle();
    ready_mode = READY_LOW;
    run_cycles(2);
    held_mode = 1'b1;
    held_rows = 0;
    greedy_rows = 0;
    held_kept = 0;
    greedy_kept = 0;
    held_dropped = 0;
  endtask

  task automatic end_held();
    int unsigned waited;
    wait_plan();
    waited = 0;
    while (!reported() && waited < SETTLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < SETTLE_LIMIT, "held run did not end");
    run_cycles(HELD_IDLE);
    held_mode = 1'b0;
    settle();
  endtask

  // Back-to-back frames of one length with the output held
  task automatic held_frames(string name, int unsigned length, int unsigned count);
    begin_held();
    for (int unsigned i = 0; i < count; i++) plan.add_frame(length);
    end_held();
    $display("MEASURE %s: %0d kept, %0d dropped, greedy %0d, rows kept %0d of %0d", name,
             held_kept, held_dropped, greedy_kept, held_rows, QUEUE_ROWS);
  endtask

  function automatic int unsigned frames_to_fill(int unsigned length);
    return QUEUE_ROWS / ((length + SEGS - 1) / SEGS) + 8;
  endfunction

  function automatic void set_shape(shape_e kind);
    shape = kind;
    shape_prefix.delete();
    if (kind == SHAPE_CYCLE) begin
      shape_cycle = {3, 1, 4, 2};
      cycle_index = 0;
    end
  endfunction

  // TESTS

  // The report's pattern: frames reach the queue three, four and one segments to a beat
  task automatic test_report();
    int unsigned sizes[$];
    sizes = {6, 7, 12, 16, 20, 32, 128};

    // 256-byte frames as the segment buffer delivers them
    set_shape(SHAPE_FULL);
    begin_held();
    shape_prefix = {3};
    for (int i = 0; i < 80; i++) plan.add_frame(8);
    end_held();
    $display("MEASURE report 256-byte frames, 3-4-1 segments a beat: %0d of 80 kept, %0d expected",
             held_kept, QUEUE_ROWS / 2);
    check(held_kept >= QUEUE_ROWS / 2, $sformatf(
          "256-byte frames at 3-4-1: %0d kept, at least %0d expected", held_kept, QUEUE_ROWS / 2));

    // 27 such frames and a 9,216-byte frame take 126 rows
    begin_held();
    shape_prefix = {3};
    for (int i = 0; i < 27; i++) plan.add_frame(8);
    plan.add_frame(MAX_SEGMENTS);
    end_held();
    $display("MEASURE report 27 frames of 256 bytes and one of 9,216: %0d of 28 kept", held_kept);
    check(held_kept == 28, $sformatf(
          "27 frames of 256 bytes and one of 9,216: %0d of 28 kept", held_kept));

    // the same frames aligned, and with an idle beat between frames
    held_frames("report 256-byte frames aligned", 8, 80);
    check(held_kept >= QUEUE_ROWS / 2, $sformatf(
          "aligned 256-byte frames: %0d kept, at least %0d expected", held_kept, QUEUE_ROWS / 2));
    set_shape(SHAPE_CYCLE);
    shape_cycle = {4, 4, 0};
    held_frames("report 256-byte frames with an idle beat between", 8, 80);
    check(held_kept >= QUEUE_ROWS / 2, $sformatf(
          "256-byte frames with idle beats: %0d kept, at least %0d expected",
          held_kept,
          QUEUE_ROWS / 2
          ));
    set_shape(SHAPE_FULL);

    // the report's other sizes, delivered the same way
    foreach (sizes[i]) begin
      begin_held();
      shape_prefix = {3};
      for (int unsigned k = 0; k < frames_to_fill(sizes[i]); k++) plan.add_frame(sizes[i]);
      end_held();
      $display("MEASURE report %0d-byte frames, first beat of 3: %0d kept, greedy %0d",
               sizes[i] * SEG_BYTES, held_kept, greedy_kept);
    end
  endtask

  // Back-to-back frames of each length from a start lane, in three beat shapes
  task automatic test_held(int unsigned lane);
    int unsigned lengths[$];
    shape_e shapes[3];
    string shape_names[3];
    int unsigned short_cases;
    lengths = {
      1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 16, 17, 24, 31, 33, 64, 100, 128, 129, MAX_SEGMENTS
    };
    shapes = '{SHAPE_FULL, SHAPE_CYCLE, SHAPE_RANDOM};
    shape_names = '{"full beats", "beats of 3-1-4-2", "random beats"};
    idle_percent = 10;
    short_cases = 0;
    foreach (shapes[k]) begin
      foreach (lengths[i]) begin
        set_shape(shapes[k]);
        begin_held();

        // a lead frame of lane segments puts the first frame in that lane of a full beat
        shape_prefix = {SEGS};
        if (lane != 0) plan.add_frame(lane);
        for (int unsigned n = 0; n < frames_to_fill(lengths[i]); n++) plan.add_frame(lengths[i]);
        end_held();
        $display("MEASURE lane %0d, %s, %0d segments: %0d kept, greedy %0d%s", lane, shape_names[k],
                 lengths[i], held_kept, greedy_kept, held_kept < greedy_kept ? ", short" : "");
        if (held_kept < greedy_kept) short_cases++;
      end
    end
    $display("MEASURE lane %0d: %0d of %0d cases kept fewer frames than greedy", lane, short_cases,
             $size(shapes) * lengths.size());
    check(starts_by_lane[lane] != 0, "no frame started in the lane under test");
  endtask

  // Every alignment the segment buffer can give was seen
  function automatic void check_alignments();
    $display(
        "MEASURE starts by lane %0d %0d %0d %0d, ends by lane %0d %0d %0d %0d, two starts %0d, end and start %0d, one-beat frames %0d, three ends %0d, short beats in a frame %0d, idle %0d, outside segments %0d, output beats with two starts %0d",
        starts_by_lane[0], starts_by_lane[1], starts_by_lane[2], starts_by_lane[3],
        ends_by_lane[0], ends_by_lane[1], ends_by_lane[2], ends_by_lane[3], two_start_beats,
        end_start_beats, one_beat_frames, three_end_beats, short_beats_in_frame,
        idle_beats_in_frame, outside, two_start_out_beats);
    for (int s = 0; s < SEGS; s++) begin
      check(starts_by_lane[s] != 0 && ends_by_lane[s] != 0, $sformatf(
            "no frame started or ended in lane %0d", s));
    end
    check(
        two_start_beats != 0 && end_start_beats != 0 && one_beat_frames != 0
          && three_end_beats != 0,
        "no beat with two starts, an end and a start, three ends, or a one-beat frame");
    check(short_beats_in_frame != 0 && idle_beats_in_frame != 0 && outside != 0,
          "no short or idle beat inside a frame, or no segment outside a frame");
    check(rolled_back != 0 && cuts != 0, "no error end or cut");
  endfunction

  function automatic int unsigned pick_length(int unsigned profile);
    case (profile)
      0: return $urandom_range(1, 12);
      1: return $urandom_range(99) < 90 ? $urandom_range(1, 40) : $urandom_range(41, MAX_SEGMENTS);
      default: return $urandom_range(13, MAX_SEGMENTS);
    endcase
  endfunction

  // Frames of a phase, with error ends, cuts and segments outside frames
  function automatic void plan_frames(int unsigned count, int unsigned profile,
                                      int unsigned error_percent, int unsigned cut_percent,
                                      int unsigned outside_percent, int unsigned min_length = 1);
    int unsigned length;
    for (int unsigned i = 0; i < count; i++) begin
      length = pick_length(profile);
      if (length < min_length) length = min_length;

      // a cut frame is followed by the start that cuts it
      if ($urandom_range(99) < cut_percent && length > 1 && i + 1 < count) begin
        plan.add_frame(length, 1'b0, $urandom_range(1, length - 1));
        continue;
      end
      plan.add_frame(length, $urandom_range(99) < error_percent);
      if ($urandom_range(99) < outside_percent) plan.add_outside($urandom_range(1, 5));
    end
  endfunction

  // Beat sizes of a phase. A cycle of sizes ends with a full beat, so idle beats never stall it.
  function automatic void random_shape();
    int unsigned roll;
    roll = $urandom_range(3);
    if (roll == 0) begin
      set_shape(SHAPE_FULL);
    end else if (roll == 1) begin
      set_shape(SHAPE_CYCLE);
      shape_cycle.delete();
      for (int i = $urandom_range(0, 5); i > 0; i--) shape_cycle.push_back($urandom_range(SEGS));
      shape_cycle.push_back(SEGS);
    end else begin
      set_shape(SHAPE_RANDOM);
    end
    idle_percent = $urandom_range(1) == 0 ? $urandom_range(5, 40) : 0;
    junk_lanes   = $urandom_range(1);
  endfunction

  function automatic void random_ready();
    case ($urandom_range(
        3
    ))
      0: ready_mode = READY_HIGH;
      1: ready_mode = READY_STALLS;
      default: ready_mode = READY_RANDOM;
    endcase
    ready_percent   = $urandom_range(10, 95);
    stall_per_mille = $urandom_range(2, 20);
  endfunction

  // Random phases: held from an empty queue with the greedy rule, or free with the bound rule
  task automatic test_random(int unsigned phases, bit every_alignment = 1'b1);
    int unsigned profile;
    for (int p = 0; p < phases; p++) begin
      random_shape();
      profile = $urandom_range(2);
      if ($urandom_range(2) == 0) begin
        begin_held();
        plan_frames(profile == 2 ? $urandom_range(3, 12) : $urandom_range(20, 150), profile,
                    $urandom_range(1) * 15, $urandom_range(1) * 3, $urandom_range(1) * 4);
        end_held();
        $display("MEASURE random phase %0d held: %0d kept, greedy %0d, %0d dropped", p, held_kept,
                 greedy_kept, held_dropped);
      end else begin
        random_ready();
        plan_frames($urandom_range(50, 300), profile, $urandom_range(1) * 10, $urandom_range(1) * 2,
                    $urandom_range(1) * 3);
        wait_plan();
        if ($urandom_range(3) == 0) run_cycles($urandom_range(300));
      end
    end
    settle();
    $display("MEASURE random: %0d frames in, %0d out, %0d dropped, %0d rolled back, %0d cut",
             frames_in, frames_out, overflows, rolled_back, cuts);
    $display(
        "MEASURE random: least upper bound of rows held at a drop %0d, most rows of frames not yet out %0d",
        least_bound, max_rows);
    if (every_alignment) check_alignments();
    check(overflows != 0, "no frame dropped");
  endtask

  // Every segment filled with frames of two segments or more and the output always ready
  task automatic test_full_rate();
    int unsigned lengths[$];
    longint first;
    longint first_in;
    longint first_out;
    lengths = {2, 3, 5, 6, 9};
    set_shape(SHAPE_FULL);
    junk_lanes = 1'b0;
    settle();
    foreach (lengths[i]) begin
      first = cycle;
      first_in = segs_in;
      first_out = segs_out;
      for (int n = 0; n < 600; n++) plan.add_frame(lengths[i]);
      wait_plan();
      $display("MEASURE full rate, %0d segments: %0.2f segments a cycle in, %0.2f out", lengths[i],
               real'(segs_in - first_in) / real'(cycle - first),
               real'(segs_out - first_out) / real'(cycle - first));
    end
    first = cycle;
    first_in = segs_in;
    plan_frames(3000, 0, 0, 0, 0, 2);
    plan_frames(600, 1, 0, 0, 0, 2);
    plan_frames(60, 2, 0, 0, 0, 2);
    wait_plan();
    $display("MEASURE full rate, mixed lengths: %0.2f segments a cycle in",
             real'(segs_in - first_in) / real'(cycle - first));
    settle();
    $display(
        "MEASURE full rate: %0d frames in, %0d out, %0d dropped, most segments held %0d, most rows of frames not yet out %0d",
        frames_in, frames_out, overflows, max_segs, max_rows);
    check(overflows == 0, $sformatf(
          "%0d frames dropped at full rate with the output ready", overflows));
    check(frames_out == frames_in, $sformatf("%0d of %0d frames left", frames_out, frames_in));
  endtask

  // Reset in mid-traffic, then a frame in the first cycle after reset
  task automatic test_reset();
    for (int round = 0; round < 8; round++) begin
      random_shape();
      if (round % 3 == 0) ready_mode = READY_LOW;
      else random_ready();
      plan_frames(80, 1, 10, 2, 2);
      run_cycles($urandom_range(20, 300));
      drive_in_reset = round % 2;
      next_items.delete();
      begin
        segment_plan after;
        after = new();
        after.serial = 32'h8000_0000 + round * 1000;
        for (int i = $urandom_range(1, 30); i > 0; i--) after.add_frame(pick_length(1));
        next_items = after.items;
      end
      swap_after_reset = 1'b1;
      apply_reset($urandom_range(1, 4));
      drive_in_reset = 1'b0;
      if ($urandom_range(1)) random_ready();
      wait_plan();
      settle();
    end
    check(reset_starts == 8, $sformatf(
          "%0d of 8 resets followed by a start in the next cycle", reset_starts));
    test_random(6, 1'b0);
  endtask

  // Alignments named one by one, under a ready output, random ready and a held output
  function automatic void corner_plan();
    // the end of one frame and the start of the next in each lane pair
    for (int unsigned e = 0; e < SEGS; e++) begin
      plan.add_frame(SEGS + e + 1);
      plan.add_frame(6 + e);
    end

    // two starts in one beat, and a frame that starts and ends in one beat in each place
    plan.add_frame(2);
    plan.add_frame(5);
    plan.add_frame(3);
    plan.add_frame(2);
    plan.add_frame(4);
    plan.add_frame(1);
    plan.add_frame(1);
    plan.add_frame(2);
    plan.add_frame(3);
    plan.add_frame(1);
    plan.add_frame(6);
    plan.add_frame(1);
    plan.add_frame(1);

    // three ends in one beat
    plan.add_frame(5);
    plan.add_frame(1);
    plan.add_frame(1);
    plan.add_frame(7);
    plan.add_frame(1);
    plan.add_frame(1);

    // error ends rolled back in the beat of the next start, and back to back
    plan.add_frame(6, 1'b1);
    plan.add_frame(3);
    plan.add_frame(1, 1'b1);
    plan.add_frame(1, 1'b1);
    plan.add_frame(2, 1'b1);
    plan.add_frame(9);
    plan.add_frame(MAX_SEGMENTS, 1'b1);
    plan.add_frame(4);

    // cuts: in the beat of the frame's start, across beats, and twice in a row
    plan.add_frame(5, 1'b0, 1);
    plan.add_frame(3);
    plan.add_frame(12, 1'b0, 7);
    plan.add_frame(9, 1'b0, 3);
    plan.add_frame(2);

    // segments outside frames, with the next start in the same beat
    plan.add_frame(3);
    plan.add_outside(2);
    plan.add_frame(5);
    plan.add_outside(5);
    plan.add_frame(1);
    plan.add_outside(1);
    plan.add_frame(MAX_SEGMENTS);
  endfunction

  task automatic test_corners();
    // full beats, then single segments and idle beats inside frames
    for (int pass = 0; pass < 6; pass++) begin
      case (pass % 3)
        0: set_shape(SHAPE_FULL);
        1: begin
          set_shape(SHAPE_CYCLE);
          shape_cycle = {1, 1, 2, 0, 3, 4, 0, 1};
        end
        default: begin
          set_shape(SHAPE_RANDOM);
          idle_percent = 30;
        end
      endcase
      junk_lanes = pass >= 3;
      if (pass < 3) begin
        ready_mode = pass == 0 ? READY_HIGH : READY_RANDOM;
        ready_percent = 40;
        corner_plan();
        wait_plan();
        settle();
      end else begin
        begin_held();
        corner_plan();
        end_held();
        $display("MEASURE corners held, pass %0d: %0d kept, greedy %0d", pass, held_kept,
                 greedy_kept);
      end
    end

    // a dropped jumbo frame leaves its rows to the frames after it
    set_shape(SHAPE_FULL);
    junk_lanes = 1'b0;
    begin_held();
    plan.add_frame(MAX_SEGMENTS);
    plan.add_frame(MAX_SEGMENTS);
    for (int i = 0; i < 58; i++) plan.add_frame(1);
    end_held();
    $display("MEASURE jumbo, dropped jumbo, 58 single segments: %0d kept, greedy %0d", held_kept,
             greedy_kept);
    check(held_kept >= 57, $sformatf(
          "%0d kept after a dropped jumbo, at least 57 expected", held_kept));

    // an error frame rolled back in the beat where the last frame that fits starts
    begin_held();
    for (int i = 0; i < QUEUE_ROWS - 1; i++) plan.add_frame(SEGS);
    plan.add_frame(5, 1'b1);
    plan.add_frame(SEGS);
    plan.add_frame(SEGS);
    end_held();
    $display("MEASURE 127 rows, an error frame, then a frame of one row: %0d kept, greedy %0d",
             held_kept, greedy_kept);
    check(held_kept >= QUEUE_ROWS, $sformatf(
          "%0d kept after a rollback next to the last row, at least %0d expected",
          held_kept,
          QUEUE_ROWS
          ));

    // one-segment frames fill every row
    held_frames("single segments", 1, QUEUE_ROWS + 12);
    check(held_kept >= QUEUE_ROWS, $sformatf("%0d single segments kept", held_kept));
    check_alignments();
  endtask

  // MAIN
  initial begin
    int unsigned lane;
    for (int s = 0; s < SEGS; s++) begin
      lane_seg[s]   = '0;
      lane_cause[s] = CAUSE_NONE;
    end
    punt.ready = 1'b0;
    clear_stats();
    if (!$value$plusargs("test=%s", test_name)) test_name = "corners";
    if (!$value$plusargs("lane=%d", lane)) lane = 0;
    fork
      begin
        while (cycle < MAX_CYCLES) @(posedge clk);
        check(1'b0, "test ran out of cycles");
        $display("FAIL punt_queue_%s: out of cycles", test_name);
        $fatal(1, "punt queue unit test hung");
      end
    join_none
    apply_reset(3);
    case (test_name)
      "report": test_report();
      "held": test_held(lane);
      "random": test_random(40);
      "full_rate": test_full_rate();
      "reset": test_reset();
      "corners": test_corners();
      default: check(1'b0, {"unknown test ", test_name});
    endcase
    settle();
    check(latency >= 0, "no end report seen");
    $display("MEASURE %0d frames in, %0d out, %0d dropped, %0d rolled back, %0d cut, latency %0d",
             frames_in, frames_out, overflows, rolled_back, cuts, latency);
    $display("%s punt_queue_%s: %0d checks, %0d failures", failures == 0 ? "PASS" : "FAIL",
             test_name, checks, failures);
    if (failures != 0) $fatal(1, "punt queue unit test failed");
    $finish;
  end

endmodule
