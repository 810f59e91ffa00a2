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
