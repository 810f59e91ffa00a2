// RANDOM MIX
// Phases of traffic at line rate or over it with random out_ready and long stalls, while transactions
// restage next hops, plain writes rewrite buckets and paths, events and DOWN and UP commands move
// protection groups, contract violations and MAC errors arrive, and now and then a reset lands in
// mid-traffic. Every phase ends at a quiet point where every view is compared with the model.
class cal_nhr_tb_random_test extends cal_nhr_tb_test;
  int phases = 8;
  int path_count = 48;
  int prot_count = 24;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int value;
    frames = 6000;
    if ($value$plusargs("phases=%d", value)) phases = value;
    env.generator.max_len = 1600;
    env.generator.range_percent = 2;
    env.generator.any_nh_percent = 4;
    env.generator.mac_error_percent = 2;
  endfunction

  // Fresh content for some next hops, in one transaction
  task restage(int count);
    int result;
    for (int i = 0; i < count; i++) begin
      int nh = env.generator.nh_pool[$urandom_range(env.generator.nh_pool.size() - 1)];
      int roll = $urandom_range(99);
      if (roll < 45) begin
        env.commands.stage(nh, SLOT_PATH, $urandom_range(path_count - 1));
      end else if (roll < 90) begin
        int members[$];
        int base;
        int k = $urandom_range(3);
        repeat ($urandom_range(4, 1)) members.push_back($urandom_range(path_count - 1));
        env.write_group(k, members, base, $urandom_range(1) ? 0 : 10);
        env.commands.stage(nh, SLOT_GROUP, base, k);
      end else begin
        env.commands.stage(nh, SLOT_DROP, 0);
      end
    end
    if ($urandom_range(9) == 0) env.commands.abort(result);
    else env.commands.commit(result);
  endtask

  // Table and protection traffic of one phase
  task updates(int rounds);
    for (int r = 0; r < rounds; r++) begin
      int roll = $urandom_range(99);
      if (roll < 40) restage($urandom_range(12, 1));
      else if (roll < 55) env.write_path(env.random_path($urandom_range(path_count - 1), prot_count));
      else if (roll < 65) begin
        int members[$];
        int base;
        members.push_back($urandom_range(path_count - 1));
        env.write_group(1, members, base);
      end else if (roll < 75) env.commands.down($urandom_range(prot_count - 1));
      else if (roll < 90) begin
        int group = $urandom_range(prot_count - 1);
        env.commands.clear_flags(group / 32, 1 << (group % 32));
        env.commands.up(group);
      end else env.prot.fire('{$urandom_range(prot_count - 1), -1, $urandom_range(prot_count - 1), -1});
      env.commands.wait_cycles($urandom_range(200));
    end
  endtask

  task violations();
    cal_nhr_tb_frame frame;
    case ($urandom_range(4))
      0: env.driver.add_orphans($urandom_range(3, 1), $urandom_range(1));
      1: begin
        frame = env.generator.next();
        if (frame.segments() > 2) frame.cut_segments = $urandom_range(frame.segments() - 1, 1);
        env.send_frame(frame);
      end
      2: begin
        frame = env.generator.make($urandom_range(400, 100), env.generator.pick_nh(), HEADER_MPLS);
        frame.bad_empty_segment = $urandom_range(frame.segments() - 2);
        env.send_frame(frame);
      end
      3: begin
        for (int i = 0; i < 3; i++) begin
          frame = env.generator.make(SEGMENT_BYTES, env.generator.pick_nh(), HEADER_MPLS);
          frame.third_start = 1;
          env.send_frame(frame);
        end
      end
      default: begin
        frame = env.generator.next();
        frame.pause_after = 1;
        frame.pause_cycles = $urandom_range(40, 1);
        env.send_frame(frame);
      end
    endcase
  endtask

  virtual task body();
    env.sweep();
    env.build_tables(path_count, 12, 64, prot_count);
    for (int phase = 0; phase < phases; phase++) begin
      int roll = $urandom_range(99);
      env.driver.rate_gbps = roll < 30 ? 400.0 : roll < 50 ? 0.0 : $urandom_range(420, 100);
      env.driver.gap_percent = $urandom_range(3);
      env.driver.idle_percent = $urandom_range(2);
      env.ready.ready_percent = $urandom_range(1) ? 100 : $urandom_range(100, 40);
      env.ready.stall_per_mille = $urandom_range(3) == 0 ? 1 : 0;
      env.ready.stall_max = 600;
      env.generator.max_len = $urandom_range(3) == 0 ? 96 : $urandom_range(1) ? 1600 : 9216;
      env.generator.short_percent = $urandom_range(30);
      env.prot.event_per_mille = $urandom_range(1) ? 0 : 2;
      env.prot.groups.delete();
      for (int g = 0; g < prot_count; g++) env.prot.groups.push_back(g);
      env.send(frames / phases);
      fork
        updates($urandom_range(12, 4));
        repeat ($urandom_range(4)) begin
          wait_cycles($urandom_range(400));
          violations();
        end
      join
      if (phase > 0 && $urandom_range(5) == 0) begin
        wait_cycles($urandom_range(100));
        env.reset($urandom_range(10, 1), $urandom_range(1));
        env.sweep();
        env.build_tables(path_count, 12, 64, prot_count);
        continue;
      end
      env.wait_sent();
      env.prot.event_per_mille = 0;
      quiet_point();

      // Software repairs the links behind the quiet point, so traffic keeps flowing
      env.commands.clear_flags(0, '1);
      for (int g = 0; g < prot_count; g++) if ($urandom_range(3) != 0) env.commands.up(g);
    end
    require(env.scoreboard.forwarded > frames / 4, $sformatf("only %0d frames forwarded", env.scoreboard.forwarded));
  endtask
endclass

// RANDOM MIX AT 65,536 NEXT HOPS
// The random mix in fewer and shorter phases over the whole next-hop range, with register answers
// left waiting for their ready, then writes and reads of the read-write registers against the model.
class cal_nhr_tb_random_wide_test extends cal_nhr_tb_random_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    phases = 4;
    super.configure();
    frames = 2400;
    env.axi.ready_delay = 4;
    env.axi.max_delay = 2;
  endfunction

  task register_round(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] value;
    bit [1:0] resp;
    int unsigned expected;
    int expected_resp = cal_nhr_ref_reg_write(addr, data, strb);
    env.axi.write(addr, data, resp, strb);
    require(resp == expected_resp, $sformatf("write of 0x%08h to 0x%03h answered %0d, model %0d", data, addr, resp,
                                             expected_resp));
    env.axi.read(addr, value, resp);
    require(resp == RESP_OKAY, $sformatf("read of 0x%03h answered %0d", addr, resp));
    if (cal_nhr_ref_reg_known(addr, expected))
      require(((value ^ expected) & cal_nhr_ref_reg_fields(addr)) == 0,
              $sformatf("0x%03h reads 0x%08h, model 0x%08h", addr, value, expected));
  endtask

  virtual task body();
    bit [11:0] registers[$] = '{REG_CMD0, REG_CMD1, REG_CMD2, REG_IRQ_ENABLE, REG_HASH_SEED, REG_HASH_FIELDS};
    int wide_nh = 0;
    super.body();
    foreach (env.generator.nh_pool[i]) wide_nh += env.generator.nh_pool[i] >= 4096;
    require(wide_nh > 0, "no next hop above 4,095 in use");
    for (int round = 0; round < 4; round++)
      foreach (registers[i]) register_round(registers[i], $urandom, 4'($urandom_range(15)));
    register_round(REG_HASH_SEED, env.hash_seed, 4'hF);
    register_round(REG_HASH_FIELDS, env.hash_fields, 4'hF);
    register_round(REG_IRQ_ENABLE, 0, 4'hF);

    // Transactions that end in ABORT, with traffic to the same next hops
    for (int round = 0; round < 3; round++) begin
      int result;
      for (int i = 0; i < 6; i++)
        env.commands.stage(env.generator.nh_pool[$urandom_range(env.generator.nh_pool.size() - 1)], SLOT_PATH,
                           $urandom_range(path_count - 1));
      env.send(100);
      env.commands.abort(result);
    end
    env.send(200);
    quiet_point();
    require(env.commands.commits > 0 && env.commands.aborts >= 3, $sformatf("%0d commits and %0d aborts",
                                                                          env.commands.commits, env.commands.aborts));
    require(env.axi.held_reads > 0 && env.axi.held_writes > 0, "no register answer waited for its ready");
    $display("random_wide: %0d next hops above 4,095, %0d reads and %0d writes answered before their ready", wide_nh,
             env.axi.held_reads, env.axi.held_writes);
  endtask
endclass

// TEST BY NAME

function automatic cal_nhr_tb_test cal_nhr_tb_create_test(string name, cal_nhr_tb_env env);
  `CAL_NHR_TB_TEST("basic", cal_nhr_tb_basic_test)
  `CAL_NHR_TB_TEST("nh_low", cal_nhr_tb_nh_low_test)
  `CAL_NHR_TB_TEST("sweep_length", cal_nhr_tb_sweep_length_test)
  `CAL_NHR_TB_TEST("reset_traffic", cal_nhr_tb_reset_traffic_test)
  `CAL_NHR_TB_TEST("counters", cal_nhr_tb_counters_test)
  `CAL_NHR_TB_TEST("random", cal_nhr_tb_random_test)
  `CAL_NHR_TB_TEST("frame_file", cal_nhr_tb_frame_file_test)
  `CAL_NHR_TB_TEST("refusals", cal_nhr_tb_refusals_test)
  `CAL_NHR_TB_TEST("limit_abort", cal_nhr_tb_limit_abort_test)
  `CAL_NHR_TB_TEST("commit_beat", cal_nhr_tb_commit_beat_test)
  `CAL_NHR_TB_TEST("stage_read", cal_nhr_tb_stage_read_test)
  `CAL_NHR_TB_TEST("group_change", cal_nhr_tb_group_change_test)
  `CAL_NHR_TB_TEST("commit_held", cal_nhr_tb_commit_held_test)
  `CAL_NHR_TB_TEST("inplace", cal_nhr_tb_inplace_test)
  `CAL_NHR_TB_TEST("planted", cal_nhr_tb_planted_test)
  `CAL_NHR_TB_TEST("up_behind_retire", cal_nhr_tb_up_behind_retire_test)
  `CAL_NHR_TB_TEST("event_command", cal_nhr_tb_event_command_test)
  `CAL_NHR_TB_TEST("four_events", cal_nhr_tb_four_events_test)
  `CAL_NHR_TB_TEST("reset_down", cal_nhr_tb_reset_down_test)
  `CAL_NHR_TB_TEST("event_latency", cal_nhr_tb_event_latency_test)
  `CAL_NHR_TB_TEST("three_ends", cal_nhr_tb_three_ends_test)
  `CAL_NHR_TB_TEST("contract", cal_nhr_tb_contract_test)
  `CAL_NHR_TB_TEST("window", cal_nhr_tb_window_test)
  `CAL_NHR_TB_TEST("throughput", cal_nhr_tb_throughput_test)
  `CAL_NHR_TB_TEST("latency", cal_nhr_tb_latency_test)
  `CAL_NHR_TB_TEST("update_rate", cal_nhr_tb_update_rate_test)
  `CAL_NHR_TB_TEST("commit_latency", cal_nhr_tb_commit_latency_test)
  `CAL_NHR_TB_TEST("hash_balance", cal_nhr_tb_hash_balance_test)
  `CAL_NHR_TB_TEST("irq", cal_nhr_tb_irq_test)
  `CAL_NHR_TB_TEST("flag_clear_event", cal_nhr_tb_flag_clear_event_test)
  `CAL_NHR_TB_TEST("config_hash", cal_nhr_tb_config_hash_test)
  `CAL_NHR_TB_TEST("mac_error", cal_nhr_tb_mac_error_test)
  `CAL_NHR_TB_TEST("first_cycle", cal_nhr_tb_first_cycle_test)
  `CAL_NHR_TB_TEST("regs_map", cal_nhr_tb_regs_map_test)
  `CAL_NHR_TB_TEST("push_full", cal_nhr_tb_push_full_test)
  `CAL_NHR_TB_TEST("commit_stall", cal_nhr_tb_commit_stall_test)
  `CAL_NHR_TB_TEST("reset_events", cal_nhr_tb_reset_events_test)
  `CAL_NHR_TB_TEST("limit_order", cal_nhr_tb_limit_order_test)
  `CAL_NHR_TB_TEST("corner_sizes", cal_nhr_tb_corner_sizes_test)
  `CAL_NHR_TB_TEST("ready_400g", cal_nhr_tb_ready_400g_test)
  `CAL_NHR_TB_TEST("limits_fill", cal_nhr_tb_limits_fill_test)
  `CAL_NHR_TB_TEST("refuse_empty", cal_nhr_tb_refuse_empty_test)
  `CAL_NHR_TB_TEST("hash_edge", cal_nhr_tb_hash_edge_test)
  `CAL_NHR_TB_TEST("cmd_level", cal_nhr_tb_cmd_level_test)
  `CAL_NHR_TB_TEST("prot_level", cal_nhr_tb_prot_level_test)
  `CAL_NHR_TB_TEST("counter_window", cal_nhr_tb_counter_window_test)
  `CAL_NHR_TB_TEST("refused_tail", cal_nhr_tb_refused_tail_test)
  `CAL_NHR_TB_TEST("abort_held", cal_nhr_tb_abort_held_test)
  `CAL_NHR_TB_TEST("regs_slow", cal_nhr_tb_regs_slow_test)
  `CAL_NHR_TB_TEST("random_wide", cal_nhr_tb_random_wide_test)
  return null;
endfunction
