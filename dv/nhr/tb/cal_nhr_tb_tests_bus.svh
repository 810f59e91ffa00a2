// THREE FRAME ENDS IN ONE BEAT
// A straddling frame ends in segment 0, a one-segment frame sits in segment 1 and a two-segment
// frame fills segments 2 and 3. The three take every cause in turn, with MAC errors and aborts, and
// the counters and STICKY are read exactly after each group of beats.
class cal_nhr_tb_three_ends_test extends cal_nhr_tb_test;
  int next_hops[7];           // forward, then causes 2 to 6 and a group

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.rate_gbps = 0.0;
  endfunction

  task tables();
    int base;
    int members[$] = '{0};
    env.sweep();
    env.write_path(env.random_path(0, 1, 0));
    env.commands.path(1, 0, 0, 0, 0);
    env.commands.path(2, 1, 12'h0AB, 16'hCDEF, 700, 1, 12'h0BA, 16'hFEDC, 701);
    env.bring_up('{0});
    env.write_group(2, members, base, 100);
    next_hops[0] = 10;
    next_hops[1] = env.nh_entries + 7;
    next_hops[2] = 11;
    next_hops[3] = 12;
    next_hops[4] = 13;
    next_hops[5] = 14;
    env.commands.stage(10, SLOT_PATH, 0);
    env.commands.stage(12, SLOT_GROUP, base, 2);
    env.commands.stage(13, SLOT_PATH, 1);
    env.commands.stage(14, SLOT_PATH, 2);
    env.commands.stage(15, SLOT_DROP, 0);
    env.commands.commit_retire();
  endtask

  function int pick(int cause);
    return next_hops[cause == CAUSE_NONE ? 0 : cause - 1];
  endfunction

  // One beat of three ends, after the straddling frame's first beat
  task three(int cause_a, int cause_b, int cause_c, bit error_a, bit abort_c);
    cal_nhr_tb_frame a = frame_to(pick(cause_a), $urandom_range(64, 33));
    cal_nhr_tb_frame b = frame_to(pick(cause_b), $urandom_range(32, 29));
    cal_nhr_tb_frame c = frame_to(pick(cause_c), abort_c ? 80 : $urandom_range(64, 33));
    a.start_segment = 3;
    a.mac_error = error_a;
    b.start_segment = 1;
    c.start_segment = 2;
    if (abort_c) c.bad_empty_segment = 1;
    env.send_frame(a);
    env.send_frame(b);
    env.send_frame(c);
  endtask

  virtual task body();
    int causes[$] = '{CAUSE_NONE, CAUSE_NH_RANGE, CAUSE_NH_MISS, CAUSE_BUCKET_INVALID, CAUSE_PATH_INVALID,
                      CAUSE_PATH_DOWN};
    tables();
    env.clear_sticky();
    for (int round = 0; round < 12; round++) begin
      for (int i = 0; i < causes.size(); i++)
        three(causes[(i + round) % 6], causes[(i + 2 * round + 1) % 6], causes[(i + 3 * round + 2) % 6],
              round % 3 == 1, round % 4 == 3 && i == 0);
      env.wait_sent();
      quiet_point();
      env.clear_sticky();
    end
    require(env.driver.three_end_beats >= 60, $sformatf("only %0d input beats ended three frames",
                                                        env.driver.three_end_beats));
  endtask
endclass

// CONTRACT ABORTS WITH THE OUTPUT IDLE
// A frame cut through to the output stops arriving and waits. Its last segment must stay held until
// the abort arrives, by a start inside it or by nonzero empty without end, and the frame then ends
// with error. Segments without start and third starts are mixed in.
class cal_nhr_tb_contract_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    cal_nhr_tb_frame held[$];
    env.sweep();
    env.build_tables(8, 2, 16, 4, 0, 0);
    for (int round = 0; round < 16; round++) begin
      cal_nhr_tb_frame frame = env.generator.make($urandom_range(1500, 600), env.generator.nh_pool[0], HEADER_MPLS);
      frame.pause_after = $urandom_range(12, 4);
      frame.pause_cycles = 300;
      if (round % 2 == 0) frame.cut_segments = frame.pause_after;
      else frame.bad_empty_segment = frame.pause_after;
      env.send_frame(frame);
      held.push_back(frame);
      env.wait_sent();
      wait_cycles(150);
      if (round % 2 == 0) env.send(4);
      else wait_cycles(200);
      if (round % 4 == 1) env.driver.add_orphans($urandom_range(3, 1), round % 8 == 1);
      if (round % 4 == 3) begin
        for (int i = 0; i < 3; i++) begin
          cal_nhr_tb_frame short_ = env.generator.make($urandom_range(32, 29), env.generator.nh_pool[0], HEADER_MPLS);
          short_.third_start = 1;
          env.send_frame(short_);
        end
      end
      env.send(4);
      env.wait_sent();
    end
    quiet_point();
    foreach (held[i]) begin
      require(held[i].aborted, $sformatf("round %0d: the frame was not aborted", i));
      require(held[i].seen, $sformatf("round %0d: no part of the aborted frame left the output", i));
      require(!held[i].seen || held[i].out_end_cycle >= held[i].abort_cycle,
              $sformatf("round %0d: the output ended the frame at %0d, before its abort at %0d", i,
                        held[i].out_end_cycle, held[i].abort_cycle));
    end
    require(env.driver.refused > 0, "no third start refused");
  endtask
endclass

// HEADERS ACROSS BEATS AND PAST THE WINDOW
// Frames start in segment 3 so the window straddles into the next beat, and stacks of up to eight
// labels under two tags push IPv6 and IPv4 fields past 96 bytes, into groups of 16 buckets where
// every hash bit counts.
class cal_nhr_tb_window_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int base;
    int members[$];
    env.sweep();
    for (int p = 0; p < 16; p++) begin
      env.write_path(env.random_path(p, 1, 0));
      members.push_back(p);
    end
    env.bring_up('{0});
    env.write_group(4, members, base);
    env.commands.stage(600, SLOT_GROUP, base, 4);
    env.commands.commit_retire();
    env.generator.nh_pool = '{600};
    for (int labels = 1; labels <= 9; labels++) begin
      for (int i = 0; i < 40; i++) begin
        cal_nhr_tb_frame frame;
        env.generator.force_tags = i % 3;
        env.generator.force_labels = labels;
        env.generator.force_payload = i % 2 ? 6 : 4;
        frame = env.generator.make($urandom_range(200, 29), 600, HEADER_MPLS);
        if (i % 2 == 0) frame.start_segment = 3;
        env.send_frame(frame);
      end
      env.wait_sent();
    end
    env.generator.force_tags = -1;
    env.generator.force_labels = -1;
    env.generator.force_payload = -1;
    quiet_point();
    require(env.driver.straddles > 100, $sformatf("only %0d straddling starts", env.driver.straddles));
  endtask
endclass

// REFUSED FRAMES THAT RUN ON
// A third start in segment 2 or 3 is refused while its frame goes on for several segments, now and
// then with a pause or idle beats, and ends in a later beat, where the next frame starts behind it.
// In two rounds of three a segment with nonzero empty and no end comes among the discarded
// segments, which counts one contract event and leaves the rest of the frame to the hunt. Counters
// and STICKY are read exactly after every round.
class cal_nhr_tb_refused_tail_test extends cal_nhr_tb_test;
  longint unsigned drops_before;
  longint unsigned events_before;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.rate_gbps = 0.0;
  endfunction

  function int pick();
    return env.generator.nh_pool[$urandom_range(env.generator.nh_pool.size() - 1)];
  endfunction

  task check_exact(int round, int bad_count);
    require(exact(), $sformatf("round %0d: the model leaves a count or a cause open", round));
    for (int i = 0; i < COUNTERS; i++) begin
      longint unsigned device;
      longint unsigned model = {cal_nhr_ref_counter_hi(i), cal_nhr_ref_counter_lo(i)};
      env.axi.read_counter(i, device);
      require(device == model, $sformatf("round %0d: counter %0d is %0d, model %0d", round, i, device, model));
      if (i == CAUSE_CONTRACT) begin
        require(device - drops_before == 1, $sformatf("round %0d: %0d frames counted under CONTRACT, one refused",
                                                      round, device - drops_before));
        drops_before = device;
      end
      if (i == COUNT_CONTRACT_EVENT) begin
        require(device - events_before == bad_count, $sformatf("round %0d: %0d contract events, expected %0d", round,
                                                               device - events_before, bad_count));
        events_before = device;
      end
    end
  endtask

  virtual task body();
    bit [31:0] sticky;
    int bad_rounds = 0;
    env.sweep();
    env.build_tables(8, 2, 16, 4, 0, 0);
    quiet_point();
    env.clear_sticky();
    env.axi.read_counter(CAUSE_CONTRACT, drops_before);
    env.axi.read_counter(COUNT_CONTRACT_EVENT, events_before);
    for (int round = 0; round < 24; round++) begin
      bit long_second = round % 2;
      bit bad = round % 3 != 0;
      cal_nhr_tb_frame first = frame_to(pick(), $urandom_range(32, 29));
      cal_nhr_tb_frame second = frame_to(pick(), long_second ? $urandom_range(64, 33) : $urandom_range(32, 29));
      cal_nhr_tb_frame refused = frame_to(pick(), bad ? $urandom_range(600, 65) : $urandom_range(600, 33));
      cal_nhr_tb_frame next = frame_to(pick(), $urandom_range(300, 29));
      first.start_segment = 0;
      second.start_segment = 1;
      refused.start_segment = long_second ? 3 : 2;
      refused.third_start = 1;
      if (bad) refused.bad_empty_segment = $urandom_range(refused.segments() - 2, 1);
      if (round % 4 == 2) begin
        refused.pause_after = $urandom_range(refused.segments() - 1, 1);
        refused.pause_cycles = $urandom_range(60, 5);
      end
      env.driver.idle_percent = round % 4 == 3 ? 20 : 0;
      env.send_frame(first);
      env.send_frame(second);
      env.send_frame(refused);
      env.send_frame(next);
      env.wait_sent();
      quiet_point();
      require(refused.refused && !refused.accepted, $sformatf("round %0d: the third start was not refused", round));
      require(first.accepted && second.accepted && next.accepted && next.seen,
              $sformatf("round %0d: a frame around the refused one was lost", round));
      check_exact(round, bad);
      env.axi.read_ok(REG_STICKY, sticky);
      require(sticky == (32'h8000_0000 | CAUSE_CONTRACT), $sformatf("round %0d: STICKY 0x%08h", round, sticky));
      env.clear_sticky();
      bad_rounds += bad;
    end
    env.driver.idle_percent = 0;
    require(env.driver.refused == 24, $sformatf("%0d frames refused in 24 rounds", env.driver.refused));
    $display("refused_tail: %0d refused frames, %0d with nonzero empty among their discarded segments",
             env.driver.refused, bad_rounds);
  endtask
endclass

// ABORT WHILE THE START WAITS AT THE OUTPUT
// out_ready is low from before a frame starts until after its abort. The abort comes on the second
// segment, by nonzero empty without end or by a start in its place, so nothing of the frame may ever
// leave. A third kind of round aborts later, once the window is complete and the start may sit in
// the output registers, and the frame may then leave in part with error. A short frame ahead
// shares the output with it in every other round.
class cal_nhr_tb_abort_held_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.rate_gbps = 0.0;
  endfunction

  function int pick();
    return env.generator.nh_pool[$urandom_range(env.generator.nh_pool.size() - 1)];
  endfunction

  virtual task body();
    bit [31:0] sticky;
    longint unsigned drops_before;
    longint unsigned events_before;
    longint unsigned drops;
    longint unsigned events;
    int whole_drops = 0;
    env.sweep();
    env.build_tables(8, 2, 16, 4, 0, 0);
    quiet_point();
    env.clear_sticky();
    env.axi.read_counter(CAUSE_CONTRACT, drops_before);
    env.axi.read_counter(COUNT_CONTRACT_EVENT, events_before);
    for (int round = 0; round < 18; round++) begin
      int kind = round % 3;  // 0 empty on segment 2, 1 start in its place, 2 empty after the window
      cal_nhr_tb_frame victim = frame_to(pick(), $urandom_range(500, kind == 2 ? 200 : 65));
      longint held_from;
      env.ready.hold_low = 1;
      wait_cycles(2);
      held_from = env.cycle;
      if (round % 2 == 0) env.send_frame(frame_to(pick(), $urandom_range(120, 29)));
      if (kind == 1) begin
        victim.cut_segments = 1;
        env.send_frame(victim);
        env.wait_sent();
        wait_cycles($urandom_range(80, 30));
        env.send_frame(frame_to(pick(), $urandom_range(200, 29)));
      end else begin
        victim.bad_empty_segment = kind == 0 ? 1 : $urandom_range(victim.segments() - 2, 3);
        victim.pause_after = victim.bad_empty_segment;
        victim.pause_cycles = $urandom_range(80, 30);
        env.send_frame(victim);
      end
      env.wait_sent();
      wait_cycles(60);
      require(env.monitor.last_transfer < held_from, $sformatf("round %0d: the output moved while held", round));
      env.ready.hold_low = 0;
      quiet_point();
      require(victim.accepted && victim.aborted, $sformatf("round %0d: the frame was not aborted", round));
      if (kind != 2)
        require(!victim.seen, $sformatf("round %0d: %s left the output although its start never could", round,
                                        victim.describe()));
      if (!victim.seen) whole_drops++;
      require(exact(), $sformatf("round %0d: the model leaves a count or a cause open", round));
      env.axi.read_counter(CAUSE_CONTRACT, drops);
      env.axi.read_counter(COUNT_CONTRACT_EVENT, events);
      require(drops - drops_before == 1, $sformatf("round %0d: %0d frames under CONTRACT, one aborted", round,
                                                   drops - drops_before));
      require(events - events_before == (kind == 1 ? 0 : 1), $sformatf("round %0d: %0d contract events", round,
                                                                       events - events_before));
      drops_before = drops;
      events_before = events;
      env.axi.read_ok(REG_STICKY, sticky);
      require(sticky == (32'h8000_0000 | CAUSE_CONTRACT), $sformatf("round %0d: STICKY 0x%08h", round, sticky));
      env.clear_sticky();
    end
    $display("abort_held: %0d of 18 aborted frames dropped whole", whole_drops);
  endtask
endclass
