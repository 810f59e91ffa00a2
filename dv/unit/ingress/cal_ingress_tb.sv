// Self-checking unit testbench of the ingress against the reference model.
module cal_ingress_tb;
  import cal_pkg::*;
  import cal_ingress_tb_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned DRAIN_CYCLES = 24;
  localparam int unsigned DESC_EARLIEST = 4;  // cycles from resolving beat to descriptor
  localparam int unsigned DESC_LATEST = 5;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst;

  always #5 clk = !clk;

  cal_seg_bus_if in_bus ();
  cal_cfg_if cfg ();
  cal_dbuf_wr_if dbuf_wr ();
  cal_desc_if desc_bus ();
  cal_epoch_if epoch ();
  cal_event_if events ();

  cal_ingress u_dut (
      .clk    (clk),
      .rst    (rst),
      .in_bus (in_bus.mon),
      .cfg    (cfg.user),
      .dbuf_wr(dbuf_wr.src),
      .desc   (desc_bus.src),
      .epoch  (epoch.ing),
      .events (events.ing)
  );

  assign in_bus.meta = '0;
  assign in_bus.ready = 1'b1;
  assign epoch.rd_next = '0;
  assign events.ev = '0;

  // RESULTS
  longint cycle = 0;
  longint trace_from = 0;
  longint trace_to = -1;
  int checks = 0;
  int failures = 0;
  string test_name = "";

  task automatic check(input bit ok, input string what);
    checks += 1;
    if (!ok) begin
      failures += 1;
      if (failures <= 20) $display("ERROR [%s] cycle %0d: %s", test_name, cycle, what);
    end
  endtask

  // ENVIRONMENT KNOBS
  int drain_pct = 100;  // data buffer read chance a cycle
  int key_pct = 100;  // key FIFO pop chance a cycle
  int frame_pct = 100;  // editor take chance a cycle
  int epoch_pct = 0;  // chance a cycle that the epoch or base changes
  int idle_beat_pct = 0;  // chance of an idle beat between queued beats
  bit reset_request = 0;

  // DATA BUFFER AND SCHEDULER STAND-INS
  int occupancy = 0;
  int pop_now = 0;
  int key_queue[2] = '{0, 0};
  int results_ready = 0;

  // MODEL AND SCOREBOARD
  ingress_model model = new();
  exp_beat_t exp_beats[$];
  int next_seq = 0;

  // STIMULUS SLOTS, four to a beat
  cal_seg_t slots[$];

  function automatic void add_idle(int n);
    for (int i = 0; i < n; i++) slots.push_back(idle_segment());
  endfunction

  function automatic void pad_beat();
    while (slots.size() % SEGS != 0) slots.push_back(idle_segment());
  endfunction

  function automatic int starts_in_open_beat();
    int n = 0;
    for (int i = slots.size() - slots.size() % SEGS; i < slots.size(); i++) begin
      if (slots[i].valid && slots[i].start) n += 1;
    end
    return n;
  endfunction

  // Queue a frame; legal traffic moves a third start of a beat into the next beat
  function automatic void add_frame(bytes_t b, int error_at = -1, bit legal = 1, int gap_pct = 0);
    cal_seg_t segs[$];
    frame_segments(b, PORT_W'($urandom_range(0, 3)), error_at, segs);
    if (legal && starts_in_open_beat() >= 2) pad_beat();
    foreach (segs[k]) begin
      if (k > 0 && gap_pct > 0 && $urandom_range(1, 100) <= gap_pct) begin
        add_idle($urandom_range(1, 6));
      end
      slots.push_back(segs[k]);
    end
  endfunction

  function automatic bytes_t mpls_frame(int len, int ntags = 0, int nlabels = 1);
    return make_frame(
        ntags,
        model.etype,
        nlabels,
        nlabels - 1,
        len,
        model.tag0,
        model.tag1,
        4'($urandom_range(
            0, 1) ? 4 : 6)
    );
  endfunction

  // ONE CYCLE
  task automatic run_cycle(input cal_seg_t beat[SEGS]);
    exp_beat_t exp;
    bit [1:0] key_release;
    int frame_release;

    // drive this cycle
    @(posedge clk);
    #1;
    cycle += 1;
    rst = reset_request;
    for (int s = 0; s < SEGS; s++) in_bus.seg[s] = beat[s];

    pop_now = (occupancy > 0 && $urandom_range(1, 100) <= drain_pct) ? 1 : 0;
    dbuf_wr.free = DBUF_LEVEL_W'(DBUF_BEATS - occupancy + pop_now);

    key_release = '0;
    for (int p = 0; p < 2; p++) begin
      if (key_queue[p] > 0 && $urandom_range(1, 100) <= key_pct) begin
        key_release[p] = 1'b1;
        key_queue[p] -= 1;
        results_ready += 1;
      end
    end
    frame_release = 0;
    while (frame_release < 2 && results_ready > 0 && $urandom_range(
        1, 100
    ) <= frame_pct) begin
      frame_release += 1;
      results_ready -= 1;
    end
    desc_bus.key_release   = key_release;
    desc_bus.frame_release = 2'(frame_release);

    if ($urandom_range(1, 100) <= epoch_pct) begin
      epoch.tag  = !epoch.tag;
      epoch.base = LABEL_W'($urandom_range(0, 20'hFFFFF));
    end

    if (!rst) begin
      model.step(beat, int'(dbuf_wr.free), key_release, frame_release, cycle, exp);
      exp_beats.push_back(exp);
    end

    // check this cycle
    @(negedge clk);
    if (cycle >= trace_from && cycle <= trace_to) trace_cycle(beat);
    check_outputs();

    if (rst) begin
      exp_beats.delete();
      model.reset();
      next_seq = 0;
      occupancy = 0;
      key_queue[0] = 0;
      key_queue[1] = 0;
      results_ready = 0;
    end else begin
      occupancy += int'(dbuf_wr.valid) - pop_now;
      check(occupancy <= DBUF_BEATS, "data buffer overrun");
    end
  endtask


  function automatic string seg_flags(cal_seg_t s);
    return $sformatf(
        "%s%s%s%s%0d",
        s.valid ? "v" : "-",
        s.start ? "s" : "-",
        s.eop ? "e" : "-",
        s.error ? "x" : "-",
        s.empty
    );
  endfunction

  task automatic trace_cycle(input cal_seg_t beat[SEGS]);
    string line;
    line = $sformatf("%0d rst=%0b in:", cycle, rst);
    for (int s = 0; s < SEGS; s++) line = {line, " ", seg_flags(beat[s])};
    line = {line, $sformatf(" | wr=%0b", dbuf_wr.valid)};
    for (int s = 0; s < SEGS; s++) begin
      line = {line, " ", seg_flags(dbuf_wr.seg[s].seg), $sformatf("a%0d", dbuf_wr.seg[s].abort)};
    end
    line = {
      line,
      $sformatf(
          " | ev c%0d o%0d r%0d | desc %b free %0d",
          events.refused_contract,
          events.refused_overflow,
          events.contract_events,
          desc_bus.valid,
          dbuf_wr.free
      )
    };
    $display("%s", line);
  endtask

  task automatic check_outputs();
    exp_beat_t exp;
    bit have_exp;

    have_exp = exp_beats.size() > 0 && exp_beats[0].cycle == cycle;
    if (have_exp) exp = exp_beats.pop_front();

    // data buffer write
    if (!have_exp || !exp.valid) begin
      check(dbuf_wr.valid === 1'b0, "unexpected data buffer write");
    end else begin
      check(dbuf_wr.valid === 1'b1, "missing data buffer write");
      for (int s = 0; s < SEGS; s++) begin
        cal_dseg_t got;
        cal_dseg_t want;
        got  = dbuf_wr.seg[s];
        want = exp.seg[s];
        check(got.abort === want.abort, $sformatf(
              "seg %0d abort %0d, expected %0d", s, got.abort, want.abort));
        check(got.seg.valid === want.seg.valid, $sformatf(
              "seg %0d valid %0b, expected %0b", s, got.seg.valid, want.seg.valid));
        if (want.seg.valid) begin
          check(got.seg === want.seg, $sformatf("seg %0d contents differ", s));
        end
      end
    end

    // events
    check(int'(events.refused_contract) == (have_exp ? exp.refused_contract : 0), $sformatf(
          "refused_contract %0d, expected %0d",
          events.refused_contract,
          have_exp ? exp.refused_contract : 0
          ));
    check(int'(events.refused_overflow) == (have_exp ? exp.refused_overflow : 0), $sformatf(
          "refused_overflow %0d, expected %0d",
          events.refused_overflow,
          have_exp ? exp.refused_overflow : 0
          ));
    check(int'(events.contract_events) == (have_exp ? exp.contract_events : 0), $sformatf(
          "contract_events %0d, expected %0d",
          events.contract_events,
          have_exp ? exp.contract_events : 0
          ));

    // descriptors
    check(epoch.seq_next === SEQ_W'(next_seq), "seq_next differs from descriptors emitted");
    for (int d = 0; d < 2; d++) begin
      if (desc_bus.valid[d] === 1'b1) begin
        if (model.descs.size() == 0) begin
          check(0, "descriptor without a resolved frame");
        end else begin
          exp_desc_t want;
          cal_desc_t got;
          want = model.descs.pop_front();
          got  = desc_bus.desc[d];
          check(got.seq === SEQ_W'(next_seq), $sformatf("seq %0d, expected %0d", got.seq, next_seq
                ));
          check(got.epoch === epoch.tag && got.base === epoch.base,
                "epoch or base not those of the emission cycle");
          check(got.cause === want.cause, $sformatf(
                "seq %0d cause %s, expected %s", next_seq, got.cause.name(), want.cause.name()));
          if (want.cause == CAUSE_NONE) begin
            check(
                got.hdr.ntags === want.hdr.ntags && got.hdr.label === want.hdr.label &&
                  got.hdr.tc === want.hdr.tc && got.hdr.bos === want.hdr.bos &&
                  got.hdr.ttl === want.hdr.ttl && got.hdr.ip_ver === want.hdr.ip_ver,
                $sformatf("seq %0d header fields differ", next_seq));
            if (!want.hdr.bos) begin
              check(got.hdr.next_tc === want.hdr.next_tc && got.hdr.next_ttl === want.hdr.next_ttl,
                    $sformatf("seq %0d next label fields differ", next_seq));
            end
          end
          check(cycle >= want.resolved + DESC_EARLIEST && cycle <= want.resolved + DESC_LATEST,
                $sformatf(
                "seq %0d emitted %0d cycles after its beat", next_seq, cycle - want.resolved));
          key_queue[next_seq%2] += 1;
          next_seq += 1;
        end
      end
    end
    if (model.descs.size() > 0) begin
      check(cycle <= model.descs[0].resolved + DESC_LATEST, $sformatf(
            "descriptor of seq %0d late", next_seq));
    end
  endtask

  // Drive every queued slot, with idle beats mixed in at idle_beat_pct
  task automatic run_slots();
    cal_seg_t beat[SEGS];
    pad_beat();
    while (slots.size() > 0) begin
      if (idle_beat_pct > 0 && $urandom_range(1, 100) <= idle_beat_pct) begin
        for (int s = 0; s < SEGS; s++) beat[s] = idle_segment();
      end else begin
        for (int s = 0; s < SEGS; s++) beat[s] = slots.pop_front();
      end
      run_cycle(beat);
    end
  endtask

  task automatic run_idle(int n);
    cal_seg_t beat[SEGS];
    for (int i = 0; i < n; i++) begin
      for (int s = 0; s < SEGS; s++) beat[s] = idle_segment();
      run_cycle(beat);
    end
  endtask

  task automatic do_reset(int n = RESET_CYCLES);
    reset_request = 1;
    run_idle(n);
    reset_request = 0;
  endtask

  // Ends a test: drain, then every resolved frame must have its descriptor
  task automatic finish_test();
    int saved_key;
    int saved_frame;
    int saved_drain;
    saved_key   = key_pct;
    saved_frame = frame_pct;
    saved_drain = drain_pct;
    run_idle(DRAIN_CYCLES);
    check(model.descs.size() == 0, "descriptors missing at the end of the test");
    key_pct   = 100;
    frame_pct = 100;
    drain_pct = 100;
    run_idle(DBUF_BEATS + DRAIN_CYCLES);
    key_pct   = saved_key;
    frame_pct = saved_frame;
    drain_pct = saved_drain;
  endtask

  // DIRECTED TESTS
  task automatic test_basic();
    test_name = "basic";
    for (int n = 0; n < 40; n++) add_frame(mpls_frame($urandom_range(33, 200)));
    run_slots();
    finish_test();
  endtask

  task automatic test_header_matrix();
    test_name = "header_matrix";
    for (int ntags = 0; ntags <= 3; ntags++) begin
      for (int nlabels = 1; nlabels <= 5; nlabels++) begin
        add_frame(make_frame(
                  ntags, model.etype, nlabels, nlabels - 1, 96, model.tag0, model.tag1, 4'(4)));
        add_frame(make_frame(
                  ntags,
                  model.etype,
                  nlabels,
                  nlabels > 4 ? 4 : nlabels - 1,
                  64,
                  model.tag0,
                  model.tag1,
                  4'(6)
                  ));
        add_frame(make_frame(ntags, model.etype, nlabels, -1, 80, model.tag0, model.tag1, 4'(4)));
        add_frame(make_frame(ntags, ETYPE_IPV4, nlabels, 0, 70, model.tag0, model.tag1, 4'(4)));
        add_frame(make_frame(ntags, 16'h8848, nlabels, 0, 70, model.tag0, model.tag1, 4'(4)));
      end
    end
    run_slots();
    finish_test();
    check(
        model.stats.causes[CAUSE_TAG_DEPTH] > 0 && model.stats.causes[CAUSE_NOT_MPLS] > 0 &&
          model.stats.causes[CAUSE_STACK_DEPTH] > 0 && model.stats.causes[CAUSE_NONE] > 0,
        "header matrix did not reach every cause");
  endtask

  // Frames that end inside the bytes the parser needs
  task automatic test_truncated();
    test_name = "truncated";
    for (int len = 33; len <= 45; len++) begin
      for (int ntags = 0; ntags <= 2; ntags++) begin
        add_frame(make_frame(ntags, model.etype, 4, 3, len, model.tag0, model.tag1, 4'(4)));
        add_frame(make_frame(ntags, model.etype, 3, 2, len, model.tag0, model.tag1, 4'(6)));
        add_frame(make_frame(ntags, model.etype, 5, -1, len, model.tag0, model.tag1, 4'(6)));
      end
    end
    // window cut after its first segment by a start inside the frame
    for (int ntags = 0; ntags <= 2; ntags++) begin
      for (int nlabels = 1; nlabels <= 4; nlabels++) begin
        bytes_t   b;
        cal_seg_t segs[$];
        b = make_frame(ntags, model.etype, nlabels, nlabels - 1, 100, model.tag0, model.tag1,
                       4'(4));
        frame_segments(b, '0, -1, segs);
        slots.push_back(segs[0]);
        add_frame(mpls_frame(64));
        pad_beat();
      end
    end
    run_slots();
    finish_test();
    check(model.stats.causes[CAUSE_TRUNCATED] > 0, "no truncated frame seen");
  endtask

  // Frames starting in segment 3, with and without pauses before their second segment
  task automatic test_straddle();
    test_name = "straddle";
    for (int n = 0; n < 24; n++) begin
      bytes_t   b;
      cal_seg_t segs[$];
      b = make_frame(n % 3, model.etype, 1 + n % 4, n % 4, 33 + 7 * n, model.tag0, model.tag1,
                     4'(4));
      frame_segments(b, PORT_W'(n % 4), n % 5 == 0 ? 1 : -1, segs);
      pad_beat();
      add_idle(3);
      foreach (segs[k]) begin
        if (k == 1 && n % 2 == 1) begin
          pad_beat();
          slots.push_back(idle_segment());
          add_idle(SEGS * (n % 3) + 1);
        end
        slots.push_back(segs[k]);
      end
    end
    run_slots();
    finish_test();
  endtask

  // Two starts a beat, and the three resolutions of one beat
  task automatic test_two_starts();
    cal_seg_t a[$];
    test_name = "two_starts";
    for (int n = 0; n < 16; n++) begin
      add_frame(mpls_frame(64, n % 3, 1 + n % 4));
      add_frame(mpls_frame(40 + n, n % 2, 2));
    end
    pad_beat();
    for (int n = 0; n < 6; n++) begin
      a.delete();
      add_idle(3);
      frame_segments(mpls_frame(96), '0, -1, a);
      slots.push_back(a[0]);
      add_frame(mpls_frame(64), -1, 1);
      add_frame(mpls_frame(50, 1), -1, 1);
      pad_beat();
    end
    run_slots();
    finish_test();
    check(model.stats.three_resolved >= 6, "three resolutions in one beat not reached");
  endtask

  // Every contract case of the checker
  task automatic test_contract();
    cal_seg_t a [$];
    cal_seg_t s;
    test_name = "contract";

    // segments outside a frame, one run across beats
    a.delete();
    frame_segments(mpls_frame(200), '0, -1, a);
    for (int k = 1; k < a.size(); k++) slots.push_back(a[k]);
    add_idle(5);
    add_frame(mpls_frame(64));
    pad_beat();

    // end without start, error outside a frame
    a.delete();
    frame_segments(mpls_frame(64), '0, 1, a);
    slots.push_back(a[1]);
    add_frame(mpls_frame(64));
    s = a[1];
    s.eop = 0;
    s.empty = '0;
    slots.push_back(s);
    pad_beat();

    // third and fourth starts of a beat
    for (int n = 0; n < 4; n++) begin
      a.delete();
      frame_segments(mpls_frame(32), '0, -1, a);
      slots.push_back(a[0]);
    end
    add_frame(mpls_frame(64), -1, 0);
    add_frame(mpls_frame(64), -1, 0);
    add_frame(mpls_frame(100), -1, 0);
    add_frame(mpls_frame(64), -1, 0);
    pad_beat();

    // frame ending in its start segment
    add_frame(mpls_frame(20));
    add_frame(mpls_frame(64));
    pad_beat();

    // start inside a frame, new frame admitted
    a.delete();
    frame_segments(mpls_frame(150), '0, -1, a);
    slots.push_back(a[0]);
    slots.push_back(a[1]);
    add_frame(mpls_frame(64));
    pad_beat();

    // start inside a frame, the start itself the third of the beat
    add_frame(mpls_frame(64));
    a.delete();
    frame_segments(mpls_frame(100), '0, -1, a);
    slots.push_back(a[0]);
    add_frame(mpls_frame(64), -1, 0);
    pad_beat();

    // nonzero empty without end, in the header window and later
    for (int where = 1; where <= 3; where++) begin
      a.delete();
      frame_segments(mpls_frame(200, 1, 2), '0, -1, a);
      a[where].empty = EMPTY_W'(where + 3);
      foreach (a[k]) slots.push_back(a[k]);
      add_frame(mpls_frame(64));
      pad_beat();
    end

    // nonzero empty without end on a start segment, then inside a refused frame
    a.delete();
    frame_segments(mpls_frame(100), '0, -1, a);
    a[0].empty = 5'd3;
    foreach (a[k]) slots.push_back(a[k]);
    add_frame(mpls_frame(64));
    a.delete();
    frame_segments(mpls_frame(160), '0, -1, a);
    a[2].empty = 5'd1;
    add_frame(mpls_frame(64), -1, 0);
    add_frame(mpls_frame(64), -1, 0);
    foreach (a[k]) slots.push_back(a[k]);
    add_frame(mpls_frame(64));
    pad_beat();

    // MAC errors on frames
    for (int n = 0; n < 4; n++) add_frame(mpls_frame(130), n);

    run_slots();
    finish_test();
    check(
        model.stats.contract_aborts >= 5 && model.stats.refused_contract >= 6 &&
          model.stats.contract_events >= 5,
        "contract cases not all reached");
  endtask

  // Invalid segments and idle beats inside frames
  task automatic test_pauses();
    test_name = "pauses";
    idle_beat_pct = 30;
    for (int n = 0; n < 60; n++)
      add_frame(mpls_frame($urandom_range(33, 400), n % 3, 1 + n % 4), -1, 1, 40);
    run_slots();
    idle_beat_pct = 0;
    finish_test();
  endtask

  // Data buffer full: refusals, mid-frame cut with the marker in the reserve beat
  task automatic test_buffer_full();
    test_name = "buffer_full";
    drain_pct = 0;
    for (int n = 0; n < 140; n++) add_frame(mpls_frame($urandom_range(33, 300)));
    run_slots();
    drain_pct = 5;
    for (int n = 0; n < 200; n++) add_frame(mpls_frame($urandom_range(33, 900)), -1, 1, 10);
    run_slots();
    drain_pct = 100;
    finish_test();
    check(model.stats.refused_overflow > 0 && model.stats.overflow_cuts > 0,
          "buffer refusal or cut not reached");
  endtask

  // Frames in flight at the limit
  task automatic test_in_flight();
    test_name = "in_flight";
    frame_pct = 0;
    for (int n = 0; n < MAX_IN_FLIGHT + 40; n++) add_frame(mpls_frame(64));
    run_slots();
    run_idle(8);
    check(model.in_flight == MAX_IN_FLIGHT, "in-flight limit not reached");
    frame_pct = 30;
    for (int n = 0; n < 100; n++) add_frame(mpls_frame(64));
    run_slots();
    frame_pct = 100;
    finish_test();
  endtask

  // Key FIFO places per pipe
  task automatic test_key_full();
    test_name = "key_full";
    key_pct   = 0;
    for (int n = 0; n < 2 * KEY_FIFO_DEPTH + 20; n++) add_frame(mpls_frame(64));
    run_slots();
    run_idle(8);
    check(model.keys[0] == KEY_FIFO_DEPTH && model.keys[1] == KEY_FIFO_DEPTH,
          "key FIFO limit not reached");
    key_pct = 10;
    for (int n = 0; n < 150; n++) add_frame(mpls_frame($urandom_range(33, 80)));
    run_slots();
    key_pct = 100;
    finish_test();
  endtask

  // Reset inside a frame, hunting afterwards and a start in the first cycle after reset
  task automatic test_reset();
    cal_seg_t a[$];
    test_name = "reset";
    for (int n = 0; n < 4; n++) begin
      int events_before;
      int admitted_before;
      a.delete();
      add_frame(mpls_frame(64));
      frame_segments(mpls_frame(1000), '0, -1, a);
      foreach (a[k]) slots.push_back(a[k]);
      pad_beat();
      for (int b = 0; b < 3 + n && slots.size() >= SEGS; b++) begin
        cal_seg_t beat[SEGS];
        for (int s = 0; s < SEGS; s++) beat[s] = slots.pop_front();
        run_cycle(beat);
      end
      do_reset(1 + n);
      if (n % 2 == 1) begin
        // start in the first cycle after reset, ahead of the cut frame's rest
        cal_seg_t fresh[$];
        cal_seg_t rest [$];
        frame_segments(mpls_frame(64), '0, -1, fresh);
        rest = slots;
        slots.delete();
        foreach (fresh[k]) slots.push_back(fresh[k]);
        pad_beat();
        foreach (rest[k]) slots.push_back(rest[k]);
      end
      events_before   = model.stats.contract_events;
      admitted_before = model.stats.admitted;
      run_slots();
      check(model.stats.contract_events == events_before + 1,
            "rest of the frame cut by reset is not one contract event");
      check(model.stats.admitted == admitted_before + n % 2, "start after reset not admitted");
      add_frame(mpls_frame(64));
      run_slots();
    end
    finish_test();
  endtask

  // RANDOM TRAFFIC
  task automatic test_random(int frames, int error_pct, int violation_pct);
    test_name = $sformatf("random_e%0d_v%0d", error_pct, violation_pct);
    drain_pct = $urandom_range(20, 100);
    key_pct = $urandom_range(20, 100);
    frame_pct = $urandom_range(20, 100);
    epoch_pct = 5;
    idle_beat_pct = $urandom_range(0, 20);
    for (int n = 0; n < frames; n++) begin
      int len;
      int kind;
      bytes_t b;
      kind = $urandom_range(0, 9);
      len = kind < 5 ? $urandom_range(33, 100) :
          kind < 8 ? $urandom_range(33, 600) : $urandom_range(33, 9216);
      b = make_frame(
          $urandom_range(
              0, 3
          ),
          $urandom_range(
              0, 9
          ) == 0 ? ETYPE_IPV4 : model.etype,
          $urandom_range(
              1, 5
          ),
          $urandom_range(
              0, 5
          ) - 1,
          len,
          model.tag0,
          model.tag1,
          4'($urandom_range(
              3, 7))
      );
      if ($urandom_range(1, 100) <= violation_pct) begin
        cal_seg_t segs[$];
        frame_segments(b, '0, -1, segs);
        case ($urandom_range(
            0, 3
        ))
          0: void'(segs.pop_back());  // cut short, next start aborts it
          1: if (segs.size() > 1) segs[$urandom_range(1, segs.size()-1)].empty = 5'd9;
          2: segs.delete(0);  // no start
          default: begin
            segs[0].eop = 1;  // ends in its start segment
          end
        endcase
        foreach (segs[k]) slots.push_back(segs[k]);
      end else begin
        add_frame(b, $urandom_range(1, 100) <= error_pct ? $urandom_range(0, 3) : -1, 1,
                  $urandom_range(0, 1) ? 15 : 0);
      end
      if ($urandom_range(0, 3) == 0) add_idle($urandom_range(1, 3));
      if (slots.size() > 64) run_some();
      // reset under traffic, the queued rest of the stream follows it
      if (frames > 100 && n == frames / 2) begin
        run_some();
        do_reset($urandom_range(1, 3));
      end
    end
    run_slots();
    epoch_pct = 0;
    idle_beat_pct = 0;
    finish_test();
  endtask

  task automatic run_some();
    cal_seg_t beat[SEGS];
    while (slots.size() >= 2 * SEGS) begin
      for (int s = 0; s < SEGS; s++) beat[s] = slots.pop_front();
      run_cycle(beat);
    end
  endtask

  // MAIN
  int seed;

  initial begin
    // The simulator's seed drives $urandom unless +seed overrides it
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    rst = 1'b1;
    cfg.etype_mpls = ETYPE_MPLS_DEFAULT;
    cfg.tag_type0 = TAG_TYPE0_DEFAULT;
    cfg.tag_type1 = TAG_TYPE1_DEFAULT;
    cfg.pipe_ttl = PIPE_TTL_DEFAULT;
    epoch.tag = 1'b0;
    epoch.base = '0;
    dbuf_wr.free = DBUF_LEVEL_W'(DBUF_BEATS);
    desc_bus.key_release = '0;
    desc_bus.frame_release = '0;
    for (int s = 0; s < SEGS; s++) in_bus.seg[s] = idle_segment();

    do_reset();
    test_basic();
    test_header_matrix();
    test_truncated();
    test_straddle();
    test_two_starts();
    test_contract();
    test_pauses();
    test_buffer_full();
    test_in_flight();
    test_key_full();
    test_reset();

    // other tag types and EtherType from configuration
    model.etype = 16'h8848;
    model.tag0 = 16'h9100;
    model.tag1 = 16'h8100;
    cfg.etype_mpls = model.etype;
    cfg.tag_type0 = model.tag0;
    cfg.tag_type1 = model.tag1;
    test_basic();
    test_header_matrix();
    model.etype = ETYPE_MPLS_DEFAULT;
    model.tag0 = TAG_TYPE0_DEFAULT;
    model.tag1 = TAG_TYPE1_DEFAULT;
    cfg.etype_mpls = model.etype;
    cfg.tag_type0 = model.tag0;
    cfg.tag_type1 = model.tag1;

    test_random(1500, 0, 0);
    test_random(1500, 5, 3);
    test_random(800, 10, 15);

    $display("cal_ingress_tb: %s, %0d checks, %0d failed, %0d frames admitted",
             failures == 0 ? "PASS" : "FAIL", checks, failures, model.stats.admitted);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1, "ingress unit test failed");
    $finish;
  end

endmodule
