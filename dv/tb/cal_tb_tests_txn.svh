// TRANSACTION TESTS

// Traffic on chosen labels, command pushes timed to the cycle, and register polls. Every frame is
// judged by the model against its number and the boundary read from LAST_BOUNDARY.
class cal_tb_txn_test extends cal_tb_test;
  localparam int UPDATE_RATE_TARGET = 10_000_000;
  localparam int COMMIT_LATENCY_TARGET = 64;
  localparam int LINE_OVERHEAD = 20;  // preamble and gap per frame in the specification's figures

  // ERR_FLAGS bits the package leaves out
  localparam int unsigned ERR_STAGE_OUT_OF_BLOCK = 32'h04;
  localparam int unsigned ERR_STAGE_LIMIT = 32'h08;
  localparam int unsigned ERR_REFUSED_POISONED = 32'h10;

  // Traffic, paced here by the specification's byte count while the driver fills the bus as fast
  // as frames come, so short frames arrive in bursts of two starts a beat
  int unsigned traffic_labels[$];
  int min_len = 64;
  int max_len = 128;
  real pace;                  // bytes a cycle, frame plus LINE_OVERHEAD
  int burst_frames = 4;
  int shortest_percent = 50;  // frames of exactly min_len
  bit keep_sent;
  bit traffic_on;
  cal_tb_frame sent[$];
  event burst_released;       // two or more frames handed to the driver at once

  // Labels handed out so far, so sets stay disjoint
  bit taken[int unsigned];
  int unsigned block_low;
  int unsigned block_high;

  // Command words as last written, for pushes that skip unchanged words
  bit [31:0] written[3];
  bit written_known[3];

  int unsigned boundaries[$];

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.gap_percent = 0;
    env.driver.idle_percent = 0;
    env.driver.rate_gbps = 0.0;
    env.generator.mac_error_percent = 0;
    pace = 400.0 / 8.0 * CLOCK_NS;
  endfunction

  // TRAFFIC

  function void set_traffic(int unsigned labels[$]);
    traffic_labels = labels;
    env.generator.pool = labels;
  endfunction

  virtual function cal_tb_frame traffic_frame();
    int len = $urandom_range(99) < shortest_percent ? min_len : $urandom_range(max_len, min_len);
    return env.generator.make(KIND_FORWARD, len);
  endfunction

  // Credit saved up for one to burst_frames frames is spent at once
  task feed();
    cal_tb_frame frame;
    real budget = 0.0;
    real want = 0.0;
    real cap = real'((burst_frames + 2) * (max_len + LINE_OVERHEAD));
    while (traffic_on) begin
      budget += pace;
      if (budget > cap) budget = cap;
      if (budget >= want) begin
        int released = 0;
        while (traffic_on && env.driver.pending.size() < burst_frames && budget > 0.0) begin
          frame = traffic_frame();
          budget -= real'(frame.data.size() + LINE_OVERHEAD);
          env.driver.pending.push_back(frame);
          if (keep_sent) sent.push_back(frame);
          released++;
        end
        if (released > 1) ->burst_released;
        want = real'($urandom_range(burst_frames, 1) * (min_len + LINE_OVERHEAD));
      end
      @(env.ctl.cb);
    end
  endtask

  task start_traffic();
    traffic_on = 1;
    fork
      feed();
    join_none
  endtask

  task stop_traffic();
    traffic_on = 0;
    env.wait_sent();
  endtask

  // Reset empties the generator's pool, so it is handed back
  task reset_dut(int cycles, bit tail);
    env.reset(cycles, tail);
    env.generator.pool = traffic_labels;
    written_known = '{default: 0};
  endtask

  // LABELS

  function void set_block(int unsigned base);
    block_low = base < 16 ? 16 : base;
    block_high = base + env.ilm_entries - 1;
    if (block_high > 32'hFFFFF) block_high = 32'hFFFFF;
  endfunction

  // Distinct labels of [low, high] that no earlier call handed out
  function void pick_labels(int count, ref int unsigned labels[$], input int unsigned low,
                            input int unsigned high);
    int unsigned label;
    for (int i = 0; i < count; i++) begin
      do label = $urandom_range(high, low);
      while (taken.exists(label));
      taken[label] = 1;
      labels.push_back(label);
    end
  endfunction

  function void pick_in_block(int count, ref int unsigned labels[$]);
    pick_labels(count, labels, block_low, block_high);
  endfunction

  // REGISTERS

  task read_reg(bit [11:0] addr, output bit [31:0] value);
    env.axi.read_ok(addr, value);
  endtask

  // Command FIFO empty and the last transaction no longer COMMITTED
  task wait_quiet(int margin = 8);
    bit [31:0] status;
    bit [31:0] state;
    int waited = 0;
    forever begin
      read_reg(REG_CMD_STATUS, status);
      read_reg(REG_LAST_STATE, state);
      if (status[4:0] == 0 && state[1:0] != STATE_COMMITTED) break;
      wait_cycles(4);
      waited += 12;
      if (waited > env.commands.end_timeout) begin
        env.scoreboard.fail($sformatf("commands do not drain (CMD_STATUS 0x%08h, LAST_STATE %0d)", status,
                                      state[1:0]));
        return;
      end
    end
    wait_cycles(margin);
  endtask

  // COMMANDS

  task stage_labels(int unsigned labels[$], int unsigned marker);
    int result;
    foreach (labels[i]) env.commands.stage(env.random_entry(labels[i], all_ops, {marker[7:0], 8'(i)}), result);
  endtask

  // A STAGE that the model must refuse, with the flag it must set
  task stage_refused(int unsigned label, int unsigned flag, bit poisons);
    int result;
    env.commands.stage(env.random_entry(label, all_ops, 16'hBAD0), result);
    if ((result & ERR_ALL) != flag)
      env.scoreboard.fail($sformatf("model sets flags 0x%02h for the STAGE of %0d, test expects 0x%02h",
                                    result & ERR_ALL, label, flag));
    if (((result & REF_PUSH_POISONS) != 0) != poisons)
      env.scoreboard.fail($sformatf("model %s the transaction at the STAGE of %0d", poisons ? "does not poison"
                                    : "poisons", label));
  endtask

  task commit_push(output int unsigned txn, output int result);
    txn = cal_ref_open_id();
    env.commands.push(env.commands.opcode_word(OPCODE_COMMIT), result);
  endtask

  task abort_push(output int unsigned txn, output int result);
    txn = cal_ref_open_id();
    env.commands.push(env.commands.opcode_word(OPCODE_ABORT), result);
  endtask

  // Wait for the end of a transaction and hand its boundary to the model
  task finish(int unsigned txn, int result);
    env.commands.finish(txn, result);
    if ((result & REF_PUSH_COMMITS) != 0) begin
      boundaries.push_back(env.commands.last_boundary);
      if (env.scoreboard.verbose)
        $display("[%0d] transaction %0d boundary %0d", env.cycle, txn, env.commands.last_boundary);
    end
  endtask

  task commit_wait();
    int unsigned txn;
    int result;
    commit_push(txn, result);
    finish(txn, result);
  endtask

  task expect_abort(int unsigned txn, int result);
    if ((result & REF_PUSH_ABORTS) == 0)
      env.scoreboard.fail($sformatf("model does not abort transaction %0d", txn));
    finish(txn, result);
  endtask

  // Write whose handshake cycle is returned, for measurements
  task write_timed(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp, output longint accepted);
    bit address_done = 0;
    bit data_done = 0;
    int waited = 0;

    // Start from a clocking event, or a call made in the cycle of an edge can see that edge's ready
    @(env.axi.vif.master_cb);
    env.axi.vif.master_cb.awvalid <= 1'b1;
    env.axi.vif.master_cb.awaddr <= addr;
    env.axi.vif.master_cb.wvalid <= 1'b1;
    env.axi.vif.master_cb.wdata <= data;
    env.axi.vif.master_cb.wstrb <= 4'hF;
    while (!(address_done && data_done)) begin
      @(env.axi.vif.master_cb);
      if (!address_done && env.axi.vif.master_cb.awready) begin
        address_done = 1;
        env.axi.vif.master_cb.awvalid <= 1'b0;
      end
      if (!data_done && env.axi.vif.master_cb.wready) begin
        data_done = 1;
        env.axi.vif.master_cb.wvalid <= 1'b0;
      end
      if (++waited > env.axi.timeout) env.axi.hang($sformatf("write of 0x%03h", addr));
    end
    accepted = env.cycle;
    env.axi.vif.master_cb.bready <= 1'b1;
    waited = 0;
    do begin
      @(env.axi.vif.master_cb);
      if (++waited > env.axi.timeout) env.axi.hang($sformatf("write response of 0x%03h", addr));
    end while (!env.axi.vif.master_cb.bvalid);
    resp = env.axi.vif.master_cb.bresp;
    env.axi.vif.master_cb.bready <= 1'b0;
    env.axi.writes++;
  endtask

  // Push whose CMD3 write starts no earlier than the given cycle. CMD0 to CMD2 are written first,
  // and only those that differ from the last value written when lean is set.
  task push_at(bit [127:0] command, longint target, bit lean, output int result, output longint accepted);
    bit [1:0] resp;
    if (!lean) written_known = '{default: 0};
    preload(command);
    env.axi.lock.get();
    while (env.cycle < target) @(env.ctl.cb);
    result = cal_ref_push(command[31:0], command[63:32], command[95:64], command[127:96], 0);
    write_timed(REG_CMD3, command[127:96], resp, accepted);
    env.axi.lock.put();
    if ((resp == RESP_SLVERR) != ((result & REF_PUSH_SLVERR) != 0))
      env.scoreboard.fail($sformatf("CMD3 push of opcode %0d answered %0d", command[127:124], resp));
    env.commands.pushes++;
  endtask

  // CMD0 to CMD2 written ahead of a push
  task preload(bit [127:0] command);
    bit [1:0] resp;
    env.axi.lock.get();
    for (int w = 0; w < 3; w++) begin
      if (written_known[w] && written[w] == command[32*w+:32]) continue;
      env.axi.write_raw(12'(REG_CMD0 + 4 * w), command[32*w+:32], 4'hF, resp);
      if (resp != RESP_OKAY) env.scoreboard.fail($sformatf("CMD%0d write refused", w));
      written[w] = command[32*w+:32];
      written_known[w] = 1;
    end
    env.axi.lock.put();
  endtask

  // FRAMES AROUND A BOUNDARY

  // The driver fills the bus without gaps, so each start segment follows from the one before
  function void infer_segments(ref int segment_of[int unsigned]);
    longint end_cycle = -1;
    int end_segment = 0;
    int segment;
    int last;
    foreach (sent[i]) begin
      if (!sent[i].started) break;
      segment = sent[i].start_cycle == end_cycle ? end_segment + 1 : 0;
      if (segment >= SEGMENTS) env.scoreboard.fail($sformatf("start segment of %s not known", sent[i].describe()));
      last = segment + (sent[i].data.size() + SEGMENT_BYTES - 1) / SEGMENT_BYTES - 1;
      segment_of[sent[i].id] = segment;
      end_cycle = sent[i].start_cycle + last / SEGMENTS;
      end_segment = last % SEGMENTS;
    end
  endfunction

  // Frames that start in one beat at segments 0 to 2 have their headers whole in that beat, so
  // they are bound in one cycle and no boundary may fall between them
  task check_pairs(output int before_pair, output int after_pair, output int apart);
    cal_tb_frame by_seq[int unsigned];
    int segment_of[int unsigned];
    int unsigned boundary;
    before_pair = 0;
    after_pair = 0;
    apart = 0;
    infer_segments(segment_of);
    foreach (sent[i]) if (sent[i].admitted) by_seq[sent[i].seq] = sent[i];
    foreach (boundaries[i]) begin
      boundary = boundaries[i];
      if (!by_seq.exists(boundary) || !by_seq.exists(boundary - 1)) continue;
      if (same_beat(by_seq[boundary-1], by_seq[boundary], segment_of)) begin
        env.scoreboard.fail($sformatf("boundary %0d splits the frames of one beat: %s and %s", boundary,
                                      by_seq[boundary-1].describe(), by_seq[boundary].describe()));
        continue;
      end
      apart++;
      if (by_seq.exists(boundary + 1) && same_beat(by_seq[boundary], by_seq[boundary+1], segment_of))
        before_pair++;
      if (by_seq.exists(boundary - 2) && same_beat(by_seq[boundary-2], by_seq[boundary-1], segment_of))
        after_pair++;
    end
  endtask

  function bit same_beat(cal_tb_frame first, cal_tb_frame second, ref int segment_of[int unsigned]);
    return first.start_cycle == second.start_cycle && segment_of.exists(first.id) && segment_of.exists(second.id)
        && segment_of[first.id] <= 2 && segment_of[second.id] <= 2;
  endfunction
endclass

// COMMIT BOUNDARY AT EVERY CYCLE ALIGNMENT
// Short frames at 400 Gb/s in bursts, so that many beats carry two starts. Half the
// commits are written with the FIFO empty and the last transaction retired, at a CMD3 cycle swept over
// the offsets, so the tag flips in every alignment to the traffic and to the write-slot period. The
// other half sit behind their own stages and extra entries, so they land while keys wait behind
// write slots. Each commit is followed at once by the next transaction's stages of the same entries.
class cal_tb_txn_sweep_test extends cal_tb_txn_test;
  int rounds = 64;
  int offsets = 32;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    keep_sent = 1;
    min_len = 64;
    max_len = 96;
  endfunction

  virtual task body();
    int unsigned labels[$];
    int unsigned extra[$];
    int unsigned txn;
    int result;
    int offset;
    longint target;
    longint accepted;
    int before_pair;
    int after_pair;
    int apart;
    int value;
    if ($value$plusargs("rounds=%d", value)) rounds = value;
    set_block(0);
    env.wait_sweep();

    // Two neighbours in one control word and four labels elsewhere
    labels.push_back(32 + 8 * $urandom_range(env.ilm_entries / 8 - 8));
    labels.push_back(labels[0] + 1);
    taken[labels[0]] = 1;
    taken[labels[1]] = 1;
    pick_in_block(4, labels);
    pick_in_block(24, extra);
    stage_labels(labels, 1);
    commit_wait();
    set_traffic(labels);
    start_traffic();
    wait_cycles(300);

    stage_labels(labels, 2);
    for (int r = 0; r < rounds; r++) begin
      if (r % 2 == 0) begin
        offset = (r / 2) % offsets;
        wait_quiet();
        target = env.cycle + 8;
        while (target % offsets != offset) target++;
        txn = cal_ref_open_id();
        push_at(env.commands.opcode_word(OPCODE_COMMIT), target, 0, result, accepted);
      end else begin
        stage_labels(extra, r + 2);
        commit_push(txn, result);
      end
      if (r + 1 < rounds) stage_labels(labels, r + 3);
      finish(txn, result);
    end

    wait_cycles(300);
    stop_traffic();
    check_pairs(before_pair, after_pair, apart);
    $display("%s: %0d boundaries, %0d just before a beat with two starts, %0d just after one, %0d checked apart",
             env.test_name, boundaries.size(), before_pair, after_pair, apart);
    if (before_pair == 0 || after_pair == 0)
      env.scoreboard.fail("no boundary fell next to a beat with two starts");
    env.commands.check_status();
  endtask
endclass

// COMMIT BOUNDARY UNDER FULL-RATE BINDING
// Short frames fill every segment, so nearly every beat carries two starts and frames are bound in
// every cycle, the cycle of the tag flip included. Each round stages new SWAP content (a new swap
// label and next hop) on the traffic labels with the bus idle, starts a burst, and writes the COMMIT
// at a CMD3 cycle that moves by one cycle a round against the burst. A frame on the wrong side of
// LAST_BOUNDARY leaves with the other transaction's next hop and label, which the scoreboard sees.
class cal_tb_txn_boundary_exact_test extends cal_tb_txn_test;
  int rounds = 96;
  int offsets = 48;
  int lead = 32;              // cycles of traffic before the earliest CMD3 cycle
  int tail = 96;              // cycles of traffic after the CMD3 write
  int bind_margin = 16;       // start of a frame to its binding, loosely above the stage latencies
  bit burst_on;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    keep_sent = 1;
    min_len = 33;
    max_len = 96;
  endfunction

  // Two-segment frames give two starts a beat, three-segment ones move the starts to segments 1 and 3
  virtual function cal_tb_frame traffic_frame();
    int roll = $urandom_range(99);
    int len = roll < 50 ? 64 : roll < 75 ? $urandom_range(63, 33) : $urandom_range(96, 65);
    return env.generator.make(KIND_FORWARD, len);
  endfunction

  // The driver never runs dry while the burst lasts
  task fill();
    cal_tb_frame frame;
    while (burst_on) begin
      while (env.driver.pending.size() < 6) begin
        frame = traffic_frame();
        env.driver.pending.push_back(frame);
        sent.push_back(frame);
      end
      @(env.ctl.cb);
    end
  endtask

  task stage_swaps(int unsigned labels[$], int unsigned marker);
    int result;
    foreach (labels[i]) env.commands.stage(env.random_entry(labels[i], swap_ops, {marker[7:0], 8'(i)}), result);
  endtask

  virtual task body();
    int unsigned labels[$];
    longint accepted[$];
    int unsigned txn;
    int result;
    longint burst_start;
    longint target;
    longint when;
    int value;
    if ($value$plusargs("rounds=%d", value)) rounds = value;
    set_block(0);
    env.wait_sweep();

    // Two neighbours in one control word and four labels elsewhere
    labels.push_back(32 + 8 * $urandom_range(env.ilm_entries / 8 - 8));
    labels.push_back(labels[0] + 1);
    taken[labels[0]] = 1;
    taken[labels[1]] = 1;
    pick_in_block(4, labels);
    stage_swaps(labels, 1);
    commit_wait();
    set_traffic(labels);

    for (int r = 0; r < rounds; r++) begin
      // New content lands while the bus is idle, so the COMMIT waits for no write
      stage_swaps(labels, r + 2);
      wait_quiet(32);

      burst_start = env.cycle;
      burst_on = 1;
      fork
        fill();
      join_none
      target = burst_start + lead + r % offsets;
      txn = cal_ref_open_id();
      push_at(env.commands.opcode_word(OPCODE_COMMIT), target, 0, result, when);
      accepted.push_back(when);
      finish(txn, result);
      while (env.cycle < when + tail) @(env.ctl.cb);
      burst_on = 0;
      env.wait_sent();
    end

    wait_cycles(200);
    check_rounds(accepted);
    env.commands.check_status();
  endtask

  // Every boundary lies between busy beats near its CMD3 write, and no beat's pair is split
  task check_rounds(longint accepted[$]);
    cal_tb_frame by_seq[int unsigned];
    int starts_at[longint];
    int before_pair;
    int after_pair;
    int apart;
    int busy = 0;
    int between_pairs = 0;
    int lag_seen[int];
    cal_tb_frame last;
    cal_tb_frame first;
    int lag;

    check_pairs(before_pair, after_pair, apart);
    foreach (sent[i]) begin
      if (!sent[i].started) continue;
      if (sent[i].admitted) by_seq[sent[i].seq] = sent[i];
      if (!starts_at.exists(sent[i].start_cycle)) starts_at[sent[i].start_cycle] = 0;
      starts_at[sent[i].start_cycle]++;
    end
    if (boundaries.size() != accepted.size() + 1)
      env.scoreboard.fail($sformatf("%0d boundaries for %0d swept commits", boundaries.size(), accepted.size()));

    // The first boundary belongs to the set-up commit
    foreach (accepted[r]) begin
      int unsigned boundary = boundaries[r+1];
      bit gap = 0;
      if (!by_seq.exists(boundary) || !by_seq.exists(boundary - 1)) begin
        env.scoreboard.fail($sformatf("round %0d: boundary %0d has no admitted frame on both sides", r, boundary));
        continue;
      end
      last = by_seq[boundary-1];
      first = by_seq[boundary];

      // The flip follows the write, and the boundary is latched within 64 cycles of the head
      if (first.start_cycle + bind_margin < accepted[r] || last.start_cycle > accepted[r] + 64 + bind_margin)
        env.scoreboard.fail($sformatf("round %0d: CMD3 accepted in cycle %0d, boundary %0d between frames started in cycles %0d and %0d",
                                      r, accepted[r], boundary, last.start_cycle, first.start_cycle));

      // Frames were bound in every cycle around the flip
      for (longint c = last.start_cycle - 8; c <= first.start_cycle + 8; c++) if (!starts_at.exists(c)) gap = 1;
      if (gap)
        env.scoreboard.fail($sformatf("round %0d: a beat without a start next to boundary %0d", r, boundary));
      else busy++;
      if (by_seq.exists(boundary - 2) && by_seq.exists(boundary + 1)
          && starts_at[last.start_cycle] == 2 && starts_at[first.start_cycle] == 2
          && first.start_cycle == last.start_cycle + 1)
        between_pairs++;
      lag = int'(first.start_cycle - accepted[r]);
      lag_seen[lag] = 1;
    end

    $display("%s: %0d swept commits, %0d with a start in every beat around the boundary, %0d between two beats with two starts, %0d just before a beat with two starts, %0d just after one, %0d distinct CMD3-to-boundary-frame lags",
             env.test_name, accepted.size(), busy, between_pairs, before_pair, after_pair, lag_seen.size());
    if (before_pair == 0 || after_pair == 0 || between_pairs == 0)
      env.scoreboard.fail("no boundary fell next to a beat with two starts");
  endtask
endclass

// STAGING WRITES MEETING LOOKUPS
// All traffic goes to the eight entries of one control word. Staging writes hit the entries being read
// and their neighbours, entries are staged twice in one transaction, some rounds abort, and one entry
// is never staged, so its nibble must stay empty through every write of the word.
class cal_tb_txn_same_word_test extends cal_tb_txn_test;
  int rounds = 30;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 160;
  endfunction

  virtual task body();
    int unsigned word_labels[$];
    int unsigned live[$];
    int unsigned picks[$];
    int unsigned txn;
    int result;
    int count;
    int unsigned first;
    env.wait_sweep();
    first = 8 * $urandom_range(env.ilm_entries / 8 - 1, 2);
    for (int i = 0; i < 8; i++) word_labels.push_back(first + i);
    live = '{word_labels[0], word_labels[1], word_labels[2], word_labels[3], word_labels[5], word_labels[6]};
    stage_labels(live, 1);
    commit_wait();
    set_traffic(word_labels);
    start_traffic();
    wait_cycles(200);

    // Entry 4 is never staged and entry 7 first appears in a later round
    live.push_back(word_labels[7]);
    for (int r = 0; r < rounds; r++) begin
      picks.delete();
      count = $urandom_range(10, 1);
      for (int i = 0; i < count; i++) picks.push_back(live[$urandom_range(r < 4 ? 5 : 6)]);
      stage_labels(picks, r + 2);
      wait_cycles($urandom_range(200));
      if (r % 5 == 4) begin
        abort_push(txn, result);
        expect_abort(txn, result);
      end else begin
        commit_push(txn, result);
        finish(txn, result);
        if ($urandom_range(1) == 0) env.commands.wait_retired(txn);
      end
    end

    wait_cycles(300);
    stop_traffic();
    env.commands.check_status();
  endtask
endclass

// POISON AND ABORT OF A 257-ENTRY TRANSACTION
// 256 distinct entries are staged under traffic, one of them twice, and the 257th is refused. The
// COMMIT aborts and nothing becomes visible; the next transaction, pushed at once, commits. The same
// is then done with an ABORT command.
class cal_tb_txn_limit_test extends cal_tb_txn_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 300;
  endfunction

  task stage_full(int unsigned pool[$], int unsigned others[$], int unsigned marker);
    stage_labels(pool, marker);
    stage_labels(others, marker + 1);
    stage_labels('{pool[0]}, marker + 2);
    env.commands.check_status();
  endtask

  virtual task body();
    int unsigned pool[$];
    int unsigned others[$];
    int unsigned spare[$];
    int unsigned txn;
    int result;
    set_block(0);
    env.wait_sweep();
    pick_in_block(32, pool);
    pick_in_block(TRANSACTION_LIMIT - 32, others);
    pick_in_block(2, spare);
    stage_labels(pool, 1);
    commit_wait();
    set_traffic({pool, others[0:7], spare});
    start_traffic();
    wait_cycles(200);

    for (int round = 0; round < 2; round++) begin
      stage_full(pool, others, 16 * round + 2);
      stage_refused(spare[round], ERR_STAGE_LIMIT, 1);
      stage_refused(pool[1], ERR_REFUSED_POISONED, 0);
      env.commands.check_status();
      wait_cycles(400);
      if (round == 0) commit_push(txn, result);
      else abort_push(txn, result);

      // The next transaction is pushed before the abort is seen
      stage_labels(pool[0:15], 16 * round + 5);
      expect_abort(txn, result);
      commit_wait();
      env.commands.check_status();
      env.commands.clear_errors(ERR_ALL);
      wait_cycles(200);
    end

    stop_traffic();
    env.commands.check_status();
  endtask
endclass

// EVERY REFUSED STAGE POISONS
// Reserved label, below and above the block, outside the block that the transaction's own BLOCK
// sets, and reserved and outside together. Each COMMIT aborts with nothing visible, and a clean
// transaction on the same labels follows. ABORT of staged and of empty transactions, and the COMMIT
// of an empty one, close the test.
class cal_tb_txn_refusal_test extends cal_tb_txn_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 200;
  endfunction

  task poisoned_round(int unsigned pool[$], int unsigned label, int unsigned flag, int unsigned marker,
                      int unsigned block = 0, bit with_block = 0);
    int unsigned txn;
    int result;
    if (with_block) env.commands.block(block, result);
    stage_labels(pool[0:3], marker);
    stage_refused(label, flag, 1);
    stage_labels(pool[4:5], marker + 1);
    env.commands.check_status();
    wait_cycles(200);
    commit_push(txn, result);
    expect_abort(txn, result);
    env.commands.check_status();
    env.commands.clear_errors(ERR_ALL);
    stage_labels(pool[0:5], marker + 2);
    commit_wait();
  endtask

  virtual task body();
    int unsigned first_block[$];
    int unsigned pool[$];
    int unsigned other_block[$];
    int unsigned txn;
    int result;
    int unsigned base = 1000;
    int unsigned moved = base + env.ilm_entries / 2;

    // Block at 0, where a reserved label is inside the block
    set_block(0);
    env.wait_sweep();
    pick_labels(16, first_block, 16, base - 1);
    stage_labels(first_block, 1);
    commit_wait();
    set_traffic(first_block);
    start_traffic();
    wait_cycles(200);
    poisoned_round(first_block, $urandom_range(15), ERR_STAGE_RESERVED, 16'h10);

    // Block at 1000, where a reserved label is also outside and the flag is still RESERVED
    set_block(base);
    pick_in_block(16, pool);
    env.commands.block(base, result);
    stage_labels(pool, 16'h18);
    commit_wait();
    set_traffic({first_block, pool});
    poisoned_round(pool, base - 1 - $urandom_range(base - 17), ERR_STAGE_OUT_OF_BLOCK, 16'h20);
    poisoned_round(pool, base + env.ilm_entries + $urandom_range(1000), ERR_STAGE_OUT_OF_BLOCK, 16'h30);
    poisoned_round(pool, $urandom_range(15), ERR_STAGE_RESERVED, 16'h40);

    // The transaction's own BLOCK decides: a label of the old block below the new base is outside.
    // The abort drops the BLOCK, so the base stays.
    pick_labels(1, other_block, base, moved - 1);
    pick_labels(4, other_block, base + env.ilm_entries, moved + env.ilm_entries - 1);
    env.commands.block(moved, result);
    stage_labels(other_block[1:4], 16'h50);
    stage_refused(other_block[0], ERR_STAGE_OUT_OF_BLOCK, 1);
    commit_push(txn, result);
    expect_abort(txn, result);
    env.commands.check_status();
    env.commands.clear_errors(ERR_ALL);

    // ABORT of a staged transaction, of an empty one, and COMMIT of an empty one
    stage_labels(pool, 16'h60);
    wait_cycles(300);
    abort_push(txn, result);
    expect_abort(txn, result);
    abort_push(txn, result);
    expect_abort(txn, result);
    commit_wait();
    stage_labels(pool, 16'h70);
    commit_wait();

    wait_cycles(300);
    stop_traffic();
    env.commands.check_status();
  endtask
endclass

// FIRST TRANSACTION AFTER RESET
// Traffic runs on labels that reset emptied. The first transaction stages them and they must stay
// misses until its boundary; after another reset the first transaction is poisoned and aborted, then
// an empty ABORT comes first, then a BLOCK.
class cal_tb_txn_first_test extends cal_tb_txn_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 400;
  endfunction

  virtual task body();
    int unsigned labels[$];
    int unsigned txn;
    int result;
    set_block(0);
    pick_in_block(12, labels);
    set_traffic(labels);
    start_traffic();
    for (int round = 0; round < 4; round++) begin
      if (round > 0) begin
        wait_cycles($urandom_range(300, 100));
        reset_dut($urandom_range(12, 2), 1);
      end
      env.wait_sweep();
      wait_cycles(100);
      case (round)
        1: begin
          stage_labels(labels, 16'h100);
          stage_refused($urandom_range(15), ERR_STAGE_RESERVED, 1);
          wait_cycles(200);
          commit_push(txn, result);
          expect_abort(txn, result);
          env.commands.clear_errors(ERR_ALL);
        end
        2: begin
          abort_push(txn, result);
          expect_abort(txn, result);
        end
        3: env.commands.block(0, result);
        default: ;
      endcase
      stage_labels(labels, 16'h200 + round);
      wait_cycles(300);
      commit_wait();
      wait_cycles(300);
      env.commands.check_status();
    end
    stop_traffic();
  endtask
endclass

// BLOCK CHANGE FOLLOWED AT ONCE BY A TRANSACTION
// The block moves by half its size and back. Each BLOCK transaction is followed, before its end is
// seen, by a transaction that stages with the new base and commits. Traffic covers labels of the old
// block only, of both, and of the new block only.
class cal_tb_txn_block_test extends cal_tb_txn_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 200;
  endfunction

  virtual task body();
    int unsigned low[$];
    int unsigned shared[$];
    int unsigned high[$];
    int unsigned staged[$];
    int unsigned bases[2];
    int unsigned txn;
    int result;
    bases[0] = 0;
    bases[1] = env.ilm_entries / 2;
    pick_labels(12, low, 16, bases[1] - 1);
    pick_labels(12, shared, bases[1], env.ilm_entries - 1);
    pick_labels(12, high, env.ilm_entries, bases[1] + env.ilm_entries - 1);
    env.wait_sweep();
    stage_labels({low, shared}, 1);
    commit_wait();
    set_traffic({low, shared, high});
    start_traffic();
    wait_cycles(200);

    for (int round = 0; round < 4; round++) begin
      int unsigned base = bases[(round + 1) % 2];
      staged = base == 0 ? {low, shared} : {shared, high};

      // A BLOCK with stages, or a BLOCK alone
      env.commands.block(base, result);
      if (round < 2) stage_labels(staged[0:11], 16'h100 + round);
      commit_push(txn, result);
      stage_labels(staged, 16'h200 + round);
      finish(txn, result);
      commit_wait();
      wait_cycles(200);
      env.commands.check_status();
    end

    stop_traffic();
  endtask
endclass

// TWO 256-ENTRY TRANSACTIONS BACK TO BACK
// Each is pushed right after the previous COMMIT and restages half of its entries, which are still
// pending or being retired. Traffic reads the restaged entries throughout.
class cal_tb_txn_full_pair_test extends cal_tb_txn_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 200;
  endfunction

  virtual task body();
    int unsigned labels[$];
    int unsigned staged[$];
    int unsigned txn;
    int unsigned previous;
    int result;
    int previous_result;
    int first;
    set_block(0);
    pick_in_block(TRANSACTION_LIMIT * 2, labels);
    env.wait_sweep();
    stage_labels(labels[0:31], 1);
    commit_wait();
    set_traffic({labels[0:15], labels[128:143], labels[256:271]});
    start_traffic();
    wait_cycles(200);

    for (int t = 0; t < 4; t++) begin
      first = TRANSACTION_LIMIT / 2 * t;
      staged.delete();
      for (int i = 0; i < TRANSACTION_LIMIT; i++) staged.push_back(labels[(first + i) % labels.size()]);
      stage_labels(staged, 16'h10 * (t + 2));
      if (t > 0) finish(previous, previous_result);
      commit_push(txn, result);
      previous = txn;
      previous_result = result;
    end
    finish(previous, previous_result);

    wait_cycles(300);
    stop_traffic();
    env.commands.check_status();
  endtask
endclass

// LAST COMMIT AND OPEN TRANSACTION SEEN APART
// After each COMMIT the next transaction's stages are pushed at once. The driver reads the boundary,
// then polls until LAST_STATE shows RETIRED while OPEN_STATUS counts the new stages. LAST_ID and
// LAST_BOUNDARY must hold still, and OPEN_STATUS must only grow.
class cal_tb_txn_status_test extends cal_tb_txn_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 200;
  endfunction

  task watch(int unsigned txn, int unsigned boundary, int staged);
    bit [31:0] last_id;
    bit [31:0] last_boundary;
    bit [31:0] state;
    bit [31:0] open_id;
    bit [31:0] open_status;
    int seen_count = 0;
    bit seen_retired = 0;
    int waited = 0;
    forever begin
      read_reg(REG_LAST_ID, last_id);
      read_reg(REG_LAST_BOUNDARY, last_boundary);
      read_reg(REG_LAST_STATE, state);
      read_reg(REG_OPEN_ID, open_id);
      read_reg(REG_OPEN_STATUS, open_status);
      if (last_id != txn || last_boundary != boundary || open_id != txn + 1)
        env.scoreboard.fail($sformatf("LAST_ID %0d LAST_BOUNDARY %0d OPEN_ID %0d after transaction %0d with boundary %0d",
                                      last_id, last_boundary, open_id, txn, boundary));
      if (state[1:0] != STATE_COMMITTED && state[1:0] != STATE_RETIRED)
        env.scoreboard.fail($sformatf("LAST_STATE %0d after a commit", state[1:0]));
      if (seen_retired && state[1:0] != STATE_RETIRED) env.scoreboard.fail("LAST_STATE left RETIRED");
      if (open_status[8:0] < seen_count || open_status[8:0] > staged || open_status[16] || open_status[17])
        env.scoreboard.fail($sformatf("OPEN_STATUS 0x%08h after %0d entries seen, %0d staged", open_status,
                                      seen_count, staged));
      seen_retired |= state[1:0] == STATE_RETIRED;
      seen_count = open_status[8:0];
      if (seen_retired && seen_count == staged) return;
      waited += 20;
      if (waited > env.commands.end_timeout) begin
        env.scoreboard.fail($sformatf("RETIRED with %0d staged never seen (LAST_STATE %0d, OPEN_STATUS 0x%08h)",
                                      staged, state[1:0], open_status));
        return;
      end
    end
  endtask

  virtual task body();
    int unsigned pool[$];
    int unsigned fresh[$];
    int unsigned next[$];
    int unsigned txn;
    int result;
    int sizes[4] = '{3, 40, 12, 200};
    set_block(0);
    env.wait_sweep();
    pick_in_block(16, pool);
    pick_in_block(300, fresh);
    stage_labels(pool, 1);
    commit_wait();
    set_traffic(pool);
    start_traffic();
    wait_cycles(200);

    for (int round = 0; round < 4; round++) begin
      stage_labels(pool[0:7], 16'h10 * (round + 2));
      commit_push(txn, result);
      next.delete();
      for (int i = 0; i < sizes[round]; i++) next.push_back(i < 8 ? pool[4+i] : fresh[i-8]);
      stage_labels(next, 16'h10 * (round + 2) + 8);
      finish(txn, result);
      watch(txn, env.commands.last_boundary, next.size());
      commit_wait();
    end

    wait_cycles(300);
    stop_traffic();
    env.commands.check_status();
  endtask
endclass

// NEW LABELS BECOME LIVE
// Labels never staged since reset are staged, committed, retired and looked up. One is restaged by a
// transaction that then aborts, after a fold or a retire, so only a write that set live can keep it.
class cal_tb_txn_new_label_test extends cal_tb_txn_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 300;
  endfunction

  virtual task body();
    int unsigned pool[$];
    int unsigned fresh[$];
    int unsigned txn;
    int result;
    set_block(0);
    env.wait_sweep();
    pick_in_block(8, pool);
    pick_in_block(16, fresh);
    stage_labels(pool, 1);
    commit_wait();
    set_traffic({pool, fresh});
    start_traffic();
    wait_cycles(300);

    for (int round = 0; round < 8; round++) begin
      int unsigned label = fresh[2*round];
      int unsigned spare = fresh[2*round+1];
      stage_labels('{label, pool[round]}, 16'h100 * (round + 1));
      commit_push(txn, result);

      // Restaged at once, so the fold may come before the retire pass, then thrown away
      if (round % 2 == 0) begin
        stage_labels('{label, spare}, 16'h100 * (round + 1) + 8);
        finish(txn, result);
        abort_push(txn, result);
        expect_abort(txn, result);
      end else begin
        finish(txn, result);
        env.commands.wait_retired(txn);
        wait_cycles(200);
        stage_labels('{label}, 16'h100 * (round + 1) + 8);
        abort_push(txn, result);
        expect_abort(txn, result);
      end
      wait_cycles(300);
    end

    stop_traffic();
    env.commands.check_status();
  endtask
endclass

// COMMANDS DURING THE CLEAR SWEEP
// Commands pushed right after reset wait in the FIFO while every lookup misses. The sweep is timed
// from the first cycle after reset to the CMD_STATUS read that first shows it over.
class cal_tb_txn_sweep_length_test extends cal_tb_txn_test;
  localparam int SWEEP_SLACK = 16;  // cycles allowed for the sweep to start after reset

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 200;
  endfunction

  task measure(int pushed);
    bit [31:0] status;
    bit [31:0] open_status;
    bit [1:0] resp;
    longint issued;
    longint last_busy = -1;
    longint first_clear;
    int sweep = env.ilm_entries / 8;
    env.axi.read_ok(REG_CMD_STATUS, status);
    if (status[16]) begin
      read_reg(REG_OPEN_STATUS, open_status);
      if (status[4:0] != pushed || status[8] != (pushed == COMMAND_FIFO_DEPTH) || open_status[8:0] != 0)
        env.scoreboard.fail($sformatf("during the sweep with %0d commands pushed: CMD_STATUS 0x%08h, OPEN_STATUS 0x%08h",
                                      pushed, status, open_status));
    end else begin
      $display("%s: sweep already over when the %0d pushes ended", env.test_name, pushed);
    end

    // Back-to-back reads bracket the end of the sweep
    forever begin
      env.axi.lock.get();
      issued = env.cycle;
      env.axi.read_raw(REG_CMD_STATUS, status, resp);
      env.axi.lock.put();
      if (!status[16]) break;
      last_busy = issued;
      if (env.cycle - env.reset_release > 4 * sweep + 1000) begin
        env.scoreboard.fail("sweep_busy never clears");
        return;
      end
    end
    first_clear = env.cycle;
    $display("SWEEP entries=%0d expected_cycles=%0d ended_after=%0d ended_by=%0d (cycles from the first cycle out of reset)",
             env.ilm_entries, sweep, last_busy - env.reset_release, first_clear - env.reset_release);
    if (last_busy >= 0 && last_busy - env.reset_release >= sweep + SWEEP_SLACK)
      env.scoreboard.fail($sformatf("sweep busy %0d cycles after reset, ILM_ENTRIES/8 is %0d",
                                    last_busy - env.reset_release, sweep));
    if (first_clear - env.reset_release < sweep)
      env.scoreboard.fail($sformatf("sweep over within %0d cycles of reset, ILM_ENTRIES/8 is %0d",
                                    first_clear - env.reset_release, sweep));
  endtask

  virtual task body();
    int unsigned labels[$];
    int unsigned txn;
    int result;
    int pushes;
    set_block(0);
    pick_in_block(15, labels);
    set_traffic(labels);
    start_traffic();
    for (int round = 0; round < 3; round++) begin
      if (round > 0) reset_dut(4, 0);
      pushes = round == 1 ? COMMAND_FIFO_DEPTH : 4;
      stage_labels(labels[0:pushes-2], 16'h100 * (round + 1));
      commit_push(txn, result);
      measure(pushes);
      finish(txn, result);
      wait_cycles(300);
      env.commands.check_status();
    end
    stop_traffic();
  endtask
endclass

// PUSH TO A FULL FIFO
// The FIFO cannot drain during the clear sweep, so sixteen pushes fill it and the seventeenth is
// refused. The transaction open after the FIFO's last command is poisoned: the staging one when a
// STAGE is last, the next one when a COMMIT is last. Pushes stay refused until ERR_PUSH_FULL is cleared.
class cal_tb_txn_push_full_test extends cal_tb_txn_test;
  localparam int unsigned ERR_PUSH_FULL_FLAG = 32'h01;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 200;
  endfunction

  task fill(int unsigned labels[$], int tail_kind, int unsigned marker, output int unsigned committed);
    bit [31:0] status;
    int unsigned txn;
    int result;
    env.commands.allow_full = 1;
    committed = 32'hFFFF_FFFF;
    case (tail_kind)
      0: stage_labels(labels[0:15], marker);
      1: begin
        stage_labels(labels[0:14], marker);
        committed = cal_ref_open_id();
        commit_push(txn, result);
      end
      default: begin
        stage_labels(labels[0:5], marker);
        committed = cal_ref_open_id();
        commit_push(txn, result);
        stage_labels(labels[6:14], marker + 1);
      end
    endcase
    read_reg(REG_CMD_STATUS, status);
    if (!status[16]) env.scoreboard.fail("the sweep ended before the FIFO was full");
    else if (status[4:0] != COMMAND_FIFO_DEPTH || !status[8])
      env.scoreboard.fail($sformatf("CMD_STATUS 0x%08h after sixteen pushes during the sweep", status));

    // Refused, then refused again while the flag stands
    stage_labels(labels[16:17], marker + 2);
    if ((cal_ref_err_flags() & ERR_PUSH_FULL_FLAG) == 0) env.scoreboard.fail("push to a full FIFO not refused");
    env.commands.allow_full = 0;
  endtask

  virtual task body();
    int unsigned labels[$];
    int unsigned committed;
    int unsigned txn;
    int result;
    set_block(0);
    pick_in_block(18, labels);
    set_traffic(labels);
    start_traffic();
    for (int round = 0; round < 3; round++) begin
      if (round > 0) reset_dut(4, 0);
      fill(labels, round, 16'h100 * (round + 1), committed);
      env.wait_sweep();
      if (committed != 32'hFFFF_FFFF) finish(committed, REF_PUSH_COMMITS);
      env.commands.check_status();
      env.commands.clear_errors(ERR_PUSH_FULL_FLAG);

      // The poisoned transaction refuses a STAGE and its COMMIT aborts
      stage_refused(labels[0], ERR_REFUSED_POISONED, 0);
      commit_push(txn, result);
      expect_abort(txn, result);
      env.commands.check_status();
      env.commands.clear_errors(ERR_ALL);
      stage_labels(labels, 16'h100 * (round + 1) + 8);
      commit_wait();
      wait_cycles(200);
    end
    stop_traffic();
    env.commands.check_status();
  endtask
endclass

// MURPHI COUNTEREXAMPLES
// Each case replays at the top level a counterexample that the transaction models found against a
// faulty engine, chosen by +ce=N. The top level cannot hold a pipe, so frames are kept in flight by
// bursts of short frames on one entry and its word neighbour, and commands are queued behind a long
// retire pass or written at the start of a burst. CE6 is txn_push_full.
class cal_tb_txn_murphi_test extends cal_tb_txn_test;
  int ce = 1;
  int rounds = 24;
  int unsigned entry;
  int unsigned neighbour;
  int unsigned filler[$];
  int folds;                  // restages seen done while the transaction before was still COMMITTED

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 96;
    shortest_percent = 70;
    burst_frames = 16;
  endfunction

  function bit [127:0] stage_command(int unsigned label, int unsigned marker);
    cal_tb_entry content = env.random_entry(label, all_ops, marker);
    return content.command();
  endfunction

  // COMMIT or ABORT that rewrites only CMD3, so it follows the STAGE before it by a few cycles
  function bit [127:0] short_command(int opcode);
    return {4'(opcode), 28'd0, written[2], written[1], written[0]};
  endfunction

  // A long transaction whose retire pass holds back the commands pushed after it
  task long_commit(int unsigned marker, bit with_entry, output int unsigned txn, output int result);
    stage_labels(filler, marker);
    if (with_entry) stage_labels('{entry}, marker + 1);
    commit_push(txn, result);
  endtask

  // CE1: an empty COMMIT flips the tag and a STAGE of the busy entry waits behind it. The STAGE
  // must wait until every frame below the empty commit's boundary has read. Even rounds queue both
  // behind a long retire pass; odd rounds preload the STAGE's CMD0 to CMD2, so the COMMIT and the
  // STAGE each rewrite CMD3 alone, written as a burst of frames starts.
  task stage_after_empty_commit(int round);
    int unsigned long_txn;
    int unsigned empty_txn;
    int unsigned txn;
    int long_result;
    int empty_result;
    int result;
    longint accepted;
    bit [127:0] command;
    if (round % 2 == 0) begin
      long_commit(16'h100 + 4 * round, 0, long_txn, long_result);
      commit_push(empty_txn, empty_result);
      stage_labels('{entry}, 16'h102 + 4 * round);
      finish(long_txn, long_result);
    end else begin
      command = stage_command(entry, 16'h102 + 4 * round);
      wait_quiet(0);
      preload(command);
      @(burst_released);
      empty_txn = cal_ref_open_id();
      push_at(short_command(OPCODE_COMMIT), 0, 1, empty_result, accepted);
      push_at(command, 0, 1, result, accepted);
    end
    finish(empty_txn, empty_result);
    commit_push(txn, result);
    finish(txn, result);
  endtask

  // CE2: a COMMIT right behind a STAGE while the stage write still waits for a write slot
  task commit_behind_stage(int round);
    int unsigned txn;
    int result;
    longint accepted;
    wait_quiet(0);
    push_at(stage_command(entry, 16'h200 + round), 0, 0, result, accepted);
    if (round % 2 == 1) push_at(stage_command(neighbour, 16'h280 + round), 0, 1, result, accepted);
    txn = cal_ref_open_id();
    push_at(short_command(OPCODE_COMMIT), 0, 1, result, accepted);
    finish(txn, result);
  endtask

  // CE3, CE4 and CE5: the next transaction restages the entry while the retire pass has not reached
  // it, so the stage folds it. Its frames must keep the committed slot after the fold, the retire
  // pass must skip it, and an ABORT must wait for the retire, clear pend and leave the committed
  // content.
  task fold(int round, bit wait_after_fold, bit abort);
    int unsigned long_txn;
    int unsigned txn;
    int long_result;
    int result;
    long_commit(16'h300 + 4 * round, 1, long_txn, long_result);
    stage_labels('{entry}, 16'h302 + 4 * round);
    if (!abort) watch_fold();
    if (abort) begin
      abort_push(txn, result);
      finish(long_txn, long_result);
      expect_abort(txn, result);

      // A pend left set by the abort would match the next tag, so the next commit leaves the entry alone
      stage_labels(filler[0:3], 16'h303 + 4 * round);
      commit_wait();
      wait_cycles(100);
      return;
    end
    finish(long_txn, long_result);
    if (wait_after_fold) wait_cycles(400);
    commit_push(txn, result);
    finish(txn, result);
  endtask

  // The restage has run once the FIFO is empty, and it folded if the retire pass was still going
  task watch_fold();
    bit [31:0] status;
    bit [31:0] state;
    int waited = 0;
    do begin
      read_reg(REG_CMD_STATUS, status);
      read_reg(REG_LAST_STATE, state);
      waited += 8;
    end while (status[4:0] != 0 && waited < env.commands.end_timeout);
    if (state[1:0] == STATE_COMMITTED) folds++;
  endtask

  // CE7 and CE8: single-entry commits, back to back or written as a burst of frames starts, so that
  // frames are bound in the cycle of the tag flip and the last frames below a boundary queue in
  // their key FIFO while the retire pass waits for them
  task single_commit(int round, bit at_burst);
    int unsigned txn;
    int result;
    longint accepted;
    if (at_burst) wait_quiet(0);
    push_at(stage_command(entry, 16'h700 + round), 0, 0, result, accepted);
    if (at_burst) begin
      wait_quiet(0);
      @(burst_released);
    end
    txn = cal_ref_open_id();
    push_at(short_command(OPCODE_COMMIT), 0, 1, result, accepted);
    finish(txn, result);
  endtask

  virtual task body();
    int value;
    if ($value$plusargs("ce=%d", value)) ce = value;
    if (ce == 2 || ce >= 7) rounds = 64;
    if ($value$plusargs("rounds=%d", value)) rounds = value;
    set_block(0);
    env.wait_sweep();
    entry = 8 * $urandom_range(env.ilm_entries / 8 - 1, 2) + $urandom_range(6);
    neighbour = entry + 1;
    taken[entry] = 1;
    taken[neighbour] = 1;
    pick_in_block(48, filler);
    stage_labels('{entry, neighbour}, 1);
    commit_wait();
    set_traffic('{entry, entry, entry, neighbour});
    start_traffic();
    wait_cycles(200);

    for (int round = 0; round < rounds; round++) begin
      case (ce)
        1: stage_after_empty_commit(round);
        2: commit_behind_stage(round);
        3: fold(round, 0, 0);
        4: fold(round, 1, 0);
        5: fold(round, 0, 1);
        7: single_commit(round, 0);
        8: single_commit(round, 1);
        default: begin
          env.scoreboard.fail($sformatf("no counterexample %0d", ce));
          break;
        end
      endcase
    end

    if (ce == 3 || ce == 4) begin
      $display("%s: %0d of %0d restages done while the transaction before was still COMMITTED", env.test_name,
               folds, rounds);
      if (folds == 0) env.scoreboard.fail("no restage ran during a retire pass");
    end

    wait_cycles(300);
    stop_traffic();
    env.commands.check_status();
  endtask
endclass

// UPDATE RATE UNDER FULL TRAFFIC
// 64-byte frames at 400 Gb/s read a pool of labels while transactions of +txn_size entries on other
// labels are pushed back to back. Pushes skip command words that did not change, and the FIFO
// level is read every eighth push. The window runs from the first push to the read that shows the
// last transaction RETIRED.
class cal_tb_txn_rate_test extends cal_tb_txn_test;
  int size = 256;
  int transactions = 4;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 64;
  endfunction

  task wait_level(int limit);
    bit [31:0] status;
    forever begin
      read_reg(REG_CMD_STATUS, status);
      if (status[4:0] <= limit) return;
      wait_cycles(2);
    end
  endtask

  virtual task body();
    int unsigned pool[$];
    int unsigned labels[$];
    cal_tb_entry entry;
    bit [127:0] command;
    bit [31:0] value;
    longint accepted;
    longint start;
    longint finish_cycle;
    longint frames_at_start;
    int result;
    int pushes = 0;
    int unsigned last_txn;
    int value_arg;
    real seconds;
    real rate;
    real frame_rate;
    if ($value$plusargs("txn_size=%d", value_arg)) size = value_arg;
    if ($value$plusargs("transactions=%d", value_arg)) transactions = value_arg;
    set_block(0);
    env.wait_sweep();
    pick_in_block(32, pool);
    pick_in_block(size < 16 ? 64 : 2 * size, labels);
    stage_labels(pool, 1);
    commit_wait();
    set_traffic(pool);
    start_traffic();
    wait_cycles(500);

    written_known = '{default: 0};
    entry = env.random_entry(labels[0], all_ops, 0);
    frames_at_start = env.driver.frames_started;
    for (int t = 0; t < transactions; t++) begin
      entry.nh = t;
      for (int i = 0; i < size; i++) begin
        entry.label = labels[(t * size + i) % labels.size()];
        if (pushes++ % 8 == 0) wait_level(COMMAND_FIFO_DEPTH / 2);
        push_at(entry.command(), 0, 1, result, accepted);
        if (t == 0 && i == 0) start = accepted;
      end
      if (pushes++ % 8 == 0) wait_level(COMMAND_FIFO_DEPTH / 2);
      last_txn = cal_ref_open_id();
      command = {4'(OPCODE_COMMIT), 28'd0, written[2], written[1], written[0]};
      push_at(command, 0, 1, result, accepted);
    end

    forever begin
      read_reg(REG_LAST_ID, value);
      if (value == last_txn) begin
        read_reg(REG_LAST_STATE, value);
        if (value[1:0] == STATE_RETIRED) break;
      end
      if (env.cycle - start > 64 * transactions * (size + 64)) begin
        env.scoreboard.fail($sformatf("transaction %0d does not retire", last_txn));
        break;
      end
    end
    finish_cycle = env.cycle;
    read_reg(REG_LAST_BOUNDARY, value);
    if (cal_ref_boundary(last_txn, value) != 0) env.scoreboard.fail("model refuses the last boundary");

    seconds = real'(finish_cycle - start) * CLOCK_NS * 1.0e-9;
    rate = real'(size * transactions) / seconds;
    frame_rate = real'(env.driver.frames_started - frames_at_start) / seconds;
    $display("UPDATE_RATE size=%0d transactions=%0d writes=%0d cycles=%0d writes_per_s=%0d frames_per_s=%0d (533 MHz clock, 64-byte frames)",
             size, transactions, size * transactions, finish_cycle - start, longint'(rate),
             longint'(frame_rate));
    if (rate < UPDATE_RATE_TARGET)
      env.scoreboard.fail($sformatf("update rate %0d writes/s below %0d", longint'(rate), UPDATE_RATE_TARGET));

    stop_traffic();
    env.commands.check_status();
  endtask
endclass

// COMMIT LATENCY
// Transactions of 0 to 256 entries, some with a BLOCK, under 64-byte traffic at 400 Gb/s. Each COMMIT
// is written once the FIFO is empty and the last transaction RETIRED, so it reaches the head at
// once. The figure runs from the cycle the CMD3 write is accepted to the cycle a LAST_ID read returns
// the new identifier, plus one because LAST_ID moves at the tag flip and the boundary is latched in
// the next cycle. It bounds the latency of the boundary latch from above.
class cal_tb_txn_latency_test extends cal_tb_txn_test;
  int commits = 24;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    min_len = 64;
    max_len = 64;
  endfunction

  virtual task body();
    int unsigned pool[$];
    int unsigned labels[$];
    int unsigned staged[$];
    int sizes[8] = '{0, 1, 4, 16, 1, 64, 4, 256};
    int unsigned txn;
    int result;
    longint accepted;
    bit [31:0] value;
    bit [1:0] resp;
    int latency;
    int worst = 0;
    longint total = 0;
    int value_arg;
    if ($value$plusargs("commits=%d", value_arg)) commits = value_arg;
    set_block(0);
    env.wait_sweep();
    pick_in_block(16, pool);
    pick_in_block(TRANSACTION_LIMIT, labels);
    stage_labels(pool, 1);
    commit_wait();
    set_traffic(pool);
    start_traffic();
    wait_cycles(300);

    for (int c = 0; c < commits; c++) begin
      int size = sizes[c % 8];
      if (c % 8 == 3) env.commands.block(0, result);
      staged.delete();
      for (int i = 0; i < size; i++) staged.push_back(i == 0 ? pool[c%16] : labels[i-1]);
      stage_labels(staged, c + 2);
      wait_quiet(0);
      txn = cal_ref_open_id();
      push_at(env.commands.opcode_word(OPCODE_COMMIT), 0, 0, result, accepted);
      forever begin
        env.axi.lock.get();
        env.axi.read_raw(REG_LAST_ID, value, resp);
        env.axi.lock.put();
        if (value == txn) break;
        if (env.cycle - accepted > env.commands.end_timeout) begin
          env.scoreboard.fail($sformatf("transaction %0d does not end", txn));
          break;
        end
      end
      latency = int'(env.cycle - accepted) + 1;
      total += latency;
      if (latency > worst) worst = latency;
      finish(txn, result);
    end

    $display("COMMIT_LATENCY max_cycles=%0d mean_cycles=%0.1f commits=%0d (upper bound: CMD3 write accepted with the FIFO empty and the last transaction RETIRED, to the LAST_ID read that shows the commit, plus the cycle from tag flip to boundary latch)",
             worst, real'(total) / commits, commits);
    if (worst > COMMIT_LATENCY_TARGET)
      env.scoreboard.fail($sformatf("commit latency up to %0d cycles, above %0d", worst, COMMIT_LATENCY_TARGET));

    wait_cycles(300);
    stop_traffic();
    env.commands.check_status();
  endtask
endclass

function automatic cal_tb_test cal_tb_create_txn_test(string name, cal_tb_env env);
  cal_tb_txn_sweep_test sweep;
  cal_tb_txn_boundary_exact_test boundary_exact;
  cal_tb_txn_same_word_test same_word;
  cal_tb_txn_limit_test limit;
  cal_tb_txn_refusal_test refusal;
  cal_tb_txn_first_test first;
  cal_tb_txn_block_test block;
  cal_tb_txn_full_pair_test full_pair;
  cal_tb_txn_status_test status;
  cal_tb_txn_new_label_test new_label;
  cal_tb_txn_sweep_length_test sweep_length;
  cal_tb_txn_push_full_test push_full;
  cal_tb_txn_murphi_test murphi;
  cal_tb_txn_rate_test rate;
  cal_tb_txn_latency_test latency;
  case (name)
    "txn_boundary_sweep": begin sweep = new(env); return sweep; end
    "txn_boundary_exact": begin boundary_exact = new(env); return boundary_exact; end
    "txn_same_word": begin same_word = new(env); return same_word; end
    "txn_limit_abort": begin limit = new(env); return limit; end
    "txn_refusals": begin refusal = new(env); return refusal; end
    "txn_first_after_reset": begin first = new(env); return first; end
    "txn_block_then_stage": begin block = new(env); return block; end
    "txn_full_pair": begin full_pair = new(env); return full_pair; end
    "txn_status_views": begin status = new(env); return status; end
    "txn_new_label": begin new_label = new(env); return new_label; end
    "txn_sweep_length": begin sweep_length = new(env); return sweep_length; end
    "txn_push_full": begin push_full = new(env); return push_full; end
    "txn_murphi": begin murphi = new(env); return murphi; end
    "txn_update_rate": begin rate = new(env); return rate; end
    "txn_commit_latency": begin latency = new(env); return latency; end
    default: return null;
  endcase
endfunction
