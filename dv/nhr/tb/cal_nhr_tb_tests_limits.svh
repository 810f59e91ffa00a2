// IN_READY AT 400 GB/S
// Frames of the throughput sizes, mixed at random and paced at 400 Gb/s with out_ready high. No
// beat may wait for in_ready, and in_ready may not fall at any edge.
class cal_nhr_tb_ready_400g_test extends cal_nhr_tb_test;
  int sizes[$] = '{64, 65, 66, 89, 90, 97, 121, 128, 153, 256, 257, 383, 512, 1024, 1518, 2001, 4096, 9216};

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 3000;
    env.driver.rate_gbps = 400.0;
  endfunction

  function int pick_size();
    int roll = $urandom_range(99);
    if (roll < 70) return sizes[$urandom_range(8)];
    if (roll < 98) return sizes[$urandom_range(15, 9)];
    return sizes[$urandom_range(17, 16)];
  endfunction

  virtual task body();
    longint held_before;
    longint low_before;
    env.sweep();
    env.build_tables(64, 16, 96, 32, 30, 0);
    wait_cycles(64);
    held_before = env.driver.held_cycles;
    low_before = env.ready_low_unblocked;
    for (int f = 0; f < frames; f++) begin
      cal_nhr_tb_frame frame = frame_to(env.generator.nh_pool[$urandom_range(env.generator.nh_pool.size() - 1)],
                                        pick_size());
      while (env.driver.pending.size() >= 8) @(env.ctl.cb);
      env.send_frame(frame);
    end
    env.wait_sent();
    $display("ready_400g: %0d cycles with a beat held, %0d edges with in_ready low", env.driver.held_cycles -
             held_before, env.ready_low_unblocked - low_before);
    require(env.driver.held_cycles == held_before, $sformatf("a beat waited %0d cycles for in_ready at 400 Gb/s",
                                                             env.driver.held_cycles - held_before));
    require(env.ready_low_unblocked == low_before,
            $sformatf("in_ready low at %0d edges with out_ready high", env.ready_low_unblocked - low_before));
    quiet_point();
    require(env.scoreboard.frames_in >= frames, $sformatf("only %0d frames accepted", env.scoreboard.frames_in));
  endtask
endclass

// LIMITS IN FLIGHT
// out_ready is held low until in_ready falls, first with one-segment frames so that the 120-frame
// limit binds, then with long frames so that the 64-beat limit binds, then under long random stalls.
// Counted at the ports, frames with their start taken and not yet sent or dropped never exceed 124,
// and segments taken and not yet sent never exceed 276. Every frame must come out whole.
class cal_nhr_tb_limits_fill_test extends cal_nhr_tb_test;
  localparam int FRAME_LIMIT = 124;
  localparam int SEGMENT_LIMIT = 276;

  longint starts_in;
  longint starts_out;
  longint segments_in;
  longint segments_out;
  longint max_frames;
  longint max_segments;
  bit watching;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.rate_gbps = 0.0;
  endfunction

  task watch();
    watching = 1;
    while (watching) begin
      @(env.ctl.cb);
      if (env.in_reset) continue;
      if (env.in_vif.monitor_cb.ready) begin
        starts_in += $countones(env.in_vif.monitor_cb.valid & env.in_vif.monitor_cb.start);
        segments_in += $countones(env.in_vif.monitor_cb.valid);
      end
      if (env.out_vif.monitor_cb.ready) begin
        starts_out += $countones(env.out_vif.monitor_cb.valid & env.out_vif.monitor_cb.start);
        segments_out += $countones(env.out_vif.monitor_cb.valid);
      end
      if (starts_in - starts_out > max_frames) max_frames = starts_in - starts_out;
      if (segments_in - segments_out > max_segments) max_segments = segments_in - segments_out;
    end
  endtask

  // Hold the output until in_ready has stayed low for a while, then let it go
  task fill(int count, int min_len, int max_len, string what);
    longint held_before = env.driver.held_cycles;
    longint frames_before = max_frames;
    longint segments_before = max_segments;
    int waited = 0;
    max_frames = 0;
    max_segments = 0;
    env.ready.hold_low = 1;
    for (int f = 0; f < count; f++) env.send_frame(frame_to(env.generator.nh_pool[f % env.generator.nh_pool.size()],
                                                            $urandom_range(max_len, min_len)));
    while (env.driver.held_cycles < held_before + 400 && waited++ < 20000) @(env.ctl.cb);
    $display("limits_fill: %s: %0d frames and %0d segments in flight at most", what, max_frames, max_segments);
    require(env.driver.held_cycles >= held_before + 400, $sformatf("%s: in_ready never fell with the output held", what));
    require(max_frames <= FRAME_LIMIT, $sformatf("%s: %0d frames in flight", what, max_frames));
    require(max_segments <= SEGMENT_LIMIT, $sformatf("%s: %0d segments in flight", what, max_segments));
    env.ready.hold_low = 0;
    env.wait_sent();
    quiet_point();
    if (frames_before > max_frames) max_frames = frames_before;
    if (segments_before > max_segments) max_segments = segments_before;
  endtask

  virtual task body();
    env.sweep();
    env.build_tables(16, 4, 32, 8, 0, 0);
    fork
      watch();
    join_none

    fill(200, 29, 32, "one-segment frames");
    fill(80, 1400, 1600, "long frames");
    fill(300, 29, 200, "mixed frames");

    // Long random stalls with mixed sizes
    env.ready.stall_per_mille = 4;
    env.ready.stall_min = 200;
    env.ready.stall_max = 1200;
    env.send(1500);
    env.wait_sent();
    quiet_point();
    watching = 0;
    $display("limits_fill: %0d frames and %0d segments in flight at most over the test", max_frames, max_segments);
    require(max_frames <= FRAME_LIMIT, $sformatf("%0d frames in flight", max_frames));
    require(max_segments <= SEGMENT_LIMIT, $sformatf("%0d segments in flight", max_segments));
    require(env.scoreboard.forwarded == env.scoreboard.frames_in,
            $sformatf("%0d of %0d frames forwarded", env.scoreboard.forwarded, env.scoreboard.frames_in));
  endtask
endclass

// START SEGMENT WITH NONZERO EMPTY AND NO END
// Such a frame is refused whole as CONTRACT and takes no number, in every segment position, alone
// or beside a frame that starts or ends in the same beat. Its remaining segments follow without a
// start. Counters, SEQ_NEXT and STICKY are compared exactly after each round.
class cal_nhr_tb_refuse_empty_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.rate_gbps = 0.0;
  endfunction

  virtual task body();
    cal_nhr_tb_frame refused[$];
    int nh;
    bit [31:0] sticky;
    env.sweep();
    env.build_tables(8, 2, 16, 4, 0, 0);
    nh = env.generator.nh_pool[0];
    env.clear_sticky();
    for (int round = 0; round < 16; round++) begin
      cal_nhr_tb_frame leading = frame_to(nh, round % 2 ? $urandom_range(32, 29) : $urandom_range(120, 40));
      cal_nhr_tb_frame bad = frame_to(nh, $urandom_range(300, 33));
      cal_nhr_tb_frame trailing = frame_to(nh, $urandom_range(200, 29));
      bad.bad_empty_segment = 0;
      bad.start_segment = round % 4;
      if (round % 3 == 0) env.send_frame(leading);
      env.send_frame(bad);
      env.send_frame(trailing);
      refused.push_back(bad);
      env.wait_sent();
      quiet_point();
      require(exact(), $sformatf("round %0d: the model leaves a count open", round));
      env.axi.read_ok(REG_STICKY, sticky);
      require(sticky == (32'h8000_0000 | CAUSE_CONTRACT), $sformatf("round %0d: STICKY 0x%08h", round, sticky));
      env.clear_sticky();
    end
    foreach (refused[i])
      require(refused[i].refused && !refused[i].accepted, $sformatf("round %0d: the frame was not refused", i));
    require(env.driver.refused == refused.size(), $sformatf("%0d frames refused, %0d sent with nonzero empty",
                                                            env.driver.refused, refused.size()));
  endtask
endclass

// HASH_FIELDS 0x00 AND MAC ALONE
// With every group off the key holds only its kind, and with MAC alone only the addresses of other
// EtherTypes. Frames go to a group of 16 buckets, so the hash shows in every result.
class cal_nhr_tb_hash_edge_test extends cal_nhr_tb_config_hash_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.generator.other_percent = 40;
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

    // Reset values into keys.txt, then the settings under test
    burst();
    setting(1, 'h8847, 'h8100, 'h88A8, 'h00, 'h0000_0000);
    burst();
    setting(2, 'h8847, 'h8100, 'h88A8, 'h00, 'h5A5A_1234);
    burst();
    setting(3, 'h8847, 'h8100, 'h88A8, 'h10, 'h0000_0000);
    burst();
    setting(4, 'h8848, 'h9100, 'h8100, 'h10, 'h0BAD_F00D);
    burst();
    require(env.scoreboard.forwarded >= 1400, $sformatf("only %0d frames forwarded", env.scoreboard.forwarded));
  endtask
endclass

// CMD_STATUS LEVEL ABOVE THE FIFO DEPTH
// A COMMIT waits for the retire pass of 256 entries, and bucket writes of four entries are pushed
// behind it under 400 Gb/s traffic whenever the FIFO has room, whatever the level, so that writes
// queue behind the reserved slots once the COMMIT goes. The buckets belong to a live group, so a
// level of zero before they land shows in the frames. Every read of CMD_STATUS is
// held to the model's bound (the commands pushed since the level last read zero, and at most the
// depth plus 15), and the full bit to a level of at least the depth.
class cal_nhr_tb_cmd_level_test extends cal_nhr_tb_test;
  localparam int GROUP_BASE = 1024;
  localparam int GROUP_NH = 3000;
  int max_level;
  int reads_above_depth;
  int reads_full;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  task status(output bit [31:0] value);
    env.commands.read_status(value);
    if (value[4:0] > max_level) max_level = value[4:0];
    if (value[4:0] > COMMAND_FIFO_DEPTH) reads_above_depth++;
    if (value[8]) reads_full++;
    require(value[4:0] <= cal_nhr_ref_level_max() || value[4:0] == 0,
            $sformatf("CMD_STATUS 0x%08h, model allows a level of at most %0d", value, cal_nhr_ref_level_max()));
    require(!value[8] || value[4:0] >= COMMAND_FIFO_DEPTH, $sformatf("CMD_STATUS 0x%08h full below the depth", value));
    require(value[31:17] == 0 && value[15:9] == 0 && value[7:5] == 0,
            $sformatf("CMD_STATUS 0x%08h sets reserved bits", value));
  endtask

  virtual task body();
    bit [31:0] value;
    int first = GROUP_BASE;
    env.sweep();
    env.build_tables(16, 4, 32, 8, 0, 0);

    // A live group of 256 buckets, which the writes below rewrite in place
    for (int bucket = GROUP_BASE; bucket < GROUP_BASE + 256; bucket += 4) begin
      int targets[$] = '{$urandom_range(15), $urandom_range(15), $urandom_range(15), $urandom_range(15)};
      bit valid[$] = '{1, 1, 1, 1};
      env.commands.buckets(bucket, targets, valid);
    end
    env.commands.stage(GROUP_NH, SLOT_GROUP, GROUP_BASE, 8);
    env.commands.commit_retire();
    env.generator.nh_pool.push_back(GROUP_NH);
    env.generator.nh_pool.push_back(GROUP_NH);
    env.commands.allow_full = 1;
    env.send(6000);
    wait_accepted(50);
    for (int round = 0; round < 4; round++) begin
      int result;
      int unsigned txn;

      // A commit that waits for the retire pass of 256 entries holds the FIFO
      for (int nh = 0; nh < TRANSACTION_LIMIT; nh++) env.commands.stage(1000 + nh, SLOT_PATH, (nh + round) % 16);
      env.commands.commit(result);
      txn = cal_nhr_ref_open_id();
      env.commands.push(env.commands.opcode_word(OPCODE_COMMIT), result);
      for (int count = 0; count < 48; count++) begin
        int targets[$] = '{$urandom_range(15), $urandom_range(15), $urandom_range(15), $urandom_range(15)};
        bit valid[$] = '{1, 1, 1, 1};
        do status(value);
        while (value[8]);
        env.commands.buckets(first, targets, valid);
        first = first + 4 >= GROUP_BASE + 256 ? GROUP_BASE : first + 4;
      end
      do status(value);
      while (value[4:0] != 0 || value[8]);
      env.commands.finish(txn, result);
    end
    env.commands.allow_full = 0;
    $display("cmd_level: level %0d at most, %0d reads above the depth, %0d reads full", max_level,
             reads_above_depth, reads_full);
    require(reads_full > 0, "the FIFO never read full");
    env.commands.expect_errors(0, "bucket writes pushed only with room");
    env.wait_sent();
    quiet_point();
  endtask
endclass

// DOWN AND UP AT THE LEVEL
// DOWN and UP of the primaries' groups under 400 Gb/s traffic, with CMD_STATUS polled back to back,
// so that many frames reach their select stage within a few cycles of the level leaving. The model
// holds every frame whose select stage is two cycles or more after that read to the new state.
class cal_nhr_tb_prot_level_test extends cal_nhr_tb_prot_test;
  longint settles[$];

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int close = 0;
    build_protected();
    env.scoreboard.keep_history = 1;
    env.commands.poll_gap = 0;
    env.generator.max_len = 200;
    env.send(4000);
    wait_accepted(100);
    for (int round = 0; round < 24; round++) begin
      int group = round % 8;
      env.commands.down(group);
      env.commands.wait_settled();
      settles.push_back(env.commands.last_settle_cycle);
      wait_cycles($urandom_range(40));
      env.commands.up(group);
      env.commands.wait_settled();
      settles.push_back(env.commands.last_settle_cycle);
      wait_cycles($urandom_range(40));
    end
    env.commands.expect_errors(0, "DOWN and UP without events");
    env.wait_sent();
    quiet_point();
    foreach (env.scoreboard.history[i]) begin
      longint select_ = env.scoreboard.history[i].window_cycle + 18;
      foreach (settles[s])
        if (select_ >= settles[s] + 2 && select_ <= settles[s] + 8) begin
          close++;
          break;
        end
    end
    $display("prot_level: %0d frames could reach their select stage within 8 cycles of a level leaving", close);
    require(close >= 48, $sformatf("only %0d frames near a level leaving", close));
  endtask
endclass

// COUNTER READS UNDER TRAFFIC
// Low halves of the forwarded and backup counters are read back to back while frames end at the
// output in almost every cycle. A read must include every frame that ended more than 10 cycles
// before its address was taken, and no frame that ended at or after the edge of its data, because a
// read in the cycle of an increment returns the value before it.
class cal_nhr_tb_counter_window_test extends cal_nhr_tb_test;
  longint ends_by[longint];   // frames ended at the output up to and including each edge
  longint ended;
  bit watching;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  task watch();
    watching = 1;
    while (watching) begin
      @(env.ctl.cb);
      if (env.out_vif.monitor_cb.ready)
        ended += $countones(env.out_vif.monitor_cb.valid & env.out_vif.monitor_cb.eop);
      ends_by[env.cycle] = ended;
    end
  endtask

  virtual task body();
    int tight = 0;
    env.sweep();
    env.build_tables(32, 8, 64, 16, 0, 0);
    env.clear_sticky();
    fork
      watch();
    join_none
    for (int round = 0; round < 3; round++) begin
      longint base = ended;
      env.generator.max_len = round == 1 ? 32 : 120;
      env.send(1500);
      wait_accepted(env.scoreboard.frames_in + 50);
      while (env.driver.busy()) begin
        bit [31:0] value;
        bit [1:0] resp;
        longint low;
        longint high;
        env.axi.read(REG_COUNTER, value, resp);
        low = ends_by.exists(env.axi.read_taken_cycle - 11) ? ends_by[env.axi.read_taken_cycle - 11] : 0;
        high = ends_by[env.axi.read_cycle - 1];
        require(resp == RESP_OKAY, $sformatf("counter 0 read answered %0d", resp));
        if (longint'(value) < low || longint'(value) > high)
          require(0, $sformatf("counter 0 reads %0d at address edge %0d and data edge %0d; %0d frames ended by edge %0d and %0d by edge %0d",
                               value, env.axi.read_taken_cycle, env.axi.read_cycle, low,
                               env.axi.read_taken_cycle - 11, high, env.axi.read_cycle - 1));
        if (high - low <= 24 && high > base) tight++;
      end
      quiet_point();
    end
    watching = 0;
    $display("counter_window: %0d reads taken while frames ended", tight);
    require(tight >= 100, $sformatf("only %0d reads under traffic", tight));
  endtask
endclass
