// PROTECTION TEST BASE
// Paths whose primaries use groups 0 to 7 and whose backups use groups 8 to 15, next hops on each.
class cal_nhr_tb_prot_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  task build_protected(bit up = 1);
    env.sweep();
    for (int p = 0; p < 16; p++) begin
      cal_nhr_tb_path entry = env.random_path(p, 8, 100);
      entry.primary_group = p % 8;
      entry.backup_group = 8 + (p + 3) % 8;
      env.write_path(entry);
      env.commands.stage(400 + p, SLOT_PATH, p);
      env.generator.nh_pool.push_back(400 + p);
    end
    if (up) for (int g = 0; g < 16; g++) env.bring_up('{g});
    env.commands.commit_retire();
  endtask

  task expect_down(int group, bit down, bit flag, string what);
    bit [31:0] value;
    env.axi.read_ok(12'(REG_PROT_DOWN + 4 * (group / 32)), value);
    require(value[group%32] == down, $sformatf("%s: group %0d down bit %0d", what, group, value[group%32]));
    env.axi.read_ok(12'(REG_PROT_FLAGS + 4 * (group / 32)), value);
    require(value[group%32] == flag, $sformatf("%s: group %0d event flag %0d", what, group, value[group%32]));
  endtask
endclass

// UP BEHIND A LONG RETIRE
// An UP waits behind a COMMIT that waits for the retire pass of 256 entries, and the group's event
// arrives meanwhile, so the UP is refused and the group stays down. Traffic runs to the group.
class cal_nhr_tb_up_behind_retire_test extends cal_nhr_tb_prot_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int result;
    bit [31:0] status;
    build_protected();
    env.send(1500);
    for (int round = 0; round < 4; round++) begin
      int group = round;
      int unsigned txn;
      bit [31:0] flags;
      for (int nh = 0; nh < TRANSACTION_LIMIT; nh++) env.commands.stage(1000 + nh, SLOT_PATH, (nh + round) % 16);
      env.commands.commit(result);
      env.commands.stage(2000, SLOT_PATH, round);
      txn = cal_nhr_ref_open_id();
      env.commands.push(env.commands.opcode_word(OPCODE_COMMIT), result);
      env.commands.up(group);
      env.prot.fire('{group, -1, -1, -1});
      wait_cycles(2);
      env.commands.axi.read_ok(REG_CMD_STATUS, status);
      require(status[4:0] >= 1, $sformatf("round %0d: the UP did not wait (CMD_STATUS 0x%08h)", round, status));
      env.commands.wait_settled();
      env.commands.finish(txn, result);
      expect_down(group, 1, 1, "event while the UP waited");

      // The UP was still waiting when the event came, so it must be refused
      env.axi.read_ok(REG_ERR_FLAGS, flags);
      require(flags == ERR_UP_REFUSED, $sformatf("ERR_FLAGS 0x%02h after the UP behind the retire", flags));
      env.commands.check_status();
      env.commands.clear_errors(ERR_ALL);
      env.commands.clear_flags(0, 1 << group);
      env.commands.up(group);
      env.commands.wait_settled();
      expect_down(group, 0, 0, "UP after the flag was cleared");
    end
    env.wait_sent();
    quiet_point();
  endtask
endclass

// EVENT AND COMMAND IN ONE CYCLE
// An UP and a DOWN land near the event of their group at every offset in a range, so some meet it
// in one cycle. The event always wins, and the group ends down with its flag set.
class cal_nhr_tb_event_command_test extends cal_nhr_tb_prot_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    build_protected();
    env.send(2000);
    for (int offset = 0; offset < 24; offset++) begin
      int group = offset % 8;
      int result;
      env.commands.clear_flags(0, 1 << group);
      env.commands.up(group);
      env.commands.wait_settled();
      fork
        env.commands.push(env.commands.group_word(offset % 3 == 0 ? OPCODE_DOWN : OPCODE_UP, group), result);
        begin
          wait_cycles(offset / 2);
          env.prot.fire('{group, -1, -1, -1});
        end
      join
      env.commands.wait_settled();
      wait_cycles(4);
      expect_down(group, 1, 1, $sformatf("event at offset %0d", offset));
      env.commands.check_status();
      env.commands.clear_errors(ERR_ALL);
    end
    env.wait_sent();
    quiet_point();
  endtask
endclass

// FOUR EVENTS A CYCLE
// Every lane fires, on distinct groups and with two lanes on one group, and the counter takes each.
class cal_nhr_tb_four_events_test extends cal_nhr_tb_prot_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint unsigned count;
    build_protected();
    env.send(1000);
    env.prot.fire('{0, 1, 2, 3});
    env.prot.fire('{4, 4, 900, 1023});
    env.prot.fire('{8, 9, 8, 9});
    for (int i = 0; i < 40; i++)
      env.prot.fire('{$urandom_range(1023), $urandom_range(1023), $urandom_range(15), $urandom_range(15)});
    while (env.prot.busy()) @(env.ctl.cb);
    env.wait_sent();
    quiet_point();
    env.axi.read_counter(COUNT_PROT_EVENT, count);
    require(count == 4 * 43, $sformatf("protection event counter %0d after 43 cycles of four events", count));
    expect_down(1023, 1, 1, "lane 3");
    expect_down(900, 1, 1, "lane 2");
  endtask
endclass

// RESET WITH LINKS DOWN
// Groups that were up before a reset are down after it, with no flag, so the same tables forward
// nothing until software brings them up.
class cal_nhr_tb_reset_down_test extends cal_nhr_tb_prot_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] value;
    build_protected();
    env.send(300);
    env.wait_sent();
    quiet_point();
    require(env.scoreboard.forwarded > 0, "nothing forwarded before the reset");
    env.send(300);
    wait_accepted(env.scoreboard.frames_in + 100);
    env.reset(4);
    for (int w = 0; w < PROT_WINDOWS; w++) begin
      env.axi.read_ok(12'(REG_PROT_DOWN + 4 * w), value);
      require(value == '1, $sformatf("PROT_DOWN(%0d) 0x%08h after reset", w, value));
      env.axi.read_ok(12'(REG_PROT_FLAGS + 4 * w), value);
      require(value == 0, $sformatf("PROT_FLAGS(%0d) 0x%08h after reset", w, value));
    end
    build_protected(0);
    begin
      longint forwarded_before = env.scoreboard.forwarded;
      env.send(300);
      env.wait_sent();
      quiet_point();
      require(env.scoreboard.forwarded == forwarded_before, "frames forwarded with every group down");
      require(env.scoreboard.drop_causes[CAUSE_PATH_DOWN] >= 200, "frames not dropped as PATH_DOWN");
    end
    for (int g = 0; g < 16; g++) env.bring_up('{g});
    env.send(300);
    env.wait_sent();
    quiet_point();
  endtask
endclass

// EVENT TO SELECT STAGE
// At light load, events on primaries' groups land between frames at every offset. The cycle from
// which the event is used is measured from the ports as the latest select stage (window cycle plus
// 18) of a frame that still took the primary, plus one.
class cal_nhr_tb_event_latency_test extends cal_nhr_tb_prot_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.scoreboard.keep_history = 1;
    env.driver.rate_gbps = 40.0;
    env.generator.max_len = 96;
  endfunction

  virtual task body();
    int worst = -100;
    int trials = 0;
    int value;
    int rounds = 40;
    if ($value$plusargs("event_rounds=%d", value)) rounds = value;
    build_protected();
    for (int round = 0; round < rounds; round++) begin
      int group = round % 8;
      longint event_cycle;
      int first_seq = env.scoreboard.next_seq;
      int latest = -100;
      env.commands.clear_flags(0, 1 << group);
      env.commands.up(group);
      env.commands.wait_settled();
      env.generator.nh_pool = '{400 + group, 408 + group};
      env.send(40);
      wait_cycles(60 + round % 7);
      env.prot.fire('{group, -1, -1, -1});
      while (env.prot.busy()) @(env.ctl.cb);
      event_cycle = env.prot.last_event_cycle;
      env.wait_sent();
      env.drain();
      for (int i = first_seq; i < env.scoreboard.history.size(); i++) begin
        cal_nhr_tb_frame frame = env.scoreboard.history[i];
        int select = int'(frame.window_cycle + 18 - event_cycle);
        if (frame.seen && !frame.aborted && !frame.out_backup && select > latest) latest = select;
      end
      trials++;
      if (latest + 1 > worst) worst = latest + 1;
    end
    $display("NHR_EVENT_LATENCY event used at the select stage from t + %0d at most over %0d events (target 4)", worst,
             trials);
    require(worst <= 4, $sformatf("an event reached the select stage %0d cycles late", worst));
    env.check_all();
  endtask
endclass

// COMMITS UNDER EVENTS AND LONG OUTPUT STALLS
// Each round commits 256 entries that traffic reads, then at once stages some of them again and
// aborts while the retire pass runs, then commits a small transaction behind it. Protection events
// and DOWN and UP commands land around the commits, and out_ready is held low for hundreds of
// cycles at a time. Every frame is checked against its boundary and the protection state.
class cal_nhr_tb_commit_stall_test extends cal_nhr_tb_prot_test;
  bit stop_stalls;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.generator.max_len = 800;
    env.driver.gap_percent = 2;
  endfunction

  task stalls();
    while (!stop_stalls) begin
      wait_cycles($urandom_range(300, 50));
      env.ready.hold_low = 1;
      wait_cycles($urandom_range(1500, 300));
      env.ready.hold_low = 0;
    end
  endtask

  task events(int count);
    repeat (count) begin
      wait_cycles($urandom_range(120));
      env.prot.fire('{$urandom_range(7), -1, $urandom_range(15), -1});
    end
  endtask

  virtual task body();
    int result;
    int during_retire = 0;
    int rounds = 6;
    build_protected();
    for (int nh = 1000; nh < 1000 + TRANSACTION_LIMIT; nh++) env.generator.nh_pool.push_back(nh);
    env.send(8000);
    fork
      stalls();
    join_none
    for (int round = 0; round < rounds; round++) begin
      bit [31:0] state;
      int unsigned txn;
      longint retired;
      for (int nh = 0; nh < TRANSACTION_LIMIT; nh++) env.commands.stage(1000 + nh, SLOT_PATH, (nh + round) % 16);
      fork
        events(4);
        begin
          env.commands.commit(result);

          // The abort lands while the 256 retire writes may still run
          env.axi.read_ok(REG_LAST_STATE, state);
          if (state[1:0] == STATE_COMMITTED) during_retire++;
          for (int nh = 0; nh < 8; nh++) env.commands.stage(1000 + 32 * nh, SLOT_PATH, (nh + round + 5) % 16);
          env.commands.stage(2000, SLOT_PATH, round % 16);
          env.commands.abort(result);
          if (round % 2 == 0) env.commands.down($urandom_range(7));
          env.commands.stage(1000 + round, SLOT_DROP, 0);
          txn = cal_nhr_ref_open_id();
          env.commands.commit(result);
        end
      join
      env.commands.wait_retired(txn, retired);
      env.commands.check_status();

      // Links repaired before the next round
      env.commands.clear_flags(0, '1);
      for (int g = 0; g < 16; g++) if ($urandom_range(3) != 0) env.commands.up(g);
    end
    stop_stalls = 1;
    env.wait_sent();
    quiet_point();
    $display("commit_stall: %0d of %0d aborts pushed before the previous commit read RETIRED", during_retire, rounds);
    require(during_retire > 0, "no abort met a retire pass that was still running");
    require(env.monitor.stalled > 2000, $sformatf("only %0d cycles with the output held", env.monitor.stalled));
  endtask
endclass

// EVENTS DURING RESET
// Events on every lane while rst is high are ignored: after reset every group is down with no flag
// and the event counter is zero. Events in the first cycle after reset are taken.
class cal_nhr_tb_reset_events_test extends cal_nhr_tb_prot_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] value;
    longint unsigned count;
    for (int round = 0; round < 3; round++) begin
      int lanes[$] = '{5 + round, 33, 1023 - round, 5 + round};
      build_protected();
      env.send(400);
      wait_accepted(env.scoreboard.frames_in + 100);
      env.prot.event_per_mille = 700;
      env.prot.groups.delete();
      env.events_in_reset = 1;
      fork
        env.reset(4 + 4 * round, round % 2);
        begin
          @(env.reset_done);
          env.prot.event_per_mille = 0;
          env.prot.fire(lanes);
        end
      join
      env.events_in_reset = 0;
      while (env.prot.busy()) @(env.ctl.cb);
      require(env.prot.last_event_cycle == env.reset_release + 1,
              $sformatf("round %0d: the first events after reset were taken at edge %0d, rst fell before edge %0d",
                        round, env.prot.last_event_cycle, env.reset_release));
      // The specification bounds a counter's lag only for frames, so the read keeps that distance
      wait_cycles(11);
      env.axi.read_counter(COUNT_PROT_EVENT, count);
      require(count == 4, $sformatf("round %0d: event counter %0d after reset, 4 events since", round, count));
      for (int w = 0; w < PROT_WINDOWS; w++) begin
        bit [31:0] expected = 0;
        foreach (lanes[i]) if (lanes[i] / 32 == w) expected[lanes[i] % 32] = 1'b1;
        env.axi.read_ok(12'(REG_PROT_FLAGS + 4 * w), value);
        require(value == expected, $sformatf("round %0d: PROT_FLAGS(%0d) 0x%08h, expected 0x%08h", round, w, value,
                                             expected));
        env.axi.read_ok(12'(REG_PROT_DOWN + 4 * w), value);
        require(value == '1, $sformatf("round %0d: PROT_DOWN(%0d) 0x%08h after reset", round, w, value));
      end
      env.sweep();
      env.wait_sent();
      quiet_point();
    end
  endtask
endclass
