// TESTS

class cal_nhr_tb_test;
  cal_nhr_tb_env env;
  int frames = 2000;

  function new(cal_nhr_tb_env env);
    this.env = env;
  endfunction

  // Knobs any test takes from the command line
  function void apply_plusargs();
    int value;
    if ($value$plusargs("frames_count=%d", value)) frames = value;
    if ($value$plusargs("rate=%d", value)) env.driver.rate_gbps = value;
    if ($value$plusargs("gap=%d", value)) env.driver.gap_percent = value;
    if ($value$plusargs("idle=%d", value)) env.driver.idle_percent = value;
    if ($value$plusargs("ready=%d", value)) env.ready.ready_percent = value;
    if ($value$plusargs("max_len=%d", value)) env.generator.max_len = value;
    if ($value$plusargs("cycle_limit=%d", value)) env.cycle_limit = value;
  endfunction

  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  task run();
    configure();
    apply_plusargs();
    env.start();
    body();
  endtask

  task wait_cycles(int count);
    repeat (count) @(env.ctl.cb);
  endtask

  task wait_accepted(longint count);
    while (env.scoreboard.frames_in < count) @(env.ctl.cb);
  endtask

  // Output drained, every frame judged and every view compared
  task quiet_point();
    env.drain();
    env.check_all();
  endtask

  // Counters and STICKY are exact where the model leaves no count and no cause open
  function bit exact();
    for (int i = 0; i < COUNTERS; i++) if (cal_nhr_ref_counter_spread(i) != 0) return 0;
    return $countones(cal_nhr_ref_sticky_allowed()) == 1;
  endfunction

  function void require(bit condition, string what);
    if (!condition) env.scoreboard.fail($sformatf("%s: %s", env.test_name, what));
  endfunction

  function cal_nhr_tb_frame frame_to(int nh, int length = -1);
    return env.generator.make(length < 0 ? env.generator.pick_len() : length, nh, env.generator.pick_kind());
  endfunction
endclass

// PATHS AND GROUPS AT LINE RATE
// Next hops of both kinds and DROP slots, short and long frames, one-segment frames, MAC errors and
// next hops past the table.
class cal_nhr_tb_basic_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 3000;
    env.driver.gap_percent = 3;
    env.driver.idle_percent = 2;
    env.generator.mac_error_percent = 3;
    env.generator.range_percent = 2;
    env.generator.any_nh_percent = 3;
    env.generator.max_len = 2000;
  endfunction

  virtual task body();
    env.sweep();
    env.build_tables();
    for (int phase = 0; phase < 4; phase++) begin
      env.driver.rate_gbps = phase % 2 == 0 ? 400.0 : 0.0;
      env.generator.max_len = phase % 2 == 0 ? 2000 : 96;
      env.send(frames / 4);
      env.wait_sent();
    end
    env.drain();
    require(env.scoreboard.forwarded > frames / 2, $sformatf("only %0d frames forwarded", env.scoreboard.forwarded));
    require(env.scoreboard.drop_causes[CAUSE_NH_RANGE] > 0, "no frame dropped as NH_RANGE");
    require(env.driver.three_end_beats > 0, "no beat ended three frames");
  endtask
endclass

// NEXT HOPS 0 TO 15
// Ordinary entries in this table, staged as paths and groups and used by traffic.
class cal_nhr_tb_nh_low_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int base;
    int members[$];
    env.sweep();
    for (int i = 0; i < 8; i++) env.write_path(env.random_path(i, 4, 0));
    env.bring_up('{0, 1, 2, 3});
    members = '{0, 1, 2, 3};
    env.write_group(2, members, base);
    for (int nh = 0; nh < 16; nh++) begin
      if (nh % 2 == 0) env.commands.stage(nh, SLOT_PATH, nh % 8);
      else env.commands.stage(nh, SLOT_GROUP, base, 2);
      env.generator.nh_pool.push_back(nh);
    end
    env.commands.expect_errors(0, "stages of next hops 0 to 15");
    env.commands.commit_retire();
    env.send(400);
    env.drain();
    require(env.scoreboard.forwarded == env.scoreboard.frames_in,
            $sformatf("%0d of %0d frames forwarded", env.scoreboard.forwarded, env.scoreboard.frames_in));
  endtask
endclass

// CLEAR SWEEP
// The sweep takes max(NH_ENTRIES / 8, BUCKETS, PATHS) cycles from reset, frames meanwhile miss, and
// commands pushed during it wait.
class cal_nhr_tb_sweep_length_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] status;
    longint ended;
    longint length;
    longint expected = env.nh_entries / 8;
    if (env.buckets > expected) expected = env.buckets;
    if (env.paths > expected) expected = env.paths;

    // Commands and frames during the sweep
    env.axi.read_ok(REG_CMD_STATUS, status);
    require(status[16], "CMD_STATUS shows no sweep just after reset");
    env.write_path(env.random_path(0, 1, 0));
    env.commands.stage(5, SLOT_PATH, 0);
    env.axi.read_ok(REG_CMD_STATUS, status);
    require(!status[16] || status[4:0] == 2, $sformatf("commands do not wait for the sweep (CMD_STATUS 0x%08h)", status));
    env.generator.nh_pool.push_back(5);
    env.send(100);
    env.wait_sweep(ended);
    length = ended - env.reset_release;
    $display("SWEEP_LENGTH %0d cycles from reset, expected %0d", length, expected);
    require(length >= expected && length <= expected + 64,
            $sformatf("sweep seen to end %0d cycles after reset, expected %0d", length, expected));
    env.bring_up('{0});
    env.commands.commit_retire();
    env.send(100);
    quiet_point();
    require(env.scoreboard.drop_causes[CAUSE_NH_MISS] > 0, "no frame missed during the sweep");
  endtask
endclass

// RESET UNDER TRAFFIC
// Resets land in mid-frame on both buses, some leave the rest of an input frame on the bus, and a
// register access and an input beat wait in the first cycle after reset.
class cal_nhr_tb_reset_traffic_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.gap_percent = 2;
    env.generator.max_len = 3000;
    env.ready.ready_percent = 80;
  endfunction

  virtual task body();
    bit [31:0] value;
    int length = 0;
    void'($value$plusargs("reset_cycles=%d", length));
    for (int round = 0; round < 4; round++) begin
      env.sweep();
      env.build_tables(32, 8, 48, 16);
      env.send(300);
      wait_accepted(env.scoreboard.frames_in + 150);
      wait_cycles($urandom_range(20));
      fork
        env.reset(length > 0 ? length : $urandom_range(12, 1), round % 2);
        $display("reset_traffic: reset of round %0d released at cycle %0d", round, env.cycle);
        env.send(50);
      join

      // First cycle after reset
      fork
        env.axi.read_ok(REG_ID, value);
      join
      require(value == ID_VALUE, $sformatf("ID 0x%08h in the first access after reset", value));
      env.check_identity();
      env.sweep();
      env.wait_sent();
      quiet_point();
    end
    require(env.scoreboard.lost_to_reset > 0 || env.monitor.cut_by_reset > 0, "no reset landed under traffic");
  endtask
endclass

// COUNTERS AND STICKY AT QUIET POINTS
// Each phase sends frames of one cause, then reads every counter and STICKY exactly, clears STICKY and
// goes on with another cause first.
class cal_nhr_tb_counters_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int causes[$] = '{CAUSE_PATH_DOWN, CAUSE_NH_RANGE, CAUSE_NONE, CAUSE_NH_MISS, CAUSE_PATH_INVALID,
                      CAUSE_BUCKET_INVALID};
    int path_down_nh = 100;
    int invalid_path_nh = 101;
    int invalid_bucket_nh = 102;
    int good_nh = 103;
    int base;
    int members[$];
    cal_nhr_tb_path good = env.random_path(0, 1, 0);
    env.sweep();
    env.write_path(good);
    env.commands.path(1, 0, 0, 0, 0);                               // primary not valid
    env.commands.path(2, 1, 12'h123, 16'h4567, 900, 0, 0, 0, 0);    // group 900 stays down
    env.bring_up('{0});
    members = '{0};
    env.write_group(2, members, base, 100);                         // every bucket invalid
    env.commands.stage(good_nh, SLOT_PATH, 0);
    env.commands.stage(invalid_path_nh, SLOT_PATH, 1);
    env.commands.stage(path_down_nh, SLOT_PATH, 2);
    env.commands.stage(invalid_bucket_nh, SLOT_GROUP, base, 2);
    env.commands.commit_retire();
    quiet_point();
    env.clear_sticky();

    foreach (causes[i]) begin
      int nh;
      case (causes[i])
        CAUSE_PATH_DOWN: nh = path_down_nh;
        CAUSE_NH_RANGE: nh = env.nh_entries + $urandom_range(100);
        CAUSE_NH_MISS: nh = 200;
        CAUSE_PATH_INVALID: nh = invalid_path_nh;
        CAUSE_BUCKET_INVALID: nh = invalid_bucket_nh;
        default: nh = good_nh;
      endcase
      for (int f = 0; f < 20; f++) env.send_frame(frame_to(f < 10 ? nh : (f % 2 ? good_nh : path_down_nh)));
      quiet_point();
      begin
        bit [31:0] sticky;
        env.axi.read_ok(REG_STICKY, sticky);
        if (causes[i] == CAUSE_NONE) require(sticky[31] && sticky[2:0] == CAUSE_PATH_DOWN,
                                             $sformatf("STICKY 0x%08h after forwarded frames then PATH_DOWN", sticky));
        else require(sticky[31] && sticky[2:0] == causes[i],
                     $sformatf("STICKY 0x%08h after frames of cause %0d first", sticky, causes[i]));
      end
      env.clear_sticky();
    end
  endtask
endclass

// SCAPY FRAME FILE
// Frames crafted by the Scapy generator, with next hops below 256 that all resolve to paths and
// groups, at line rate with random out_ready.
class cal_nhr_tb_frame_file_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 1000000;
    env.driver.gap_percent = 2;
    env.ready.ready_percent = 85;
  endfunction

  virtual task body();
    int up_groups[$];
    env.sweep();
    for (int p = 0; p < 64; p++) env.write_path(env.random_path(p, 16, 30));
    for (int g = 0; g < 16; g++) up_groups.push_back(g);
    env.bring_up(up_groups);
    for (int nh = 0; nh < 256; nh++) begin
      if (nh % 4 == 3) begin
        int members[$];
        int base;
        int k = nh % 5;
        repeat ($urandom_range(6, 1)) members.push_back($urandom_range(63));
        env.write_group(k, members, base);
        env.commands.stage(nh, SLOT_GROUP, base, k);
      end else begin
        env.commands.stage(nh, SLOT_PATH, $urandom_range(63));
      end
    end
    env.commands.commit_retire();
    env.send(frames);
    env.wait_sent();
    env.drain();
    require(env.scoreboard.frames_in >= 1000, $sformatf("only %0d frames read from the file", env.scoreboard.frames_in));
    require(env.scoreboard.forwarded > env.scoreboard.frames_in * 3 / 4,
            $sformatf("only %0d of %0d frames forwarded", env.scoreboard.forwarded, env.scoreboard.frames_in));
  endtask
endclass

`define CAL_NHR_TB_TEST(NAME, CLASS) \
    if (name == NAME) begin \
      CLASS test_ = new(env); \
      return test_; \
    end
