// PUNT LOAD AND MIXED RANDOM TESTS

// PUNT LOAD
// Frames of 33 to 40 bytes at 400 Gb/s with nothing between them, most punted under five causes and
// the rest forwarded, so frames start in every segment and two to a beat wherever the rate allows.
// Commits in one phase move the frames of one entry between the punt port and the main output, and
// the last phase with both outputs ready takes lengths up to 160 bytes.
// With both outputs ready no frame may be lost. With punt_ready random a punted frame may be lost,
// and only as PUNT_OVERFLOW: the scoreboard moves each missing punted frame to that cause in the
// model, fails on any other missing frame, and every counter and SEQ_NEXT are then compared exactly.
class cal_tb_punt_load_test extends cal_tb_exc_test;
  localparam int PUNT_QUEUE_BEATS = 128;

  bit random_ready;
  int forward_percent = 15;
  int min_two_start_percent = 50;

  // Per kind, for the summary
  int kind_frames[frame_kind_e];

  function new(cal_tb_env env, bit random_ready);
    super.new(env);
    this.random_ready = random_ready;
  endfunction

  virtual function void configure();
    frames = 8000;
    env.driver.rate_gbps = 400.0;
    env.driver.gap_percent = 0;
    env.driver.idle_percent = 0;
    env.main_ready.ready_percent = 100;
    env.punt_ready.ready_percent = 100;
    env.scoreboard.punt_may_overflow = random_ready;
  endfunction

  function int odd_nibble();
    int nibble;
    do nibble = $urandom_range(15);
    while (nibble == 4 || nibble == 6);
    return nibble;
  endfunction

  function int unsigned pool_label();
    return env.generator.pool[$urandom_range(env.generator.pool.size() - 1)];
  endfunction

  // A frame of the given kind and length whose tags and labels leave room for the payload byte and
  // the id, 19 bytes and four for every tag or label
  function cal_tb_frame short_frame(frame_kind_e kind, int len);
    int room = (len - 19) / 4;
    int tags = $urandom_range(room - 1 < 2 ? room - 1 : 2);
    int labels = $urandom_range(room - tags < 4 ? room - tags : 4, 1);
    int ttl = $urandom_range(255, 2);
    int payload = $urandom_range(1) == 0 ? 'h45 : 'h60;
    int unsigned types[$];
    bit [31:0] words[$];
    int unsigned label;
    case (kind)
      KIND_NOT_MPLS: begin
        for (int t = 0; t < tags; t++) types.push_back(t % 2 == 0 ? env.tag_types[15:0] : env.tag_types[31:16]);
        for (int l = 0; l < labels; l++) words.push_back($urandom);
        return craft(len, types, $urandom_range(1) == 0 ? 'h0800 : 'h86DD, words, payload, kind);
      end
      KIND_RESERVED: return mpls(len, $urandom_range(15), ttl, tags, labels, payload, kind);
      KIND_TTL_EXPIRED: return mpls(len, pool_label(), $urandom_range(1), tags, labels, payload, kind);
      KIND_OUT_OF_BLOCK: begin
        if ($urandom_range(1) == 0) label = $urandom_range(base - 1, 16);
        else label = $urandom_range(32'hFFFFF, base + env.ilm_entries);
        return mpls(len, label, ttl, tags, labels, payload, kind);
      end
      KIND_PAYLOAD: return mpls(len, base + LABEL_POP, ttl, tags, 1, {4'(odd_nibble()), 4'($urandom)}, kind);
      default: begin
        case ($urandom_range(3))
          0: label = base + LABEL_SWAP;
          1: label = base + LABEL_PUSH;
          2: label = base + LABEL_POP;
          default: label = pool_label();
        endcase
        return mpls(len, label, ttl, tags, labels, payload, kind);
      end
    endcase
  endfunction

  function frame_kind_e pick_kind();
    frame_kind_e punts[5] = '{KIND_NOT_MPLS, KIND_RESERVED, KIND_TTL_EXPIRED, KIND_OUT_OF_BLOCK, KIND_PAYLOAD};
    if ($urandom_range(99) < forward_percent) return KIND_FORWARD;
    return punts[$urandom_range(4)];
  endfunction

  // The entry that POP_PAYLOAD frames hit turns between POP and SWAP_PUSH1 at each commit, so frames
  // around a boundary move between the punt port and the main output
  task flip_pop(int commits);
    cal_tb_entry entry;
    int result;
    for (int i = 0; i < commits; i++) begin
      wait_cycles($urandom_range(300, 50));
      entry = env.random_entry(base + LABEL_POP, i % 2 == 0 ? '{OP_SWAP_PUSH1} : '{OP_POP}, 16'hA100 + i);
      env.commands.stage(entry, result);
      env.commands.commit(result);
    end
  endtask

  // Queue beats of a frame packed into beats of its own
  function int beats_of(cal_tb_frame frame);
    return (frame.data.size() + SEGMENTS * SEGMENT_BYTES - 1) / (SEGMENTS * SEGMENT_BYTES);
  endfunction

  // A punted frame lost as PUNT_OVERFLOW must have found the queue full. When it started, the queue
  // held at most the earlier punted frames that had not yet left the punt port, and frames leave in
  // order. A loss with room to spare even under that bound fails. Frames with MAC errors are rolled
  // back at their end, so phases with them are not checked this way.
  function void check_full(int first, int last, int first_lost);
    int index_of[int unsigned];
    int index;
    int held;
    int least = PUNT_QUEUE_BEATS * 4;
    cal_tb_frame lost;
    for (int i = first; i < last; i++) index_of[batch[i].id] = i;
    for (int k = first_lost; k < env.scoreboard.lost_frames.size(); k++) begin
      lost = env.scoreboard.lost_frames[k];
      if (env.scoreboard.lost_causes[k] != CAUSE_PUNT_OVERFLOW || !index_of.exists(lost.id)) continue;
      held = 0;
      for (index = index_of[lost.id] - 1; index >= first; index--) begin
        if (!batch[index].out_punt) continue;
        if (batch[index].out_end_cycle < lost.start_cycle) break;
        held += beats_of(batch[index]);
      end
      if (held < least) least = held;
      if (held + beats_of(lost) <= PUNT_QUEUE_BEATS)
        env.scoreboard.fail($sformatf("%s lost as PUNT_OVERFLOW with at most %0d of %0d queue beats held",
                                      lost.describe(), held, PUNT_QUEUE_BEATS));
    end
    if (least < PUNT_QUEUE_BEATS * 4)
      $display("%s: queue beats held when a punted frame was lost, least upper bound %0d", env.test_name, least);
  endfunction

  // One phase of back-to-back frames, with the punt port's ready as given
  task phase(string name, int count, int ready_percent, int stall_per_mille, int mac_error_percent,
             int commits = 0, int max_len = 40);
    cal_tb_frame frame;
    longint beats = env.driver.beats;
    longint two_starts = env.driver.two_start_beats;
    longint started = env.driver.frames_started;
    longint punted = env.scoreboard.punted;
    longint lost = env.scoreboard.lost_punt_overflow;
    longint first_cycle = env.cycle;
    int first = batch.size();
    int first_lost = env.scoreboard.lost_frames.size();
    env.punt_ready.ready_percent = ready_percent;
    env.punt_ready.stall_per_mille = stall_per_mille;
    env.punt_ready.stall_min = 20;
    env.punt_ready.stall_max = 400;
    for (int i = 0; i < count; i++) begin
      frame = short_frame(pick_kind(), $urandom_range(max_len, 33));
      frame.mac_error = $urandom_range(99) < mac_error_percent;
      kind_frames[frame.kind]++;
      batch.push_back(frame);
      env.driver.pending.push_back(frame);
    end
    fork
      env.wait_sent();
      flip_pop(commits);
    join
    $display("%s: phase %s: %0d frames in %0d cycles, %0.2f a cycle, %0d of %0d beats with two starts",
             env.test_name, name, env.driver.frames_started - started, env.cycle - first_cycle,
             real'(env.driver.frames_started - started) / (env.cycle - first_cycle),
             env.driver.two_start_beats - two_starts, env.driver.beats - beats);
    if (max_len <= 40 && 100 * (env.driver.two_start_beats - two_starts) < min_two_start_percent * (env.driver.beats - beats))
      env.scoreboard.fail($sformatf("phase %s: two starts in only %0d of %0d beats", name,
                                    env.driver.two_start_beats - two_starts, env.driver.beats - beats));
    env.punt_ready.release_all();
    settle();
    env.scoreboard.step(env.cycle);
    env.scoreboard.drain_end();
    $display("%s: phase %s: %0d punted frames out, %0d lost as PUNT_OVERFLOW", env.test_name, name,
             env.scoreboard.punted - punted, env.scoreboard.lost_punt_overflow - lost);
    if (mac_error_percent == 0) check_full(first, batch.size(), first_lost);
  endtask

  // Every segment filled, two starts in every beat, which is above 400 Gb/s for these lengths. The
  // input may refuse frames as OVERFLOW here, and the punt port, which drains at the input rate,
  // may lose none, so every missing frame must be OVERFLOW and the numbering follows SEQ_NEXT.
  task full_bus(int count);
    bit [31:0] value;
    int overflow_before = env.scoreboard.lost_overflow;
    env.driver.rate_gbps = 0.0;
    env.scoreboard.may_overflow = 1;
    phase("every segment", count, 100, 0, 0);
    env.axi.read_ok(REG_SEQ_NEXT, value);
    env.scoreboard.resync(value, env.scoreboard.lost_overflow - overflow_before);
    env.scoreboard.may_overflow = 0;

    // The driver spends wire credit on every start even at no rate, so the debt is cleared
    env.driver.rate_gbps = 400.0;
    env.driver.credit = 0.0;
    $display("%s: phase every segment: %0d frames refused at the input", env.test_name,
             env.scoreboard.lost_overflow - overflow_before);
  endtask

  virtual task body();
    longint starts = 0;
    env.wait_sweep();
    stage_directed();
    if (!random_ready) begin
      phase("both ready", frames / 3, 100, 0, 0);
      phase("both ready, MAC errors, commits", frames / 3, 100, 0, 3, 6);
      full_bus(frames / 3);
      phase("up to 160 bytes", frames / 3, 100, 0, 0, 0, 160);
    end else begin
      phase("punt ready 70%", frames / 4, 70, 0, 0);
      phase("punt ready 40%", frames / 4, 40, 0, 0);
      phase("punt stalls", frames / 4, 95, 10, 0);
      phase("punt ready 70%, MAC errors, commits", frames / 4, 70, 2, 3, 4);
    end

    // Every frame was admitted, frames started in every segment, and only allowed losses happened
    foreach (batch[i])
      if (!batch[i].admitted) env.scoreboard.fail($sformatf("frame not admitted: %s", batch[i].describe()));
    for (int s = 0; s < SEGMENTS; s++) starts += env.driver.segment_starts[s];
    for (int s = 0; s < SEGMENTS; s++)
      if (10 * env.driver.segment_starts[s] < starts)
        env.scoreboard.fail($sformatf("only %0d of %0d frames started in segment %0d", env.driver.segment_starts[s],
                                      starts, s));
    $display("%s: starts by segment %0d %0d %0d %0d", env.test_name, env.driver.segment_starts[0],
             env.driver.segment_starts[1], env.driver.segment_starts[2], env.driver.segment_starts[3]);
    foreach (kind_frames[kind]) $display("%s: %0d frames of kind %s", env.test_name, kind_frames[kind], kind.name());
    if (random_ready && env.scoreboard.lost_punt_overflow == 0)
      env.scoreboard.fail("the punt queue never overflowed");
    foreach (env.scoreboard.lost_frames[i])
      if (!random_ready && env.scoreboard.lost_causes[i] != CAUSE_OVERFLOW
          || random_ready && (env.scoreboard.lost_causes[i] != CAUSE_PUNT_OVERFLOW
                              || env.scoreboard.lost_frames[i].kind == KIND_FORWARD))
        env.scoreboard.fail($sformatf("%s lost as cause %0d", env.scoreboard.lost_frames[i].describe(),
                                      env.scoreboard.lost_causes[i]));
  endtask
endclass

// MIXED RANDOM TRAFFIC
// Epochs of random traffic against the model: every kind of frame from 33 bytes to jumbo, starting
// in any segment at up to 400 Gb/s, with MAC errors, contract violations, pauses and gaps, while
// transactions with BLOCK, STAGE, COMMIT and ABORT run, refusals and the 256-entry limit included.
// Each epoch has random punt_ready with the main output ready, or random out_ready with the punt
// port ready. In the second kind a frame may be refused or cut as OVERFLOW, which the ports show
// only for forwarded and punted frames, so those epochs send no frame that would be dropped, and
// some fill the bus above 400 Gb/s. Frames refused at admission take no number, so there
// transactions touch only entries that no frame hits before the boundary, and the scoreboard
// follows SEQ_NEXT once the epoch has drained. Resets fall in the middle of traffic. Every epoch
// ends with every counter, SEQ_NEXT and the transaction registers compared with the model.
class cal_tb_mix_random_test extends cal_tb_exc_test;
  localparam int unsigned ERR_STAGE_LIMIT = 32'h08;
  localparam int unsigned OPEN_POISONED = 32'h1_0000;
  localparam int LABEL_LIMIT = 32'hFFFFF;

  int resets = 2;
  int epoch_frames = 600;
  int contract_percent = 30;  // clean epochs with contract violations

  // ILM mirror by index, to steer the traffic mix; the model decides every outcome
  int committed_op[int unsigned];
  int open_op[int unsigned];
  int unsigned committed_base;
  int unsigned open_base;
  int unsigned working[$];    // indices that transactions restage
  cal_tb_frame cut_frame;     // last frame sent cut short

  // Results
  int epochs;
  int lossy_epochs;
  int resets_done;
  int transactions;
  int commits;
  int aborts;
  int refusals;
  int limit_transactions;
  longint first_cycle;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 60000;
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("epoch_frames=%d", epoch_frames));
    env.generator.min_len = 33;
    env.generator.max_len = MAX_FRAME;
    env.generator.jumbo_percent = 2;
  endfunction

  // ILM MIRROR

  function void refresh_pool();
    int unsigned label;
    env.generator.base = committed_base;
    env.generator.pool.delete();
    env.generator.miss_labels.delete();
    foreach (committed_op[index]) begin
      label = committed_base + index;
      if (committed_op[index] >= OP_POP && committed_op[index] <= OP_SWAP_PUSH2) env.generator.pool.push_back(label);
      else env.generator.miss_labels.push_back(label);
    end
    while (env.generator.miss_labels.size() < 8) begin
      int unsigned index = $urandom_range(env.ilm_entries - 1, 16);
      if (!committed_op.exists(index)) env.generator.miss_labels.push_back(committed_base + index);
    end
  endfunction

  function void forget_ilm();
    committed_op.delete();
    open_op.delete();
    committed_base = 0;
    open_base = 0;
    working.delete();
  endfunction

  function int pick_op();
    int roll = $urandom_range(99);
    if (roll < 6) return OP_INVALID;
    if (roll < 10) return $urandom_range(7, 5);
    return all_ops[$urandom_range(all_ops.size() - 1)];
  endfunction

  function int unsigned pick_base();
    if ($urandom_range(3) == 0) return 0;
    return $urandom_range(LABEL_LIMIT + 1 - env.ilm_entries);
  endfunction

  // COMMANDS

  task stage_index(int unsigned index, int op, int unsigned marker);
    cal_tb_entry entry = env.random_entry(open_base + index, all_ops, marker);
    int result;
    entry.op = op;
    env.commands.stage(entry, result);
    open_op[index] = op;
  endtask

  task block(int unsigned new_base);
    int result;
    env.commands.block(new_base, result);
    if ((cal_ref_open_status() & OPEN_POISONED) == 0) open_base = new_base;
  endtask

  // Commit or abort, and carry the outcome into the mirror
  task end_transaction(bit commit);
    int result;
    if (commit) env.commands.commit(result);
    else env.commands.abort(result);
    transactions++;
    if ((result & REF_PUSH_COMMITS) != 0) begin
      foreach (open_op[index]) committed_op[index] = open_op[index];
      committed_base = open_base;
      commits++;
    end else begin
      aborts++;
    end
    open_op.delete();
    open_base = committed_base;
    refresh_pool();
    if (cal_ref_err_flags() != 0) begin
      env.commands.clear_errors(ERR_ALL);
      refusals++;
    end
  endtask

  // A working set of indices in a block of its own, committed
  task set_up_ilm();
    int unsigned index;
    bit used[int unsigned];
    working.delete();
    while (working.size() < 96) begin
      index = $urandom_range(env.ilm_entries - 1, 16);
      if (used.exists(index)) continue;
      used[index] = 1;
      working.push_back(index);
    end
    block(pick_base());
    foreach (working[i]) stage_index(working[i], all_ops[$urandom_range(all_ops.size() - 1)], 16'hC000 + i);
    end_transaction(1);
  endtask

  task stage_some(int count, int unsigned marker);
    for (int i = 0; i < count; i++)
      stage_index(working[$urandom_range(working.size() - 1)], pick_op(), {marker[7:0], 8'(i)});
  endtask

  function int unsigned fresh_index();
    int unsigned index;
    int unsigned label;
    int found[$];
    forever begin
      index = $urandom_range(env.ilm_entries - 1, 16);
      label = committed_base + index;
      if (committed_op.exists(index) || open_op.exists(index)) continue;
      found = env.generator.miss_labels.find_first_index() with (item == label);
      if (found.size() == 0) return index;
    end
  endfunction

  // While frames may be refused, a transaction stages only entries that no frame hits before its
  // boundary and moves no block, so no frame's outcome depends on its number
  task quiet_transaction();
    int unsigned marker = 16'h100 + transactions;
    int unsigned label;
    int result;
    case ($urandom_range(4))
      0, 1: begin
        repeat ($urandom_range(16, 1)) stage_index(fresh_index(), pick_op(), marker);
        end_transaction($urandom_range(3) != 0);
      end
      2: begin
        repeat ($urandom_range(4, 1)) stage_index(fresh_index(), pick_op(), marker);
        if ($urandom_range(1) == 0) begin
          label = $urandom_range(15);
        end else if (open_base + env.ilm_entries <= LABEL_LIMIT) begin
          label = $urandom_range(LABEL_LIMIT, open_base + env.ilm_entries);
        end else begin
          label = $urandom_range(open_base - 1, 16);
        end
        env.commands.stage(env.random_entry(label, all_ops, marker), result);
        stage_index(fresh_index(), pick_op(), marker);
        end_transaction(1);
      end
      3: begin
        for (int i = 0; i <= TRANSACTION_LIMIT; i++) stage_index(fresh_index(), pick_op(), {marker[7:0], 8'(i)});
        if ((cal_ref_err_flags() & ERR_STAGE_LIMIT) == 0) env.scoreboard.fail("model did not refuse the 257th entry");
        limit_transactions++;
        end_transaction(1);
      end
      default: end_transaction(1);
    endcase
  endtask

  // One transaction of a random kind
  task random_transaction();
    int unsigned marker = 16'h100 + transactions;
    int unsigned label;
    int unsigned index;
    int result;
    bit used[int unsigned];
    case ($urandom_range(9))
      // Restage part of the working set, sometimes in a new block
      0, 1, 2: begin
        if ($urandom_range(3) == 0) begin
          repeat ($urandom_range(2, 1)) block(pick_base());
        end
        stage_some($urandom_range(24, 1), marker);
        end_transaction(1);
      end
      // Staged and aborted
      3: begin
        stage_some($urandom_range(12, 1), marker);
        end_transaction(0);
      end
      // A refused STAGE or BLOCK poisons, later commands are refused, and the COMMIT aborts
      4, 5: begin
        stage_some($urandom_range(6, 1), marker);
        case ($urandom_range(2))
          0: begin
            label = $urandom_range(15);
            env.commands.stage(env.random_entry(label, all_ops, marker), result);
          end
          1: begin
            if (open_base >= 17 && $urandom_range(1) == 0) label = $urandom_range(open_base - 1, 16);
            else if (open_base + env.ilm_entries <= LABEL_LIMIT) label = $urandom_range(LABEL_LIMIT, open_base + env.ilm_entries);
            else label = $urandom_range(open_base - 1, 16);
            env.commands.stage(env.random_entry(label, all_ops, marker), result);
          end
          default: block(pick_base());
        endcase
        if ((cal_ref_open_status() & OPEN_POISONED) == 0)
          env.scoreboard.fail("model did not poison the transaction on a refusal");
        if ($urandom_range(1) == 0) stage_some($urandom_range(3, 1), marker);
        if ($urandom_range(1) == 0) block(pick_base());
        end_transaction($urandom_range(3) != 0);
      end
      // Exactly 256 entries commit, and a 257th is refused
      6: begin
        for (int i = 0; i < TRANSACTION_LIMIT; i++) begin
          do index = $urandom_range(env.ilm_entries - 1, 16);
          while (used.exists(index));
          used[index] = 1;
          stage_index(index, pick_op(), {marker[7:0], 8'(i)});
        end
        if ($urandom_range(1) == 0) begin
          do index = $urandom_range(env.ilm_entries - 1, 16);
          while (used.exists(index));
          stage_index(index, OP_SWAP, marker);
          if ((cal_ref_err_flags() & ERR_STAGE_LIMIT) == 0) env.scoreboard.fail("model did not refuse the 257th entry");
        end
        limit_transactions++;
        end_transaction(1);
      end
      // Opcodes that are dropped, one flagged and one silent, inside a transaction that commits
      7: begin
        stage_some($urandom_range(4, 1), marker);
        env.commands.push(env.commands.opcode_word($urandom_range(15, 5)), result);
        env.commands.push(env.commands.opcode_word(0), result);
        stage_some($urandom_range(4, 1), marker);
        end_transaction(1);
      end
      // No entries
      8: end_transaction($urandom_range(1));
      // A label that missed becomes live
      default: begin
        do index = $urandom_range(env.ilm_entries - 1, 16);
        while (committed_op.exists(index));
        stage_index(index, all_ops[$urandom_range(all_ops.size() - 1)], marker);
        end_transaction(1);
        working.push_back(index);
      end
    endcase
  endtask

  // CONTRACT VIOLATIONS

  function cal_tb_frame one_segment(int segment);
    cal_tb_frame frame;
    env.generator.min_len = 20;
    env.generator.force_tags = 0;
    env.generator.force_labels = 1;
    frame = env.generator.make(KIND_FORWARD, $urandom_range(32, 20));
    env.generator.min_len = 33;
    env.generator.force_tags = -1;
    env.generator.force_labels = -1;
    frame.start_segment = segment;
    return frame;
  endfunction

  task inject_contract();
    cal_tb_frame frame;
    case ($urandom_range(5))
      0: begin
        frame = env.generator.next();
        frame.start_segment = 3;
        env.driver.pending.push_back(frame);
        env.driver.pending.push_back(one_segment(1));
        env.driver.pending.push_back(one_segment(2));
        frame = env.generator.next();
        frame.start_segment = 3;
        frame.third_start = 1;
        env.driver.pending.push_back(frame);
      end
      1: begin
        frame = env.generator.make(env.generator.pick_kind(), $urandom_range(600, 100));
        frame.bad_empty_segment = $urandom_range(segments_of(frame) - 2, 1);
        env.driver.pending.push_back(frame);
      end
      // Segments without start sent while a cut frame is still open would continue that frame
      2: begin
        while (cut_frame != null && !(cut_frame.started && env.driver.open_frame != cut_frame)) @(env.ctl.cb);
        env.driver.add_orphans($urandom_range(5, 1), $urandom_range(1));
      end
      3: begin
        frame = env.generator.make(env.generator.pick_kind(), $urandom_range(900, 200));
        frame.cut_segments = $urandom_range(segments_of(frame) - 1, 1);
        env.driver.pending.push_back(frame);
        cut_frame = frame;
      end
      4: env.driver.pending.push_back(one_segment($urandom_range(3)));
      default: begin
        frame = env.generator.next();
        frame.pause_after = $urandom_range(segments_of(frame) > 1 ? segments_of(frame) - 1 : 1, 1);
        frame.pause_cycles = $urandom_range(300, 1);
        env.driver.pending.push_back(frame);
      end
    endcase
  endtask

  // EPOCHS

  function void traffic_mix(bit lossy_epoch);
    env.generator.reserved_percent = 4;
    env.generator.out_of_block_percent = 4;
    env.generator.ttl_percent = 4;
    env.generator.not_mpls_percent = 4;
    env.generator.payload_percent = 3;
    env.generator.miss_percent = lossy_epoch ? 0 : 5;
    env.generator.tag_depth_percent = lossy_epoch ? 0 : 1;
    env.generator.stack_depth_percent = lossy_epoch ? 0 : 1;
    env.generator.mac_error_percent = lossy_epoch ? 0 : 2;
    case ($urandom_range(3))
      0: env.generator.max_len = MAX_FRAME;
      1: env.generator.max_len = 1518;
      2: env.generator.max_len = 160;
      default: env.generator.max_len = 64;
    endcase
    env.driver.gap_percent = $urandom_range(3);
    env.driver.idle_percent = $urandom_range(2);
    case ($urandom_range(3))
      0, 1: env.driver.rate_gbps = 400.0;
      2: env.driver.rate_gbps = 300.0;
      default: env.driver.rate_gbps = 150.0;
    endcase

    // Where every loss is OVERFLOW the bus may also be filled above 400 Gb/s. The driver spends
    // wire credit on every start even at no rate, so the debt is cleared at each epoch.
    if (lossy_epoch && $urandom_range(3) == 0) env.driver.rate_gbps = 0.0;
    env.driver.credit = 0.0;
  endfunction

  task reset_in_traffic();
    bit [31:0] value;
    bit [1:0] resp;
    wait_cycles($urandom_range(300, 20));
    env.reset($urandom_range(12, 2), $urandom_range(1));
    env.axi.read(REG_ID, value, resp);
    if (resp != RESP_OKAY || value != ID_VALUE)
      env.scoreboard.fail($sformatf("first read after reset gave 0x%08h, response %0d", value, resp));
    resets_done++;
    forget_ilm();
    refresh_pool();
    env.wait_sweep();
    set_up_ilm();
  endtask

  // Drain, move what went missing to its allowed cause, and compare with the model
  task close_epoch(bit lossy_epoch, int overflow_before);
    bit [31:0] value;
    env.frames_to_send = 0;
    env.main_ready.release_all();
    env.punt_ready.release_all();
    settle();
    env.scoreboard.step(env.cycle);
    env.scoreboard.drain_end();
    if (lossy_epoch) begin
      env.axi.read_ok(REG_SEQ_NEXT, value);
      env.scoreboard.resync(value, env.scoreboard.lost_overflow - overflow_before);
    end
    env.scoreboard.may_overflow = 0;
    env.scoreboard.punt_may_overflow = 0;
    env.check_counters();
    env.commands.check_status();
  endtask

  task run_epoch(bit reset_now);
    bit lossy_epoch = !reset_now && $urandom_range(3) == 0;
    longint started = env.driver.frames_started;
    int overflow_before = env.scoreboard.lost_overflow;
    int punt_lost_before = env.scoreboard.lost_punt_overflow;
    int count = $urandom_range(2 * epoch_frames, epoch_frames / 2);
    longint epoch_start = env.cycle;
    traffic_mix(lossy_epoch);
    if (lossy_epoch) begin
      env.scoreboard.may_overflow = 1;
      env.main_ready.ready_percent = $urandom_range(95, 40);
      env.main_ready.stall_per_mille = $urandom_range(2);
      env.main_ready.stall_min = 50;
      env.main_ready.stall_max = 1500;
      lossy_epochs++;
    end else begin
      env.punt_ready.ready_percent = $urandom_range(3) == 0 ? 100 : $urandom_range(95, 10);
      env.punt_ready.stall_per_mille = $urandom_range(2);
      env.punt_ready.stall_min = 50;
      env.punt_ready.stall_max = 1500;
      env.scoreboard.punt_may_overflow = env.punt_ready.ready_percent < 100 || env.punt_ready.stall_per_mille > 0;
    end
    env.frames_to_send = 1_000_000;

    // Contract violations, a reset and most commands only where every outcome shows
    if (lossy_epoch) begin
      repeat ($urandom_range(2)) quiet_transaction();
    end else begin
      if ($urandom_range(99) < contract_percent)
        repeat ($urandom_range(4, 1)) begin
          wait_cycles($urandom_range(400));
          inject_contract();
        end
      repeat ($urandom_range(4, 1)) random_transaction();
      if (reset_now) reset_in_traffic();
    end
    while (env.driver.frames_started - started < count) @(env.ctl.cb);
    close_epoch(lossy_epoch, overflow_before);
    epochs++;
    $display("%s: epoch %0d%s%s: %0d frames in %0d cycles at %s, up to %0d bytes, lost %0d as OVERFLOW and %0d as PUNT_OVERFLOW",
             env.test_name, epochs, lossy_epoch ? " with out_ready random" : "", reset_now ? " with reset" : "",
             env.driver.frames_started - started, env.cycle - epoch_start,
             env.driver.rate_gbps > 0.0 ? $sformatf("%0.0f Gb/s", env.driver.rate_gbps) : "a full bus",
             env.generator.max_len, env.scoreboard.lost_overflow - overflow_before,
             env.scoreboard.lost_punt_overflow - punt_lost_before);
  endtask

  virtual task body();
    int reset_at[$];
    int hits[$];
    int planned;
    first_cycle = env.cycle;
    env.wait_sweep();
    set_up_ilm();
    planned = frames / epoch_frames;
    if (planned < 1) planned = 1;
    for (int i = 0; i < resets; i++) reset_at.push_back($urandom_range(planned - 1));
    for (int epoch = 0; env.driver.frames_started < frames || epoch < planned; epoch++) begin
      hits = reset_at.find_index() with (item == epoch);
      run_epoch(hits.size() > 0);
    end
    $display("%s: %0d epochs (%0d with out_ready random), %0d frames, %0d cycles, %0d resets cutting %0d frames in flight",
             env.test_name, epochs, lossy_epochs, env.driver.frames_started, env.cycle - first_cycle, resets_done,
             env.scoreboard.lost_to_reset);
    if (resets_done > 0 && env.scoreboard.lost_to_reset == 0) env.scoreboard.fail("no reset met a frame in flight");
    $display("%s: %0d transactions, %0d committed, %0d aborted, %0d with refusals or flags, %0d at the 256-entry limit",
             env.test_name, transactions, commits, aborts, refusals, limit_transactions);
  endtask
endclass

function automatic cal_tb_test cal_tb_create_random_test(string name, cal_tb_env env);
  cal_tb_punt_load_test punt_load;
  cal_tb_mix_random_test mix;
  case (name)
    "exc_punt_load": begin punt_load = new(env, 0); return punt_load; end
    "exc_punt_load_ready": begin punt_load = new(env, 1); return punt_load; end
    "mix_random": begin mix = new(env); return mix; end
    default: return null;
  endcase
endfunction
