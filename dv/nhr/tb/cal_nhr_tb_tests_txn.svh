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

// FULL COMMAND FIFO
// Commands wait while the clear sweep runs, so 16 pushes fill the FIFO and the 17th must be refused
// with SLVERR and ERR_PUSH_FULL. Every later push is refused until the flag is cleared, also once
// the FIFO has room again, CMD3 keeps the last accepted command, and the transaction open after the
// FIFO's last command is poisoned.
// The first round queues a COMMIT last, so that transaction commits and the next one aborts; the
// second round, after a reset under traffic, queues only stages, so their own transaction aborts.
class cal_nhr_tb_push_full_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.generator.max_len = 600;
    env.commands.allow_full = 1;
  endfunction

  // The FIFO is full and nothing can leave it while the sweep runs
  task expect_full(string what);
    bit [31:0] status;
    env.axi.read_ok(REG_CMD_STATUS, status);
    require(status[16] && status[8] && status[4:0] == COMMAND_FIFO_DEPTH,
            $sformatf("%s: CMD_STATUS 0x%08h, the sweep should hold 16 commands", what, status));
  endtask

  task refused_push(bit [127:0] word, string what);
    int result;
    int unsigned cmd3;
    bit [31:0] value;
    void'(cal_nhr_ref_reg_known(REG_CMD3, cmd3));
    env.commands.push(word, result);
    require((result & REF_PUSH_SLVERR) != 0, $sformatf("%s: push accepted", what));
    env.axi.read_ok(REG_CMD3, value);
    require(value == cmd3, $sformatf("%s: CMD3 0x%08h after a refused push, last accepted 0x%08h", what, value, cmd3));
  endtask

  // The 17th push and the pushes behind it, then the flag cleared
  task overflow(string what);
    int unsigned open_txn = cal_nhr_ref_open_id();
    bit [31:0] value;
    expect_full(what);
    refused_push(env.commands.stage_word(30, SLOT_PATH, 1), {what, ", 17th push"});
    require(cal_nhr_ref_err_flags() == ERR_PUSH_FULL, $sformatf("%s: model ERR_FLAGS 0x%02h", what,
                                                                cal_nhr_ref_err_flags()));
    refused_push(env.commands.opcode_word(OPCODE_NOP), {what, ", NOP behind it"});
    refused_push(env.commands.opcode_word(OPCODE_COMMIT), {what, ", COMMIT behind it"});
    env.axi.read_ok(REG_ERR_FLAGS, value);
    require(value == ERR_PUSH_FULL, $sformatf("%s: ERR_FLAGS 0x%02h", what, value));
    expect_full({what, ", after the refusals"});
    require(cal_nhr_ref_open_id() == open_txn, $sformatf("%s: the model ended a transaction", what));
  endtask

  // Once the sweep has let commands leave, a push with room is still refused until the flag is cleared
  task refused_with_room(string what);
    bit [31:0] status;
    do env.axi.read_ok(REG_CMD_STATUS, status);
    while (status[8] || status[4:0] >= COMMAND_FIFO_DEPTH);
    refused_push(env.commands.opcode_word(OPCODE_NOP), {what, ", push with room before the clear"});
    env.commands.clear_errors(ERR_PUSH_FULL);
  endtask

  // The open transaction is poisoned: a stage is refused and COMMIT aborts
  task poisoned_open(string what);
    int result;
    bit [31:0] value;
    env.commands.wait_settled();
    env.axi.read_ok(REG_OPEN_STATUS, value);
    require(value[16], $sformatf("%s: OPEN_STATUS 0x%08h, not poisoned", what, value));
    env.commands.stage(31, SLOT_PATH, 2);
    env.commands.expect_errors(ERR_REFUSED_POISONED, {what, ", stage"});
    env.commands.commit(result);
    require((result & REF_PUSH_ABORTS) != 0, $sformatf("%s: model commits", what));
    env.axi.read_ok(REG_LAST_STATE, value);
    require(value[1:0] == STATE_ABORTED, $sformatf("%s: LAST_STATE %0d after COMMIT", what, value[1:0]));
  endtask

  virtual task body();
    int result;
    int unsigned txn;
    for (int nh = 20; nh < 40; nh++) env.generator.nh_pool.push_back(nh);
    env.send(400);

    // Round one: paths, an UP, stages and a COMMIT queued behind the sweep
    for (int p = 0; p < 4; p++) env.write_path(env.random_path(p, 1, 0));
    env.commands.up(0);
    for (int nh = 20; nh < 30; nh++) env.commands.stage(nh, SLOT_PATH, nh % 4);
    txn = cal_nhr_ref_open_id();
    env.commands.push(env.commands.opcode_word(OPCODE_COMMIT), result);
    overflow("round one");
    env.sweep();
    refused_with_room("round one");
    env.commands.finish(txn, result);
    poisoned_open("round one, transaction after the COMMIT");
    for (int nh = 30; nh < 40; nh++) env.commands.stage(nh, SLOT_PATH, nh % 4);
    env.commands.commit_retire();
    env.send(600);
    env.wait_sent();
    quiet_point();

    // Round two: a reset under traffic, then only stages queued behind the sweep
    env.send(2000);
    wait_accepted(env.scoreboard.frames_in + 200);
    env.reset(5, 1);
    for (int nh = 20; nh < 40; nh++) env.generator.nh_pool.push_back(nh);
    for (int p = 0; p < 4; p++) env.write_path(env.random_path(p, 1, 0));
    env.commands.up(0);
    for (int nh = 20; nh < 31; nh++) env.commands.stage(nh, SLOT_PATH, (nh + 1) % 4);
    overflow("round two");
    env.sweep();
    refused_with_room("round two");
    poisoned_open("round two, transaction of the queued stages");
    for (int nh = 20; nh < 40; nh += 2) env.commands.stage(nh, SLOT_PATH, (nh + 2) % 4);
    env.commands.commit_retire();
    env.wait_sent();
    quiet_point();
    require(env.scoreboard.drop_causes[CAUSE_NH_MISS] > 0 && env.scoreboard.forwarded > 500,
            $sformatf("%0d frames forwarded, %0d missed", env.scoreboard.forwarded,
                      env.scoreboard.drop_causes[CAUSE_NH_MISS]));
  endtask
endclass

// REFUSAL ORDER AT THE LIMIT
// With 256 entries staged, a new next hop past NH_ENTRIES flags ERR_STAGE_RANGE and an invalid slot
// ERR_STAGE_SLOT, not the limit; a restage with an invalid slot flags ERR_STAGE_SLOT; a valid restage
// is taken, and only then does a new entry flag the limit. Traffic reads the entries throughout,
// and a full transaction commits at the end.
class cal_nhr_tb_limit_order_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.rate_gbps = 200.0;
  endfunction

  task fill(int first, int offset);
    for (int nh = first; nh < first + TRANSACTION_LIMIT; nh++) env.commands.stage(nh, SLOT_PATH, (nh + offset) % 16);
  endtask

  task refused_at_limit(bit [127:0] word, int unsigned flags, string what);
    int result;
    bit [31:0] value;
    fill(0, 1);
    env.commands.push(word, result);
    env.commands.push(env.commands.stage_word(3, SLOT_PATH, 4), result);
    env.commands.expect_errors(flags, what);
    env.commands.commit(result);
    require((result & REF_PUSH_ABORTS) != 0, $sformatf("%s: model commits", what));
    env.axi.read_ok(REG_LAST_STATE, value);
    require(value[1:0] == STATE_ABORTED, $sformatf("%s: LAST_STATE %0d", what, value[1:0]));
  endtask

  virtual task body();
    int result;
    bit [31:0] value;
    env.sweep();
    env.build_tables(16, 0, 0, 8);
    for (int nh = 0; nh < 300; nh++) env.generator.nh_pool.push_back(nh);
    env.send(4000);

    refused_at_limit(env.commands.stage_word(env.nh_entries, SLOT_PATH, 1), ERR_STAGE_RANGE | ERR_REFUSED_POISONED,
                     "new next hop at NH_ENTRIES");
    refused_at_limit(env.commands.stage_word(TRANSACTION_LIMIT, SLOT_UNDEFINED, 1),
                     ERR_STAGE_SLOT | ERR_REFUSED_POISONED, "new entry with slot type 3");
    refused_at_limit(env.commands.stage_word(TRANSACTION_LIMIT + 1, SLOT_GROUP, 4, 3),
                     ERR_STAGE_SLOT | ERR_REFUSED_POISONED, "new entry with a misaligned group");
    refused_at_limit(env.commands.stage_word(7, SLOT_PATH, env.paths), ERR_STAGE_SLOT | ERR_REFUSED_POISONED,
                     "restage with a path at PATHS");

    // A valid restage is taken at the limit, a new entry is not
    fill(0, 2);
    env.commands.stage(9, SLOT_DROP, 0);
    env.commands.expect_errors(0, "restage at the limit");
    env.commands.stage(TRANSACTION_LIMIT + 2, SLOT_PATH, 0);
    env.commands.stage(10, SLOT_PATH, 0);
    env.commands.expect_errors(ERR_STAGE_LIMIT | ERR_REFUSED_POISONED, "new entry past the limit");
    env.axi.read_ok(REG_OPEN_STATUS, value);
    require(value[8:0] == TRANSACTION_LIMIT && value[16], $sformatf("OPEN_STATUS 0x%08h", value));
    env.commands.abort(result);

    fill(TRANSACTION_LIMIT - 100, 3);
    env.commands.commit_retire();
    env.wait_sent();
    env.generator.nh_pool.delete();
    for (int nh = TRANSACTION_LIMIT - 100; nh < 2 * TRANSACTION_LIMIT - 100; nh++) env.generator.nh_pool.push_back(nh);
    env.send(800);
    env.wait_sent();
    quiet_point();
    require(env.scoreboard.forwarded >= 800, $sformatf("only %0d frames reached the committed entries",
                                                       env.scoreboard.forwarded));
  endtask
endclass

// TABLES AT THEIR EDGES
// A group of 2^12 buckets that fills the bucket table, one of a single bucket at its last entry, the
// last next hop, the last path, the widest destination and adjacency, protection group 1023 as a
// primary and a DROP slot with every index bit set. Bucket writes end exactly at BUCKETS. Traffic
// flows through all of them while group 1023 goes down and up.
class cal_nhr_tb_corner_sizes_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.generator.max_len = 300;
  endfunction

  virtual task body();
    int last_nh = env.nh_entries - 1;
    int last_path = env.paths - 1;
    int last_bucket = env.buckets - 1;
    int k_max = 12;
    int wide = 1 << k_max;
    cal_nhr_tb_path entry;
    env.sweep();

    // Paths at both ends, with the last group and the widest fields
    entry = env.random_path(last_path, 1, 100);
    entry.primary_group = PROT_GROUPS - 1;
    entry.primary_dest = 12'hFFF;
    entry.primary_adj = 16'hFFFF;
    entry.backup_group = 0;
    env.write_path(entry);
    entry = env.random_path(0, 1, 0);
    entry.primary_dest = 0;
    entry.primary_adj = 0;
    env.write_path(entry);
    entry = env.random_path(1, 1, 100);
    entry.primary_group = 1;
    entry.backup_group = PROT_GROUPS - 1;
    entry.backup_dest = 12'hFFF;
    entry.backup_adj = 16'hFFFF;
    env.write_path(entry);
    env.bring_up('{0, 1, PROT_GROUPS - 1});

    // Every bucket in one group, a few invalid, the last four written by one command
    for (int first = env.buckets - wide; first < env.buckets; first += 4) begin
      int targets[$];
      bit valid[$];
      for (int i = 0; i < 4; i++) begin
        targets.push_back((first + i) % 3 == 0 ? last_path : (first + i) % 3 == 1 ? 0 : 1);
        valid.push_back((first + i) % 97 != 5);
      end
      env.commands.buckets(first, targets, valid);
    end
    env.commands.buckets(last_bucket, '{last_path}, '{1});
    env.commands.expect_errors(0, "bucket writes up to BUCKETS");

    env.commands.stage(last_nh, SLOT_GROUP, env.buckets - wide, k_max);
    env.commands.stage(0, SLOT_GROUP, last_bucket, 0);
    env.commands.stage(last_nh - 1, SLOT_PATH, last_path);
    env.commands.stage(1, SLOT_DROP, 16'hFFFF, 15);
    env.commands.expect_errors(0, "stages at the edges");
    env.commands.commit_retire();
    env.generator.nh_pool = '{last_nh, last_nh, last_nh, 0, last_nh - 1, 1};
    env.send(3000);
    wait_accepted(800);

    // The last group fails, the backups take over, then the group comes back
    env.prot.fire('{PROT_GROUPS - 1, -1, -1, PROT_GROUPS - 1});
    wait_accepted(1600);
    env.commands.clear_flags(PROT_WINDOWS - 1, 32'h8000_0000);
    env.commands.up(PROT_GROUPS - 1);
    wait_accepted(2200);
    env.commands.down(1);
    env.wait_sent();
    quiet_point();
    require(env.scoreboard.backups > 0, "no frame took a backup");
    require(env.scoreboard.drop_causes[CAUSE_BUCKET_INVALID] > 0, "no frame met an invalid bucket of the wide group");
    require(env.scoreboard.drop_causes[CAUSE_NH_MISS] > 0, "no frame met the DROP slot");
  endtask
endclass
