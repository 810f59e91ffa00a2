// Unit testbench of the update engine with two replica models and numbered lookups.
module cal_update_tb;
  import cal_pkg::*;
  import cal_update_tb_pkg::*;

  parameter int unsigned ILM_ENTRIES = 4096;

  localparam int unsigned CTRL_WORDS = ILM_ENTRIES / CTRL_PER_WORD;
  localparam int unsigned KEY_DEPTH = 8;
  localparam int unsigned COMMIT_TARGET = 64;
  localparam int unsigned MAX_CYCLES = 2_000_000;
  localparam real CLOCK_MHZ = 533.0;

  logic clk;
  logic rst;

  cal_cmd_if cmd ();
  cal_ilm_wr_if wr0 ();
  cal_ilm_wr_if wr1 ();
  cal_epoch_if epoch ();

  cal_update_engine #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .cmd  (cmd.eng),
      .wr0  (wr0.eng),
      .wr1  (wr1.eng),
      .epoch(epoch.eng)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // CHECK COUNTS
  int unsigned checks;
  int unsigned failures;
  longint unsigned cycle;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 20) $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // TRAFFIC AND REPLICA SETTINGS
  int unsigned emit_percent;  // chance of each of two frames a cycle
  int unsigned ready_percent;  // chance a waiting key is ready for its lookup
  bit hold_pipe[2];  // keep a pipe's keys waiting
  int unsigned hot_percent;  // frames that pick a staged label
  logic [LABEL_W-1:0] hot_labels[$];

  // REPLICA MODELS
  logic [CTRL_WORD_W-1:0] rep_ctrl[2][CTRL_WORDS];
  cal_slot_t rep_slot[longint];
  cal_ilm_wr_t write_queue[2][$];

  function automatic longint slot_key(int p, int unsigned index, logic num);
    return (longint'(p) << 32) | (longint'(index) << 1) | longint'(num);
  endfunction

  function automatic void land_write(int p, cal_ilm_wr_t w);
    int unsigned word;
    word = int'(w.index) / CTRL_PER_WORD;
    check(int'(w.index) < ILM_ENTRIES, "write index outside the table");
    if (w.ctrl_we) rep_ctrl[p][word] = w.ctrl;
    if (w.slot_we) rep_slot[slot_key(p, w.index, w.slot_num)] = w.slot;
  endfunction

  // FRAMES AND THE REFERENCE VIEW
  typedef struct {
    int unsigned        seq;
    logic               epoch;
    logic [LABEL_W-1:0] base;
    logic [LABEL_W-1:0] label;
    int unsigned        generation;
  } frame_t;

  // content of one entry from a commit on
  typedef struct {
    int unsigned generation;
    cal_slot_t   slot;
  } version_t;

  frame_t key_fifo[2][$];
  int unsigned seq_count;
  int unsigned generation;  // commits seen since reset
  int unsigned boundary[$];  // boundary of each commit
  logic [LABEL_W-1:0] base_history[$];  // block base of each generation
  version_t history[int unsigned][$];
  logic [SEQ_W-1:0] rd_next[2];
  int unsigned lookups;
  int unsigned hits_checked;

  update_ref model;

  function automatic bit expected_slot(int unsigned index, int unsigned gen,
                                       output cal_slot_t slot);
    bit found;
    found = 1'b0;
    slot  = '0;
    if (history.exists(index)) begin
      for (int i = 0; i < history[index].size(); i++) begin
        if (history[index][i].generation <= gen) begin
          found = 1'b1;
          slot  = history[index][i].slot;
        end
      end
    end
    return found;
  endfunction

  // Slot selection of a replica with the frame epoch
  function automatic bit replica_read(int p, int unsigned index, logic frame_epoch,
                                      output cal_slot_t slot);
    cal_ctrl_word_t word;
    cal_ctrl_t ctrl;
    logic num;
    word = rep_ctrl[p][index/CTRL_PER_WORD];
    ctrl = word[index%CTRL_PER_WORD];
    slot = '0;
    if (ctrl.pend && ctrl.tag == frame_epoch) num = !ctrl.sel;
    else if (ctrl.live) num = ctrl.sel;
    else return 1'b0;
    if (!rep_slot.exists(slot_key(p, index, num))) return 1'b0;
    slot = rep_slot[slot_key(p, index, num)];
    return 1'b1;
  endfunction

  function automatic void do_lookup(int p, frame_t f, bit sweep);
    logic [LABEL_W:0] difference;
    int unsigned index;
    cal_slot_t got;
    cal_slot_t want;
    bit got_hit;
    bit want_hit;
    lookups++;
    check(f.epoch == f.generation[0], $sformatf(
          "frame %0d epoch %0d after %0d commits", f.seq, f.epoch, f.generation));
    check(f.base == base_history[f.generation], $sformatf(
          "frame %0d carries base %0d", f.seq, f.base));
    rd_next[p] = SEQ_W'(f.seq + 2);
    difference = {1'b0, f.label} - {1'b0, f.base};
    if (f.label < RESERVED_LABELS || difference[LABEL_W] || difference >= ILM_ENTRIES) return;
    index = difference;
    want_hit = expected_slot(index, f.generation, want);
    got_hit = sweep ? 1'b0 : replica_read(p, index, f.epoch, got);
    check(got_hit == want_hit && (!want_hit || got == want), $sformatf(
          "frame %0d (commit %0d) entry %0d pipe %0d: hit %0d nh %h, expected hit %0d nh %h",
          f.seq,
          f.generation,
          index,
          p,
          got_hit,
          got.nh,
          want_hit,
          want.nh
          ));
    hits_checked += want_hit;
  endfunction

  function automatic logic [LABEL_W-1:0] pick_label(logic [LABEL_W-1:0] base);
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < hot_percent && hot_labels.size() != 0)
      return hot_labels[$urandom_range(hot_labels.size()-1)];
    if (roll < hot_percent + 5) return LABEL_W'($urandom_range(RESERVED_LABELS - 1));
    if (roll < hot_percent + 10) return LABEL_W'($urandom);
    return base + LABEL_W'($urandom_range(ILM_ENTRIES - 1));
  endfunction

  // COMMAND DRIVER
  cal_cmd_t software[$];
  cal_cmd_t pushed[$];  // mirror of the command FIFO
  int unsigned push_percent;
  bit allow_refusal;
  bit push_full_sticky;
  bit auto_clear;  // software clears the sticky flag once the FIFO drains
  int unsigned refusals;
  int unsigned push_full_flags;

  // Pushes are driven on the falling edge, where full is settled for the cycle.
  always @(negedge clk) begin
    cmd.push    <= 1'b0;
    cmd.refused <= 1'b0;
    if (auto_clear && push_full_sticky && cmd.level == 0 && $urandom_range(9) == 0) begin
      push_full_sticky = 1'b0;
    end
    if (!rst && software.size() != 0 && $urandom_range(99) < push_percent) begin
      if (cmd.full || push_full_sticky) begin
        if (allow_refusal) begin
          cmd.refused <= 1'b1;
          push_full_sticky = 1'b1;
          refusals++;
          model.refused_push();
          void'(software.pop_front());
        end
      end else begin
        cmd.push <= 1'b1;
        cmd.cmd  <= software[0];
        model.apply(software[0]);
        pushed.push_back(software.pop_front());
      end
    end
  end

  // MEASUREMENTS
  int unsigned            sweep_cycles;
  int unsigned            sweep_pushes;
  longint unsigned        head_cycle;
  longint unsigned        final_cycle;  // previous transaction retired or aborted
  longint unsigned        commit_start;
  int unsigned            commit_latency_max;
  int unsigned            commits_seen;
  int unsigned            aborts_seen;
  longint unsigned        retired_at;
  logic                   prev_tag;
  logic            [31:0] prev_open_id;
  cal_txn_state_e         prev_state;
  int unsigned            latch_check;  // boundary to compare next cycle
  bit                     latch_pending;

  // CYCLE MODEL
  always @(posedge clk) begin
    bit sweep;
    bit slot_due;
    bit ready;
    int unsigned n;
    int p;
    frame_t f;
    txn_end t;
    cycle++;
    if (rst) begin
      for (int q = 0; q < 2; q++) begin
        write_queue[q].delete();
        key_fifo[q].delete();
        rd_next[q] = SEQ_W'(q);
      end
      seq_count  = 0;
      generation = 0;
      boundary.delete();
      base_history.delete();
      base_history.push_back('0);
      history.delete();
      prev_tag = 1'b0;
      prev_open_id = '0;
      prev_state = TXN_NONE;
      pushed.delete();
      latch_pending = 1'b0;
      head_cycle = cycle + 1;
      final_cycle = 0;
      commit_start = 0;
      sweep_cycles = 0;
      sweep_pushes = 0;
      wr0.ready <= 1'b1;
      wr1.ready <= 1'b1;
      wr0.idle <= 1'b1;
      wr1.idle <= 1'b1;
      epoch.seq_next <= '0;
      epoch.rd_next <= {SEQ_W'(1), SEQ_W'(0)};
    end else begin
      sweep = wr0.sweep;

      // boundary latched the cycle after the flip
      if (latch_pending) begin
        check(cmd.last_boundary == SEQ_W'(latch_check), $sformatf(
              "boundary %0d, expected %0d", cmd.last_boundary, latch_check));
        latch_pending = 1'b0;
      end

      // TRANSACTION ENDS
      if (cmd.open_id != prev_open_id) begin
        check(cmd.open_id == prev_open_id + 1, "transaction identifier skipped");
        check(cmd.last_id == prev_open_id, "last identifier is not the ended transaction");
        if (model.ends.size() == 0) begin
          check(1'b0, "transaction ended with none expected");
        end else begin
          t = model.ends.pop_front();
          if (epoch.tag != prev_tag) begin
            check(t.commit, "commit of a transaction that should abort");
            check(cmd.last_state == TXN_COMMITTED, "state after commit");
            commits_seen++;
            generation++;
            boundary.push_back(seq_count);
            latch_check   = seq_count;
            latch_pending = 1'b1;
            base_history.push_back(t.has_block ? t.base : base_history[generation-1]);
            check(epoch.base == base_history[generation], "block base after commit");
            foreach (t.index[i]) begin
              version_t v;
              v.generation = generation;
              v.slot = t.slot[i];
              history[t.index[i]].push_back(v);
            end
            if (commit_start != 0) begin
              if (cycle - commit_start > commit_latency_max)
                commit_latency_max = int'(cycle - commit_start);
              check(cycle - commit_start <= COMMIT_TARGET, $sformatf(
                    "commit effective after %0d cycles", cycle - commit_start));
            end
          end else begin
            check(!t.commit, "abort of a transaction that should commit");
            check(cmd.last_state == TXN_ABORTED, "state after abort");
            aborts_seen++;
            final_cycle = cycle;
          end
        end
      end else begin
        check(epoch.tag == prev_tag, "tag flipped without a transaction end");
      end
      if (cmd.last_state == TXN_RETIRED && prev_state != TXN_RETIRED) begin
        final_cycle = cycle;
        retired_at  = cycle;
      end
      prev_tag = epoch.tag;
      prev_open_id = cmd.open_id;
      prev_state = cmd.last_state;

      // ERRORS
      for (int b = 0; b < ERR_FLAGS_W; b++) begin
        if (cmd.err_set[b]) begin
          if (b == ERR_PUSH_FULL) begin
            push_full_flags++;
          end else if (model.errors.size() == 0) begin
            check(1'b0, $sformatf("error bit %0d with none expected", b));
          end else begin
            check(model.errors[0] == b, $sformatf("error bit %0d, expected %0d", b, model.errors[0]
                  ));
            void'(model.errors.pop_front());
          end
        end
      end

      // COMMAND FIFO HEAD, for the commit latency
      if (u_dut.u_core.pop) begin
        if (pushed.size() != 0) begin
          if (pushed[0].opcode == CMD_COMMIT) begin
            commit_start = (head_cycle > final_cycle) ? head_cycle : final_cycle;
          end
          void'(pushed.pop_front());
        end
        head_cycle = cycle + 1;
      end
      if (cmd.push && !u_dut.u_core.head_valid) head_cycle = cycle + 1;

      // REPLICAS: one lookup or one write each, as the write slot rule allows
      if (sweep) sweep_cycles++;
      if (sweep && wr0.valid) sweep_pushes++;
      slot_due = (cycle % WRITE_SLOT_PERIOD) == 0;
      for (int q = 0; q < 2; q++) begin
        ready = key_fifo[q].size() != 0 && !hold_pipe[q] && $urandom_range(99) < ready_percent;
        if (write_queue[q].size() != 0 && (!ready || slot_due || sweep)) begin
          land_write(q, write_queue[q].pop_front());
          if (sweep && ready) do_lookup(q, key_fifo[q].pop_front(), 1'b1);
        end else if (ready) begin
          do_lookup(q, key_fifo[q].pop_front(), sweep);
        end
      end

      // PUSHES FROM THE ENGINE
      check(wr0.valid == wr1.valid, "writes pushed to one replica only");
      if (wr0.valid) begin
        check(write_queue[0].size() < WRITE_QUEUE_DEPTH + 1, "push into a full write queue");
        write_queue[0].push_back(wr0.wr);
      end
      if (wr1.valid) write_queue[1].push_back(wr1.wr);

      // INGRESS: two descriptors a cycle at most, numbered in order
      n = 0;
      for (int i = 0; i < 2; i++) begin
        if ($urandom_range(99) < emit_percent) n++;
      end
      for (int i = 0; i < n; i++) begin
        p = seq_count % 2;
        if (key_fifo[p].size() >= KEY_DEPTH) break;
        f.seq = seq_count;
        f.epoch = epoch.tag;
        f.base = epoch.base;
        f.label = pick_label(epoch.base);
        f.generation = generation;
        key_fifo[p].push_back(f);
        seq_count++;
      end

      wr0.ready <= write_queue[0].size() < WRITE_QUEUE_DEPTH;
      wr1.ready <= write_queue[1].size() < WRITE_QUEUE_DEPTH;
      wr0.idle <= write_queue[0].size() == 0;
      wr1.idle <= write_queue[1].size() == 0;
      epoch.seq_next <= SEQ_W'(seq_count);
      epoch.rd_next <= {rd_next[1], rd_next[0]};
    end
  end

  // TEST STEPS
  task automatic run_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic apply_reset(int unsigned n);
    rst = 1'b1;
    run_cycles(n);
    @(negedge clk);
    rst = 1'b0;
    model.reset();
    software.delete();
    push_full_sticky = 1'b0;
  endtask

  task automatic send(cal_cmd_t c);
    software.push_back(c);
  endtask

  task automatic stage(logic [LABEL_W-1:0] label);
    send(stage_cmd(label, 16'($urandom)));
    hot_labels.push_back(label);
    if (hot_labels.size() > 64) void'(hot_labels.pop_front());
  endtask

  // Wait until every command ran and the last transaction is settled
  task automatic wait_quiet(int unsigned limit = 200_000);
    int unsigned waited;
    waited = 0;
    while ((software.size() != 0 || cmd.level != 0 || model.ends.size() != 0
            || cmd.last_state == TXN_COMMITTED || cmd.sweep_busy) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    run_cycles(4);
    check(waited < limit, "engine did not settle");
  endtask

  task automatic check_status();
    check(cmd.open_count == TXN_COUNT_W'(model.order.size()), $sformatf(
          "open count %0d, expected %0d", cmd.open_count, model.order.size()));
    check(cmd.open_poisoned == model.poisoned, "open poisoned flag");
    check(cmd.open_block == model.has_block, "open block flag");
    check(cmd.open_id == model.ended, $sformatf(
          "open id %0d, expected %0d", cmd.open_id, model.ended));
    check(cmd.base == model.committed_base, "committed base");
    check(epoch.base == model.committed_base, "epoch base");
    check(model.errors.size() == 0, $sformatf("%0d expected errors not flagged", model.errors.size()
          ));
    check(push_full_flags == refusals, "refused pushes and their flags");
  endtask

  task automatic commit_txn();
    send(op_cmd(CMD_COMMIT));
  endtask

  function automatic logic [LABEL_W-1:0] label_at(int unsigned index);
    return model.committed_base + LABEL_W'(index);
  endfunction

  // TESTS

  // Commands wait in the FIFO through the sweep, which takes every cycle.
  task automatic test_sweep();
    for (int w = 0; w < CTRL_WORDS; w++) rep_ctrl[0][w] = $urandom;
    for (int w = 0; w < CTRL_WORDS; w++) rep_ctrl[1][w] = $urandom;
    apply_reset(3);
    push_percent = 100;
    for (int i = 0; i < 6; i++) stage(label_at(16 + i));
    commit_txn();
    run_cycles(20);
    check(cmd.sweep_busy, "sweep not running after reset");
    check(cmd.level == 7, $sformatf("commands pushed during the sweep: level %0d", cmd.level));
    wait (!cmd.sweep_busy);
    check(sweep_pushes == CTRL_WORDS, $sformatf("sweep wrote %0d words", sweep_pushes));
    check(sweep_cycles <= CTRL_WORDS + 4, $sformatf("sweep took %0d cycles", sweep_cycles));
    for (int w = 0; w < CTRL_WORDS; w++) begin
      check(rep_ctrl[0][w] == '0 && rep_ctrl[1][w] == '0, "control word left uncleared");
    end
    $display("MEASURE sweep %0d cycles, %0d writes, at ILM_ENTRIES %0d", sweep_cycles,
             sweep_pushes, ILM_ENTRIES);
    wait_quiet();
    check_status();
  endtask

  // Stage, restage, commit, BLOCK then stage, refusals, abort.
  task automatic test_directed();
    apply_reset(3);
    wait (!cmd.sweep_busy);
    stage(label_at(20));
    stage(label_at(21));
    stage(label_at(20));
    commit_txn();
    wait_quiet();
    check_status();
    check(cmd.last_state == TXN_RETIRED, "first transaction retired");

    // BLOCK then stage and commit
    send(block_cmd(LABEL_W'(1000)));
    stage(LABEL_W'(1000 + 25));
    stage(LABEL_W'(1000 + 26));
    commit_txn();
    wait_quiet();
    check_status();

    // refusals poison the transaction and its commit aborts
    stage(LABEL_W'(5));
    stage(LABEL_W'(1030));
    commit_txn();
    stage(LABEL_W'(999));
    commit_txn();
    stage(LABEL_W'(1000 + ILM_ENTRIES));
    commit_txn();
    stage(LABEL_W'(1040));
    send(block_cmd(LABEL_W'(2000)));
    stage(LABEL_W'(1041));
    commit_txn();
    wait_quiet();
    check_status();

    // ABORT and a bad opcode
    stage(LABEL_W'(1050));
    stage(LABEL_W'(1051));
    send(op_cmd(cal_cmd_op_e'(4'd9)));
    send(op_cmd(CMD_ABORT));
    stage(LABEL_W'(1050));
    send(op_cmd(CMD_NOP));
    commit_txn();
    wait_quiet();
    check_status();

    // an empty commit and a BLOCK alone
    commit_txn();
    send(block_cmd(LABEL_W'(64)));
    commit_txn();
    wait_quiet();
    check_status();
  endtask

  // The 257th distinct entry is refused and the transaction aborts.
  task automatic test_limit();
    apply_reset(3);
    wait (!cmd.sweep_busy);
    for (int i = 0; i < TXN_MAX_ENTRIES; i++) stage(label_at(16 + i));
    stage(label_at(16));
    stage(label_at(16 + TXN_MAX_ENTRIES));
    stage(label_at(16 + 1));
    commit_txn();
    for (int i = 0; i < 4; i++) stage(label_at(16 + 2 * i));
    commit_txn();
    wait_quiet();
    check_status();
  endtask

  // Two back-to-back transactions of 256 entries under full traffic.
  task automatic test_back_to_back();
    longint unsigned start;
    longint unsigned stop;
    real rate;
    apply_reset(3);
    wait (!cmd.sweep_busy);
    emit_percent = 100;
    ready_percent = 100;
    start = cycle;
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < TXN_MAX_ENTRIES; i++)
      stage(label_at(16 + (i * 7 + t * 3) % (ILM_ENTRIES - 16)));
      commit_txn();
    end
    wait_quiet(400_000);
    stop = cycle;
    rate = 2.0 * TXN_MAX_ENTRIES * CLOCK_MHZ / real'(stop - start);
    $display(
        "MEASURE update rate %0.1f M slot writes/s under full traffic (%0d cycles for 512 entries)",
        rate, stop - start);
    check(rate >= 10.0, "update rate below 10 M slot writes/s");
    check_status();
  endtask

  // Small transactions under full traffic, for the rate with the commit wait.
  task automatic test_small_rate();
    longint unsigned start;
    real rate;
    apply_reset(3);
    wait (!cmd.sweep_busy);
    emit_percent = 100;
    ready_percent = 100;
    start = cycle;
    for (int t = 0; t < 16; t++) begin
      for (int i = 0; i < 4; i++) stage(label_at(16 + $urandom_range(63)));
      commit_txn();
    end
    wait_quiet(400_000);
    rate = 64.0 * CLOCK_MHZ / real'(cycle - start);
    $display("MEASURE update rate %0.1f M slot writes/s in transactions of 4 entries", rate);
    check_status();
  endtask

  // Entries of the committed transaction restaged while it retires.
  task automatic test_overlap();
    apply_reset(3);
    wait (!cmd.sweep_busy);
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 40; i++) stage(label_at(16 + ((i + round * 5) % 48)));
      commit_txn();
    end
    send(block_cmd(LABEL_W'(300)));
    for (int i = 0; i < 20; i++) stage(LABEL_W'(300 + 16 + i));
    commit_txn();
    for (int i = 0; i < 20; i++) stage(LABEL_W'(300 + 16 + 2 * i));
    commit_txn();
    wait_quiet();
    check_status();
  endtask

  // Commands refused at a full FIFO poison the transaction after the tail.
  task automatic test_full();
    apply_reset(3);
    wait (!cmd.sweep_busy);
    allow_refusal = 1'b1;
    hold_pipe[0]  = 1'b1;
    stage(label_at(30));
    commit_txn();
    for (int i = 0; i < CMD_FIFO_DEPTH - 2; i++) stage(label_at(40 + i));
    commit_txn();
    stage(label_at(70));
    stage(label_at(71));
    commit_txn();
    run_cycles(200);
    hold_pipe[0] = 1'b0;
    wait_quiet();
    push_full_sticky = 1'b0;
    check(refusals != 0, "no push was refused");
    stage(label_at(80));
    commit_txn();
    wait_quiet();
    // refusal with an empty FIFO poisons the open transaction directly
    push_full_sticky = 1'b1;
    stage(label_at(90));
    wait (software.size() == 0);
    push_full_sticky = 1'b0;
    stage(label_at(91));
    commit_txn();
    wait_quiet();
    allow_refusal = 1'b0;
    check_status();
  endtask

  // Each counterexample of the Murphi models as a directed case.
  task automatic test_murphi();
    apply_reset(3);
    wait (!cmd.sweep_busy);
    hot_percent  = 90;

    // empty commit, then a stage of an entry read by a frame admitted before it
    hold_pipe[0] = 1'b1;
    hold_pipe[1] = 1'b1;
    hot_labels.push_back(label_at(40));
    run_cycles(10);
    commit_txn();
    stage(label_at(40));
    run_cycles(100);
    check(cmd.open_count == 0, "stage ran before the boundary passed");
    hold_pipe[0] = 1'b0;
    hold_pipe[1] = 1'b0;
    commit_txn();
    wait_quiet();

    // stage then commit while the stage write waits in the queues
    ready_percent = 100;
    emit_percent  = 100;
    stage(label_at(41));
    commit_txn();
    wait_quiet();

    // fold of an entry whose transaction is retiring, then commit
    for (int i = 0; i < 30; i++) stage(label_at(50 + i));
    commit_txn();
    for (int i = 0; i < 30; i++) stage(label_at(79 - i));
    commit_txn();
    wait_quiet();

    // abort of a transaction holding a folded entry
    for (int i = 0; i < 10; i++) stage(label_at(90 + i));
    commit_txn();
    stage(label_at(99));
    stage(label_at(100));
    send(op_cmd(CMD_ABORT));
    stage(label_at(99));
    commit_txn();
    wait_quiet();

    // frames numbered in the flip cycle are below the boundary; every frame
    // reads one entry and lookups lag, so such a frame often reads after retire
    hot_labels.delete();
    hot_labels.push_back(label_at(120));
    hot_percent   = 100;
    emit_percent  = 100;
    ready_percent = 35;
    for (int i = 0; i < 40; i++) begin
      send(stage_cmd(label_at(120), 16'($urandom)));
      commit_txn();
    end
    wait_quiet();
    hot_percent   = 90;
    ready_percent = 100;

    // boundary passes only when both pipes read past it
    hold_pipe[1]  = 1'b1;
    stage(label_at(110));
    commit_txn();
    stage(label_at(110));
    run_cycles(300);
    check(cmd.last_state == TXN_COMMITTED, "retire ran with pipe 1 behind the boundary");
    hold_pipe[1] = 1'b0;
    commit_txn();
    wait_quiet();
    check_status();
  endtask

  // Random commands, traffic and backpressure.
  task automatic test_random(int unsigned rounds);
    logic [LABEL_W-1:0] base_plan;
    apply_reset(3);
    wait (!cmd.sweep_busy);
    auto_clear = 1'b1;
    base_plan  = '0;
    for (int r = 0; r < rounds; r++) begin
      allow_refusal = $urandom_range(4) == 0;
      emit_percent  = $urandom_range(20, 100);
      ready_percent = $urandom_range(30, 100);
      push_percent  = $urandom_range(10, 100);
      if ($urandom_range(3) == 0) begin
        base_plan = LABEL_W'($urandom_range(0, 2000));
        send(block_cmd(base_plan));
      end
      for (int i = $urandom_range(0, 40); i > 0; i--) begin
        case ($urandom_range(
            199
        ))
          0: send(stage_cmd(LABEL_W'($urandom_range(15)), 16'($urandom)));
          1: send(stage_cmd(LABEL_W'($urandom), 16'($urandom)));
          2, 3: send(op_cmd(CMD_ABORT));
          4: send(block_cmd(LABEL_W'($urandom_range(0, 2000))));
          default: stage(base_plan + LABEL_W'(16 + $urandom_range(200)));
        endcase
      end
      commit_txn();
      if ($urandom_range(4) == 0) begin
        run_cycles($urandom_range(200));
        hold_pipe[$urandom_range(1)] = 1'b1;
        run_cycles($urandom_range(100));
        hold_pipe[0] = 1'b0;
        hold_pipe[1] = 1'b0;
      end
      if ($urandom_range(7) == 0) begin
        wait_quiet();
        push_full_sticky = 1'b0;
        check_status();
      end
    end
    wait_quiet();
    push_full_sticky = 1'b0;
    allow_refusal = 1'b0;
    auto_clear = 1'b0;
    check_status();
  endtask

  // Reset while commands and traffic run, then a command right after.
  task automatic test_reset();
    test_random(6);
    for (int i = 0; i < 50; i++) stage(label_at(16 + i));
    commit_txn();
    run_cycles($urandom_range(50, 400) + CTRL_WORDS);
    apply_reset(2);
    stage(label_at(20));
    commit_txn();
    wait_quiet();
    check_status();
    test_random(6);
  endtask

  // MAIN
  string test_name;

  initial begin
    rst = 1'b1;
    cmd.push = 1'b0;
    cmd.refused = 1'b0;
    cmd.cmd = '0;
    model = new(ILM_ENTRIES);
    emit_percent = 60;
    ready_percent = 70;
    push_percent = 50;
    hot_percent = 60;
    allow_refusal = 1'b0;
    auto_clear = 1'b0;
    hold_pipe[0] = 1'b0;
    hold_pipe[1] = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    fork
      begin
        run_cycles(MAX_CYCLES);
        check(1'b0, "test ran out of cycles");
        $display("FAIL %s: out of cycles", test_name);
        $fatal(1, "update unit test hung");
      end
    join_none
    case (test_name)
      "sweep": test_sweep();
      "directed": test_directed();
      "limit": test_limit();
      "back_to_back": test_back_to_back();
      "small_rate": test_small_rate();
      "overlap": test_overlap();
      "full": test_full();
      "murphi": test_murphi();
      "random": test_random(40);
      "reset": test_reset();
      default: check(1'b0, {"unknown test ", test_name});
    endcase
    $display("MEASURE commit latency at most %0d cycles over %0d commits, %0d aborts",
             commit_latency_max, commits_seen, aborts_seen);
    $display("%s update_%s: %0d checks, %0d failures, %0d lookups, %0d hits checked",
             failures == 0 ? "PASS" : "FAIL", test_name, checks, failures, lookups, hits_checked);
    if (failures != 0) $fatal(1, "update unit test failed");
    $finish;
  end

endmodule
