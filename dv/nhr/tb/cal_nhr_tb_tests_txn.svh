// REFUSALS OF STAGE AND PLAIN WRITES
// Each refusal in a transaction of its own, with the flag it must set alone, the poisoning it
// brings and the abort at COMMIT. Refused writes aim at entries that traffic reads afterwards, so a
// write that lands shows on the frames.
class cal_nhr_tb_refusals_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  // One refused STAGE, a good one behind it, and the COMMIT that aborts
  task refused_stage(bit [127:0] word, int unsigned flag, string what);
    int result;
    env.commands.push(word, result);
    env.commands.stage(20, SLOT_PATH, 1);
    env.commands.commit(result);
    if ((result & REF_PUSH_ABORTS) == 0) require(0, $sformatf("model commits after %s", what));
    env.commands.expect_errors(flag | ERR_REFUSED_POISONED, what);
  endtask

  task refused_write(bit [127:0] word, int unsigned flag, string what);
    int result;
    env.commands.push(word, result);
    env.commands.expect_errors(flag, what);
  endtask

  virtual task body();
    int base;
    int members[$];
    int tail_base = env.buckets - 4;
    bit [31:0] value;
    env.sweep();

    // Live content the refused writes would disturb
    for (int i = 0; i < 4; i++) env.write_path(env.random_path(i, 1, 0));
    env.bring_up('{0});
    members = '{0};
    env.commands.buckets(tail_base, '{0, 0, 0, 0}, '{1, 1, 1, 1});
    env.commands.stage(20, SLOT_PATH, 0);
    env.commands.stage(21, SLOT_GROUP, tail_base, 2);
    env.commands.commit_retire();
    env.generator.nh_pool = '{20, 21};
    env.commands.expect_errors(0, "set-up");

    // STAGE refusals, first that applies
    refused_stage(env.commands.stage_word(env.nh_entries, SLOT_PATH, 1), ERR_STAGE_RANGE, "next hop at NH_ENTRIES");
    refused_stage(env.commands.stage_word(16'hFFFF, SLOT_UNDEFINED, 1), ERR_STAGE_RANGE, "range before slot");
    refused_stage(env.commands.stage_word(20, SLOT_UNDEFINED, 1), ERR_STAGE_SLOT, "slot type 3");
    refused_stage(env.commands.stage_word(20, SLOT_GROUP, 0, 13), ERR_STAGE_SLOT, "k of 13");
    refused_stage(env.commands.stage_word(20, SLOT_GROUP, 4, 3), ERR_STAGE_SLOT, "base not a multiple of 2^k");
    refused_stage(env.commands.stage_word(20, SLOT_GROUP, env.buckets - 8, 4), ERR_STAGE_SLOT,
                  "group past BUCKETS");
    refused_stage(env.commands.stage_word(20, SLOT_GROUP, env.buckets, 0), ERR_STAGE_SLOT, "base at BUCKETS");
    refused_stage(env.commands.stage_word(20, SLOT_PATH, env.paths), ERR_STAGE_SLOT, "path at PATHS");

    // Slots at the edges that are legal
    env.commands.stage(22, SLOT_GROUP, env.buckets - 4096, 12);
    env.commands.stage(23, SLOT_PATH, env.paths - 1);
    env.commands.stage(24, SLOT_DROP, 16'hFFFF, 15);
    env.commands.expect_errors(0, "legal slots at the edges");
    env.commands.commit_retire();

    // Plain write refusals; only valid entries are checked against PATHS
    refused_write(env.commands.bucket_word(env.buckets - 2, '{1, 1, 1, 1}, '{1, 1, 1, 1}), ERR_WRITE_RANGE,
                  "buckets past BUCKETS");
    refused_write(env.commands.bucket_word(tail_base, '{1, env.paths, 1, 1}, '{1, 1, 1, 1}), ERR_WRITE_RANGE,
                  "valid bucket naming a path at PATHS");
    refused_write(env.commands.path_word(env.paths, 1, 1, 1, 0, 0, 0, 0, 0), ERR_WRITE_RANGE, "path at PATHS");
    refused_write(env.commands.bucket_word(tail_base, '{env.paths, 0}, '{0, 1}), 0,
                  "invalid bucket naming a path at PATHS");
    refused_write(env.commands.opcode_word(1), ERR_BAD_OPCODE, "opcode 1");
    for (int opcode = 9; opcode < 16; opcode++)
      refused_write(env.commands.opcode_word(opcode), ERR_BAD_OPCODE, $sformatf("opcode %0d", opcode));
    refused_write(env.commands.opcode_word(OPCODE_NOP), 0, "NOP");

    // A bad opcode does not poison
    env.commands.stage(20, SLOT_PATH, 2);
    refused_write(env.commands.opcode_word(12), ERR_BAD_OPCODE, "bad opcode inside a transaction");
    env.commands.commit_retire();
    env.axi.read_ok(REG_LAST_STATE, value);
    require(value[1:0] == STATE_RETIRED, $sformatf("LAST_STATE %0d after a bad opcode in the transaction", value));

    env.send(300);
    quiet_point();
  endtask
endclass

// 256-ENTRY LIMIT
// A full transaction takes a restage of one of its entries, refuses the 257th distinct entry, is
// poisoned and aborts at COMMIT, while traffic reads the entries; a full transaction then commits.
class cal_nhr_tb_limit_abort_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int result;
    bit [31:0] value;
    env.sweep();
    env.build_tables(16, 0, 0, 8);
    for (int nh = 0; nh < 300; nh++) env.generator.nh_pool.push_back(nh);
    for (int nh = 0; nh < 300; nh++) env.commands.stage(nh, SLOT_PATH, nh % 16);
    env.commands.expect_errors(ERR_STAGE_LIMIT | ERR_REFUSED_POISONED, "stages past 256 in one transaction");
    env.commands.commit(result);
    require((result & REF_PUSH_ABORTS) != 0, "model commits a poisoned transaction");

    env.send(400);
    for (int nh = 0; nh < TRANSACTION_LIMIT; nh++) env.commands.stage(nh, SLOT_PATH, (nh + 1) % 16);
    env.commands.stage(5, SLOT_PATH, 3);
    env.commands.wait_settled();
    env.axi.read_ok(REG_OPEN_STATUS, value);
    require(value[8:0] == TRANSACTION_LIMIT && !value[16], $sformatf("OPEN_STATUS 0x%08h with 256 entries", value));
    env.commands.stage(TRANSACTION_LIMIT, SLOT_PATH, 0);
    env.commands.expect_errors(ERR_STAGE_LIMIT, "the 257th distinct entry");
    env.commands.abort(result);
    for (int nh = 0; nh < TRANSACTION_LIMIT; nh++) env.commands.stage(nh + 40, SLOT_PATH, (nh + 2) % 16);
    env.commands.commit_retire();
    env.send(400);
    quiet_point();
  endtask
endclass

// COMMITS BETWEEN THE FRAMES OF ONE BEAT
// Two starts a beat with short frames, some straddling, while many commits flip a few next hops
// between paths, so boundaries fall inside beats. The model checks every frame against the boundary.
class cal_nhr_tb_commit_beat_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 6000;
    env.scoreboard.keep_history = 1;
    env.driver.rate_gbps = 0.0;
    env.generator.max_len = 160;
    env.generator.short_percent = 20;
  endfunction

  virtual task body();
    int result;
    int boundaries[$];
    int split = 0;
    int same = 0;
    env.sweep();
    env.build_tables(16, 0, 0, 8);
    for (int nh = 0; nh < 4; nh++) begin
      env.commands.stage(nh, SLOT_PATH, nh);
      env.generator.nh_pool.push_back(nh);
    end
    env.commands.commit_retire();
    env.send(frames);
    for (int round = 0; round < 40; round++) begin
      for (int nh = 0; nh < 4; nh++) env.commands.stage(nh, SLOT_PATH, (nh + round + 1) % 16);
      env.commands.commit(result);
      boundaries.push_back(env.commands.last_boundary);
      env.commands.wait_cycles($urandom_range(30));
    end
    env.wait_sent();
    quiet_point();

    // Where the boundaries fell
    foreach (boundaries[i]) begin
      int b = boundaries[i];
      if (b == 0 || b >= env.scoreboard.history.size()) continue;
      if (env.scoreboard.history[b-1].start_cycle != env.scoreboard.history[b].start_cycle) continue;
      if (env.scoreboard.history[b-1].window_cycle == env.scoreboard.history[b].window_cycle) same++;
      else split++;
    end
    $display("commit_beat: %0d boundaries between two frames that started in one beat", split);
    require(same == 0, $sformatf("%0d boundaries between frames whose windows completed in one beat", same));
  endtask
endclass

// STAGE OF THE ENTRY BEING READ
// All traffic reads one next hop while it is staged, committed and aborted again and again.
class cal_nhr_tb_stage_read_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 4000;
    env.driver.rate_gbps = 0.0;
    env.generator.max_len = 128;
  endfunction

  virtual task body();
    int result;
    int members[$] = '{4, 5, 6, 7};
    int base;
    env.sweep();
    env.build_tables(8, 0, 0, 4);
    env.write_group(2, members, base);
    env.commands.stage(77, SLOT_PATH, 0);
    env.commands.commit_retire();
    env.generator.nh_pool = '{77};
    env.send(frames);
    for (int round = 0; round < 30; round++) begin
      case (round % 3)
        0: env.commands.stage(77, SLOT_PATH, round % 4);
        1: env.commands.stage(77, SLOT_GROUP, base, 2);
        default: env.commands.stage(77, SLOT_DROP, 0);
      endcase
      if ($urandom_range(3) == 0) env.commands.abort(result);
      else env.commands.commit(result);
    end
    env.wait_sent();
    quiet_point();
  endtask
endclass

// HITLESS GROUP CHANGE
// Flows into one group at line rate. Each round writes a new bucket array and fresh paths that
// nothing references, moves the next hop to them with one commit, waits for RETIRED and then reuses
// the old array and paths for the next round. Every frame is checked against its boundary.
class cal_nhr_tb_group_change_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 6000;
    env.generator.flow_percent = 100;
    env.generator.max_len = 600;
  endfunction

  virtual task body();
    int bases[2] = '{0, 64};
    int nh = 300;
    int k = 4;
    env.sweep();
    env.bring_up('{0, 1});
    for (int side = 0; side < 2; side++) begin
      int members[$];
      for (int p = 0; p < 8; p++) begin
        cal_nhr_tb_path entry = env.random_path(8 * side + p, 2, 0);
        env.write_path(entry);
        members.push_back(8 * side + p);
      end
      env.next_bucket = bases[side];
      env.write_group(k, members, bases[side]);
    end
    env.commands.stage(nh, SLOT_GROUP, bases[0], k);
    env.commands.commit_retire();
    for (int f = 0; f < 64; f++) void'(env.generator.add_flow(nh, HEADER_MPLS));
    env.send(frames);
    for (int round = 1; round <= 8; round++) begin
      int side = round % 2;
      int members[$];
      env.commands.wait_cycles(300);
      env.commands.stage(nh, SLOT_GROUP, bases[side], k);
      env.commands.commit_retire();

      // The old side is free now: new paths and a new spread
      for (int p = 0; p < 8; p++) begin
        cal_nhr_tb_path entry = env.random_path(8 * (1 - side) + p, 2, 0);
        env.write_path(entry);
        members.push_back(8 * (1 - side) + (p + round) % 8);
      end
      env.next_bucket = bases[1-side];
      env.write_group(k, members, bases[1-side]);
    end
    env.wait_sent();
    quiet_point();
  endtask
endclass

// COMMIT WHILE THE OUTPUT IS HELD
// With out_ready held low, in_ready falls and a frame waits with its window incomplete. A commit
// then reaches RETIRED before the output is released, because numbering waits for complete windows.
class cal_nhr_tb_commit_held_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    cal_nhr_tb_frame frame;
    longint pushed;
    longint retired;
    int result;
    bit [31:0] value;
    env.sweep();
    env.build_tables(8, 0, 0, 4);
    env.commands.stage(50, SLOT_PATH, 1);
    env.commands.commit_retire();
    env.generator.nh_pool = '{50};

    env.ready.hold_low = 1;
    env.generator.max_len = 128;
    env.send(20);
    frame = frame_to(50, 1500);
    frame.pause_after = 1;
    frame.pause_cycles = 3000;
    env.send_frame(frame);
    while (!frame.accepted) @(env.ctl.cb);
    wait_cycles(200);
    require(!frame.ended && frame.window_cycle == 0, "the waiting frame's window is not incomplete");

    env.commands.stage(50, SLOT_PATH, 2);
    env.commands.commit(result);
    pushed = env.commands.last_push_cycle;
    env.commands.wait_retired(env.commands.last_txn, retired);
    $display("commit_held: RETIRED read %0d cycles after the COMMIT push, output held", retired - pushed);
    require(env.ready.hold_low && env.monitor.last_transfer < pushed, "the output moved during the commit");
    require(retired - pushed <= 400, $sformatf("RETIRED %0d cycles after the commit with the output held",
                                               retired - pushed));
    env.axi.read_ok(REG_SEQ_NEXT, value);
    require(value == env.commands.last_boundary, $sformatf("SEQ_NEXT %0d, boundary %0d", value,
                                                           env.commands.last_boundary));
    wait_cycles(100);
    env.ready.hold_low = 0;
    env.send(100);
    quiet_point();
  endtask
endclass

// IN-PLACE REPAIR AND REUSE
// A bucket is rewritten in place to another path, an empty commit fences it, and after RETIRED the
// old path is reused with other content. No frame of the group may reach the reused path, and
// frames between the write and the fence may take the old or the new path only.
class cal_nhr_tb_inplace_test extends cal_nhr_tb_test;
  real rate = 400.0;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    real value;
    if ($value$plusargs("inplace_rate=%f", value)) rate = value;
    env.driver.rate_gbps = rate;
    env.generator.flow_percent = 100;
    env.generator.max_len = 400;
  endfunction

  virtual task body();
    int nh = 900;
    int base;
    int members[$];
    env.sweep();
    for (int p = 0; p < 16; p++) env.write_path(env.random_path(p, 1, 0));
    env.bring_up('{0});
    members = '{0, 1, 2, 3};
    env.write_group(2, members, base);
    env.commands.stage(nh, SLOT_GROUP, base, 2);
    env.commands.commit_retire();
    for (int f = 0; f < 32; f++) void'(env.generator.add_flow(nh, HEADER_MPLS));
    env.send(frames);
    for (int round = 0; round < 12; round++) begin
      int bucket = base + round % 4;
      int old_path = 4 * (round / 4) + round % 4;
      int new_path = old_path + 4 > 15 ? old_path - 12 : old_path + 4;
      env.commands.wait_cycles(200);
      env.commands.buckets(bucket, '{new_path}, '{1});
      env.commands.commit_retire();
      env.write_path(env.random_path(old_path, 1, 0));
    end
    env.wait_sent();
    quiet_point();
  endtask
endclass

// OUT-OF-RANGE VALUES IN THE TABLES
// Entries that no command can write are planted in both replicas through the RAMs after the sweep,
// and told to the model. Each planted next hop gets frames of its own, and the counters and STICKY
// are read exactly after each. No command stages a planted entry, so the update engine's shadow
// stays consistent with the replicas.
class cal_nhr_tb_planted_test extends cal_nhr_tb_test;
  int missed_plants;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  function void plant(int pipe, int table_, int unsigned index, logic [38:0] value, logic [38:0] mask);
    if (!env.backdoor.add(pipe, table_, index, value, mask))
      require(0, $sformatf("backdoor refuses table %0d index %0d", table_, index));
  endfunction

  // Control nibble {live, tag, pend, sel} of one entry, in both replicas and the shadow
  function void plant_control(int nh, bit live, bit tag, bit pend, bit sel);
    logic [38:0] nibble = 39'({live, tag, pend, sel}) << (4 * (nh % 8));
    logic [38:0] mask = 39'hF << (4 * (nh % 8));
    for (int pipe = 0; pipe < 2; pipe++) plant(pipe, TABLE_CONTROL, nh / 8, nibble, mask);
    plant(0, TABLE_SHADOW, nh / 8, nibble, mask);
    require(cal_nhr_ref_plant_control(nh, live, tag, pend, sel) == 0, $sformatf("model refuses control of %0d", nh));
  endfunction

  function void plant_slot(int nh, int slot, int kind, int index, int k);
    logic [38:0] word = 39'({2'(kind), 16'(index), 4'(k)});
    for (int pipe = 0; pipe < 2; pipe++) plant(pipe, slot == 0 ? TABLE_SLOT0 : TABLE_SLOT1, nh, word, 39'h3F_FFFF);
    require(cal_nhr_ref_plant_slot(nh, slot, kind, index, k) == 0, $sformatf("model refuses slot %0d of %0d", slot, nh));
  endfunction

  function void plant_bucket(int bucket, bit valid, int path);
    logic [38:0] word = 39'({valid, 16'(path)});
    for (int pipe = 0; pipe < 2; pipe++) plant(pipe, TABLE_BUCKET, bucket, word, 39'h1_FFFF);
    require(cal_nhr_ref_plant_bucket(bucket, valid, path) == 0, $sformatf("model refuses bucket %0d", bucket));
  endfunction

  // An entry whose live slot 0 holds the given content
  function void plant_entry(int nh, int kind, int index, int k);
    plant_control(nh, 1, 0, 0, 0);
    plant_slot(nh, 0, kind, index, k);
  endfunction

  task apply();
    int missed;
    env.backdoor.apply(missed);
    missed_plants += missed;
  endtask

  virtual task body();
    int first = 3000;
    int base = 200;
    int entries[$];
    int causes[$];
    int aligned_past = 2 * env.buckets < 'h10000 ? 2 * env.buckets : env.buckets;
    env.sweep();
    require(env.backdoor != null && env.backdoor.available, "no backdoor into the resolver's tables is compiled in");
    if (env.backdoor == null || !env.backdoor.available) return;

    // Legal content around the planted entries
    for (int p = 0; p < 4; p++) env.write_path(env.random_path(p, 1, 0));
    env.bring_up('{0});
    env.commands.wait_settled();

    // GROUP slots out of range
    plant_entry(first + 0, SLOT_GROUP, 0, 13);
    plant_entry(first + 1, SLOT_GROUP, 2, 2);
    plant_entry(first + 2, SLOT_GROUP, env.buckets / 2, 12);
    plant_entry(first + 3, SLOT_GROUP, env.buckets, 0);
    plant_entry(first + 4, SLOT_GROUP, aligned_past, 12);
    plant_entry(first + 5, SLOT_GROUP, 'hFFF0, 4);
    plant_entry(first + 6, SLOT_GROUP, 0, 15);
    entries = '{first + 0, first + 1, first + 2, first + 3, first + 4, first + 5, first + 6};
    causes = '{CAUSE_BUCKET_INVALID, CAUSE_BUCKET_INVALID, CAUSE_BUCKET_INVALID, CAUSE_BUCKET_INVALID,
               CAUSE_BUCKET_INVALID, CAUSE_BUCKET_INVALID, CAUSE_BUCKET_INVALID};

    // Paths out of range, through a bucket and through a PATH slot
    plant_bucket(base, 1, env.paths);
    plant_entry(first + 7, SLOT_GROUP, base, 0);
    plant_bucket(base + 4, 1, 'hFFFF);
    plant_bucket(base + 5, 1, env.paths + 7);
    plant_bucket(base + 6, 1, 2 * env.paths - 1);
    plant_bucket(base + 7, 1, 'h8000);
    plant_entry(first + 8, SLOT_GROUP, base + 4, 2);
    plant_entry(first + 9, SLOT_PATH, env.paths, 0);
    plant_entry(first + 10, SLOT_PATH, 'hFFFF, 0);
    entries = {entries, first + 7, first + 8, first + 9, first + 10};
    causes = {causes, CAUSE_PATH_INVALID, CAUSE_PATH_INVALID, CAUSE_PATH_INVALID, CAUSE_PATH_INVALID};

    // Undefined slot type, in slot 0 and in the selected slot 1
    plant_entry(first + 11, SLOT_UNDEFINED, 1, 0);
    plant_control(first + 12, 1, 0, 0, 1);
    plant_slot(first + 12, 0, SLOT_PATH, 1, 0);
    plant_slot(first + 12, 1, SLOT_UNDEFINED, 'hFFFF, 15);
    entries = {entries, first + 11, first + 12};
    causes = {causes, CAUSE_NH_MISS, CAUSE_NH_MISS};

    // Planted legal entries, which must forward, so a plant that did not land shows
    plant_entry(first + 13, SLOT_PATH, 3, 0);
    plant_bucket(base + 8, 1, 2);
    plant_entry(first + 14, SLOT_GROUP, base + 8, 0);
    entries = {entries, first + 13, first + 14};
    causes = {causes, CAUSE_NONE, CAUSE_NONE};

    apply();
    require(missed_plants == 0, $sformatf("%0d planted words reached no RAM", missed_plants));
    env.clear_sticky();
    quiet_point();

    foreach (entries[i]) begin
      longint forwarded = env.scoreboard.forwarded;
      longint dropped = env.scoreboard.drop_causes[causes[i]];
      bit [31:0] sticky;
      for (int f = 0; f < 12; f++) env.send_frame(frame_to(entries[i]));
      quiet_point();
      require(exact(), $sformatf("next hop %0d: the model leaves a count open", entries[i]));
      if (causes[i] == CAUSE_NONE) begin
        require(env.scoreboard.forwarded - forwarded == 12,
                $sformatf("next hop %0d: %0d of 12 frames forwarded", entries[i], env.scoreboard.forwarded - forwarded));
      end else begin
        require(env.scoreboard.drop_causes[causes[i]] - dropped == 12,
                $sformatf("next hop %0d: the model drops %0d of 12 frames under cause %0d", entries[i],
                          env.scoreboard.drop_causes[causes[i]] - dropped, causes[i]));
        env.axi.read_ok(REG_STICKY, sticky);
        require(sticky == (32'h8000_0000 | causes[i]),
                $sformatf("next hop %0d: STICKY 0x%08h, cause %0d expected", entries[i], sticky, causes[i]));
      end
      env.clear_sticky();
    end
  endtask
endclass
