// Unit testbench of the resolver's update engine with two replica queue models and numbered reads.
module cal_nhr_update_tb;
  import cal_pkg::*;
  import cal_nhr_pkg::*;
  import cal_nhr_update_tb_pkg::*;

  parameter int unsigned NH_ENTRIES = 4096;
  parameter int unsigned BUCKETS = 4096;
  parameter int unsigned PATHS = 2048;

  localparam int unsigned CTRL_WORDS = NH_ENTRIES / CTRL_PER_WORD;
  localparam int unsigned TABLE_WORDS = (BUCKETS > PATHS) ? BUCKETS : PATHS;
  localparam int unsigned SWEEP_WORDS = (TABLE_WORDS > CTRL_WORDS) ? TABLE_WORDS : CTRL_WORDS;
  localparam int unsigned KEY_DEPTH = 8;
  localparam int unsigned COMMIT_TARGET = 64;
  localparam int unsigned SLOT_PERIOD = 16;
  localparam real CLOCK_MHZ = 533.0;

  logic clk;
  logic rst;

  cal_nhr_cmd_if cmd ();
  cal_nhr_wr_if wr0 ();
  cal_nhr_wr_if wr1 ();
  cal_epoch_if epoch ();
  cal_nhr_prot_if prot ();

  cal_nhr_update #(
      .NH_ENTRIES(NH_ENTRIES),
      .BUCKETS   (BUCKETS),
      .PATHS     (PATHS)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .cmd  (cmd.eng),
      .wr0  (wr0.eng),
      .wr1  (wr1.eng),
      .epoch(epoch.eng),
      .prot (prot.eng)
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

  // SETTINGS
  int unsigned emit_percent;  // chance of each of two frames a cycle
  int unsigned read_percent;  // chance a waiting frame reads this cycle
  int unsigned land_percent;  // chance a queued write lands outside its slot
  int unsigned queue_depth[2];
  int unsigned event_percent;  // protection events a cycle, on groups 0 to 7
  bit hold_pipe[2];
  int unsigned hot_percent;
  int unsigned hot_nh[$];

  // REPLICA MODELS
  typedef struct {
    nhr_wr_t     wr;
    bit          command;    // made by a command, not by the sweep or a pass
    int unsigned pushed_at;
  } queued_t;

  logic [CTRL_WORD_W-1:0] rep_ctrl[2][CTRL_WORDS];
  nhr_slot_t rep_slot[2][2][NH_ENTRIES];
  nhr_bucket_t rep_bucket[2][BUCKETS];
  nhr_path_t rep_path[2][PATHS];
  queued_t write_queue[2][$];
  int unsigned landed_writes[2];  // data writes of commands landed, in order
  int unsigned sweep_writes[3];  // control words, buckets and paths cleared

  nhr_update_ref model;

  function automatic bit is_data_write(nhr_wr_t w);
    return w.slot_we || w.bucket_we || w.path_we;
  endfunction

  // Every data write must be the next one the commands made, in command order.
  function automatic void land_write(int p, queued_t q);
    nhr_wr_t w;
    data_write_t want;
    w = q.wr;
    if (w.ctrl_we) begin
      check(int'(w.nh_index) < NH_ENTRIES, "control write outside the NH table");
      rep_ctrl[p][int'(w.nh_index)/CTRL_PER_WORD] = w.ctrl;
    end
    if (w.slot_we) rep_slot[p][w.slot_num][int'(w.nh_index)%NH_ENTRIES] = w.slot;
    if (w.bucket_we) begin
      check(int'(w.bucket_index) < BUCKETS, "bucket write outside the table");
      rep_bucket[p][int'(w.bucket_index)%BUCKETS] = w.bucket;
    end
    if (w.path_we) begin
      check(int'(w.path_index) < PATHS, "path write outside the table");
      rep_path[p][int'(w.path_index)%PATHS] = w.path;
    end
    if (!q.command) return;
    if (landed_writes[p] >= model.writes.size()) begin
      check(1'b0, $sformatf("replica %0d: data write with none expected", p));
      return;
    end
    want = model.writes[landed_writes[p]];
    case (want.kind)
      W_STAGE:
      check(
          w.slot_we && !w.bucket_we && !w.path_we && int'(w.nh_index) == want.index &&
              w.slot == want.slot,
          $sformatf("replica %0d write %0d: expected stage of %0d", p, landed_writes[p], want.index
          ));
      W_BUCKET:
      check(
          w.bucket_we && !w.slot_we && !w.path_we && int'(w.bucket_index) == want.index &&
              w.bucket == want.bucket,
          $sformatf("replica %0d write %0d: expected bucket %0d", p, landed_writes[p], want.index));
      default:
      check(
          w.path_we && !w.slot_we && !w.bucket_we && int'(w.path_index) == want.index &&
              w.path == want.path,
          $sformatf("replica %0d write %0d: expected path %0d", p, landed_writes[p], want.index));
    endcase
    landed_writes[p]++;
  endfunction

  // FRAMES AND THE REFERENCE VIEW
  typedef struct {
    int unsigned seq;
    logic        epoch;
    int unsigned nh;
    int unsigned generation;
  } frame_t;

  typedef struct {
    int unsigned generation;
    nhr_slot_t   slot;
  } version_t;

  frame_t pipe_queue[2][$];
  int unsigned seq_count;
  int unsigned generation;
  int unsigned boundary[$];
  version_t history[int unsigned][$];
  logic [SEQ_W-1:0] rd_next[2];
  int unsigned reads;
  int unsigned hits_checked;

  function automatic bit expected_slot(int unsigned nh, int unsigned gen, output nhr_slot_t slot);
    bit found;
    found = 1'b0;
    slot  = '0;
    if (history.exists(nh)) begin
      foreach (history[nh][i]) begin
        if (history[nh][i].generation <= gen) begin
          found = 1'b1;
          slot  = history[nh][i].slot;
        end
      end
    end
    return found;
  endfunction

  // Slot choice by the frame's epoch, as the specification gives it
  function automatic bit replica_read(int p, int unsigned nh, logic frame_epoch,
                                      output nhr_slot_t slot);
    cal_ctrl_word_t word;
    cal_ctrl_t ctrl;
    logic num;
    word = rep_ctrl[p][nh/CTRL_PER_WORD];
    ctrl = word[nh%CTRL_PER_WORD];
    slot = '0;
    if (ctrl.pend && ctrl.tag == frame_epoch) num = !ctrl.sel;
    else if (ctrl.live) num = ctrl.sel;
    else return 1'b0;
    slot = rep_slot[p][num][nh];
    return 1'b1;
  endfunction

  function automatic void do_read(int p, frame_t f, bit sweep);
    nhr_slot_t got;
    nhr_slot_t want;
    bit got_hit;
    bit want_hit;
    reads++;
    check(f.epoch == f.generation[0], $sformatf(
          "frame %0d epoch %0d after %0d commits", f.seq, f.epoch, f.generation));
    rd_next[p] = SEQ_W'(f.seq + 2);
    want_hit = expected_slot(f.nh, f.generation, want);
    got_hit = sweep ? 1'b0 : replica_read(p, f.nh, f.epoch, got);
    check(got_hit == want_hit && (!want_hit || got == want), $sformatf(
          "frame %0d (commit %0d) next hop %0d pipe %0d: hit %0d %h, expected hit %0d %h",
          f.seq,
          f.generation,
          f.nh,
          p,
          got_hit,
          got,
          want_hit,
          want
          ));
    hits_checked += want_hit;
  endfunction

  function automatic int unsigned pick_nh();
    if ($urandom_range(99) < hot_percent && hot_nh.size() != 0)
      return hot_nh[$urandom_range(hot_nh.size()-1)];
    return $urandom_range(NH_ENTRIES - 1);
  endfunction

  // PROTECTION RESPONDER
  logic [GROUPS-1:0] down;
  logic [GROUPS-1:0] flags;
  logic event_now;
  logic [GROUP_W-1:0] event_group;
  int unsigned prot_seen;
  int unsigned up_refusals;

  always_comb begin
    prot.cmd_refused = prot.cmd_valid && prot.cmd_up &&
        (flags[prot.cmd_group] || (event_now && event_group == prot.cmd_group));
  end

  // COMMAND DRIVER
  nhr_cmd_t software[$];
  nhr_cmd_t pushed[$];
  int unsigned push_percent;
  bit allow_refusal;
  bit push_full_sticky;
  bit auto_clear;
  int unsigned refusals;
  int unsigned push_full_flags;

  always @(negedge clk) begin
    cmd.push    <= 1'b0;
    cmd.refused <= 1'b0;
    event_now   <= 1'b0;
    if (!rst && $urandom_range(999) < event_percent) begin
      event_now   <= 1'b1;
      event_group <= GROUP_W'($urandom_range(7));
    end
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
  int unsigned sweep_cycles;
  longint unsigned head_cycle;
  longint unsigned final_cycle;
  longint unsigned commit_start;
  int unsigned commit_latency_max;
  int unsigned commits_seen;
  int unsigned aborts_seen;
  int unsigned retires_seen;
  logic prev_tag;
  logic [31:0] prev_open_id;
  cal_txn_state_e prev_state;
  int unsigned latch_check;
  bit latch_pending;
  int unsigned level_zero_cycles;

  // CYCLE MODEL
  always @(posedge clk) begin
    bit sweep;
    bit slot_due;
    bit ready;
    int unsigned n;
    int p;
    frame_t f;
    txn_end_t t;
    queued_t q;
    int unsigned outstanding;
    cycle++;
    if (rst) begin
      for (int r = 0; r < 2; r++) begin
        write_queue[r].delete();
        pipe_queue[r].delete();
        rd_next[r] = SEQ_W'(r);
        landed_writes[r] = 0;
      end
      for (int i = 0; i < 3; i++) sweep_writes[i] = 0;
      seq_count  = 0;
      generation = 0;
      boundary.delete();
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
      down = '1;
      flags = '0;
      wr0.ready <= 1'b1;
      wr1.ready <= 1'b1;
      wr0.idle <= 1'b1;
      wr1.idle <= 1'b1;
      epoch.seq_next <= '0;
      epoch.rd_next <= {SEQ_W'(1), SEQ_W'(0)};
    end else begin
      sweep = wr0.sweep;

      // LEVEL: zero only once every command write has landed in both replicas
      if (cmd.level == 0) begin
        level_zero_cycles++;
        outstanding = 0;
        for (int r = 0; r < 2; r++) begin
          foreach (write_queue[r][i]) outstanding += write_queue[r][i].command;
        end
        check(outstanding == 0, $sformatf(
              "level zero with %0d command writes still queued", outstanding));
      end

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

      // RETIRED: every frame numbered below the boundary has read in both pipes
      if (cmd.last_state == TXN_RETIRED && prev_state != TXN_RETIRED) begin
        check(boundary.size() != 0, "RETIRED with no commit");
        retires_seen++;
        final_cycle = cycle;
        for (int r = 0; r < 2; r++) begin
          foreach (pipe_queue[r][i]) begin
            check(pipe_queue[r][i].seq >= boundary[$], $sformatf(
                  "RETIRED at boundary %0d while frame %0d has not read",
                  boundary[$],
                  pipe_queue[r][i].seq
                  ));
          end
        end
        for (int r = 0; r < 2; r++) begin
          foreach (write_queue[r][i]) begin
            check(write_queue[r][i].command || write_queue[r][i].wr.slot_we, $sformatf(
                  "RETIRED with a retire write still queued in replica %0d", r));
          end
        end
      end
      prev_tag = epoch.tag;
      prev_open_id = cmd.open_id;
      prev_state = cmd.last_state;

      // ERRORS
      for (int b = 0; b < NHR_ERR_FLAGS_W; b++) begin
        if (cmd.err_set[b]) begin
          if (b == NERR_PUSH_FULL) begin
            push_full_flags++;
          end else if (model.errors.size() == 0) begin
            check(1'b0, $sformatf("error bit %0d with none expected", b));
          end else begin
            check(model.errors[0].bit_index == b && !model.errors[0].up_pending, $sformatf(
                  "error bit %0d, expected %0d", b, model.errors[0].bit_index));
            void'(model.errors.pop_front());
          end
        end
      end

      // PROTECTION COMMANDS, after every earlier write landed in both replicas
      if (prot.cmd_valid) begin
        prot_cmd_t pc;
        prot_seen++;
        if (model.prot_cmds.size() == 0) begin
          check(1'b0, "protection command with none expected");
        end else begin
          pc = model.prot_cmds.pop_front();
          check(prot.cmd_up == pc.up && int'(prot.cmd_group) == pc.group, $sformatf(
                "protection command %0d on group %0d, expected %0d on %0d",
                prot.cmd_up,
                prot.cmd_group,
                pc.up,
                pc.group
                ));
          check(landed_writes[0] == pc.writes_before && landed_writes[1] == pc.writes_before,
                $sformatf(
                "protection command after %0d and %0d writes, expected %0d",
                landed_writes[0],
                landed_writes[1],
                pc.writes_before
                ));
          if (pc.up) begin
            foreach (model.errors[i]) begin
              if (model.errors[i].up_pending) begin
                if (prot.cmd_refused) begin
                  model.errors[i].up_pending = 1'b0;
                  up_refusals++;
                end else begin
                  model.errors.delete(i);
                end
                break;
              end
            end
          end
        end
        if (!prot.cmd_up) down[prot.cmd_group] = 1'b1;
        else if (!prot.cmd_refused) down[prot.cmd_group] = 1'b0;
      end
      if (event_now) begin
        down[event_group]  = 1'b1;
        flags[event_group] = 1'b1;
      end
      // software clears a flag now and then, as at the start of a hold-down
      if ($urandom_range(99) < 3) flags[$urandom_range(7)] = 1'b0;

      // COMMAND FIFO HEAD, for the commit latency
      if (u_dut.u_core.pop) begin
        if (pushed.size() != 0) begin
          if (pushed[0][127:124] == NCMD_COMMIT) begin
            commit_start = (head_cycle > final_cycle) ? head_cycle : final_cycle;
          end
          void'(pushed.pop_front());
        end
        head_cycle = cycle + 1;
      end
      if (cmd.push && !u_dut.u_core.head_valid) head_cycle = cycle + 1;

      // REPLICAS: one read or one write each, as the write slot rule allows
      if (sweep) sweep_cycles++;
      slot_due = (cycle % SLOT_PERIOD) == 0;
      for (int r = 0; r < 2; r++) begin
        ready = pipe_queue[r].size() != 0 && !hold_pipe[r] && $urandom_range(99) < read_percent;
        if (write_queue[r].size() != 0 && (sweep || slot_due || (!ready && $urandom_range(
                99
            ) < land_percent))) begin
          land_write(r, write_queue[r].pop_front());
          if (sweep && ready) do_read(r, pipe_queue[r].pop_front(), 1'b1);
        end else if (ready) begin
          do_read(r, pipe_queue[r].pop_front(), sweep);
        end
      end

      // PUSHES FROM THE ENGINE
      if (wr0.valid) begin
        q.wr = wr0.wr;
        q.command = !sweep && is_data_write(wr0.wr);
        q.pushed_at = int'(cycle);
        check(write_queue[0].size() < queue_depth[0], "push into a full write queue 0");
        check(write_queue[1].size() < queue_depth[1], "push into a full write queue 1");
        write_queue[0].push_back(q);
        if (sweep) begin
          sweep_writes[0] += wr0.wr.ctrl_we;
          sweep_writes[1] += wr0.wr.bucket_we;
          sweep_writes[2] += wr0.wr.path_we;
          check(wr0.wr.ctrl == '0 && wr0.wr.bucket == '0 && wr0.wr.path == '0,
                "sweep write that is not a clear");
        end
      end
      if (wr1.valid) begin
        q.wr = wr1.wr;
        q.command = !sweep && is_data_write(wr1.wr);
        write_queue[1].push_back(q);
      end
      check(wr0.valid == wr1.valid, "a write pushed to one replica only");

      // FRAMES: two a cycle at most, numbered in order
      n = 0;
      for (int i = 0; i < 2; i++) begin
        if ($urandom_range(99) < emit_percent) n++;
      end
      for (int i = 0; i < n; i++) begin
        p = seq_count % 2;
        if (pipe_queue[p].size() >= KEY_DEPTH) break;
        f.seq = seq_count;
        f.epoch = epoch.tag;
        f.nh = pick_nh();
        f.generation = generation;
        pipe_queue[p].push_back(f);
        seq_count++;
      end

      wr0.ready <= write_queue[0].size() < queue_depth[0];
      wr1.ready <= write_queue[1].size() < queue_depth[1];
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

  task automatic send(nhr_cmd_t c);
    software.push_back(c);
  endtask

  function automatic nhr_slot_t random_slot();
    nhr_slot_t   s;
    int unsigned roll;
    roll = $urandom_range(99);
    s = '0;
    if (roll < 20) begin
      s.kind = 2'(SLOT_DROP);
      s.index = PATH_IDX_W'($urandom);
      s.k = K_W'($urandom);
    end else if (roll < 60) begin
      s.kind  = 2'(SLOT_PATH);
      s.index = PATH_IDX_W'($urandom_range(PATHS - 1));
    end else begin
      s.kind = 2'(SLOT_GROUP);
      s.k = K_W'($urandom_range(K_MAX));
      s.index = PATH_IDX_W'(($urandom_range(BUCKETS - 1) >> s.k) << s.k);
    end
    return s;
  endfunction

  task automatic stage(int unsigned nh);
    send(stage_cmd(nh, random_slot()));
    hot_nh.push_back(nh);
    if (hot_nh.size() > 64) void'(hot_nh.pop_front());
  endtask

  task automatic random_bucket();
    int unsigned count;
    logic [3:0][PATH_IDX_W-1:0] path;
    count = $urandom_range(1, 4);
    for (int i = 0; i < 4; i++) path[i] = PATH_IDX_W'($urandom_range(PATHS - 1));
    send(bucket_cmd($urandom_range(BUCKETS - count), count, 4'($urandom), path));
  endtask

  function automatic nhr_path_t random_path_value();
    return nhr_path_t'($bits(nhr_path_t)'({$urandom, $urandom, $urandom}));
  endfunction

  task automatic random_path();
    send(path_cmd($urandom_range(PATHS - 1), random_path_value()));
  endtask

  task automatic wait_quiet(int unsigned limit = 400_000);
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
    check(cmd.open_id == model.ended, $sformatf(
          "open id %0d, expected %0d", cmd.open_id, model.ended));
    check(model.errors.size() == 0, $sformatf("%0d expected errors not flagged", model.errors.size()
          ));
    check(model.prot_cmds.size() == 0, $sformatf(
          "%0d protection commands not issued", model.prot_cmds.size()));
    check(push_full_flags == refusals, "refused pushes and their flags");
    check(landed_writes[0] == model.writes.size() && landed_writes[1] == model.writes.size(),
          $sformatf(
          "writes landed %0d and %0d, expected %0d",
          landed_writes[0],
          landed_writes[1],
          model.writes.size()
          ));
  endtask

  // Both replicas hold the plain tables the commands wrote, and zero elsewhere.
  task automatic check_tables();
    int unsigned wrong;
    wrong = 0;
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < BUCKETS; i++) begin
        if (rep_bucket[r][i] != (model.bucket_table.exists(i) ? model.bucket_table[i] : '0))
          wrong++;
      end
      for (int i = 0; i < PATHS; i++) begin
        if (rep_path[r][i] != (model.path_table.exists(i) ? model.path_table[i] : '0)) wrong++;
      end
    end
    check(wrong == 0, $sformatf("%0d bucket or path entries differ from the commands", wrong));
  endtask

  task automatic fill_tables();
    for (int r = 0; r < 2; r++) begin
      for (int w = 0; w < CTRL_WORDS; w++) rep_ctrl[r][w] = $urandom;
      for (int i = 0; i < BUCKETS; i++)
      rep_bucket[r][i] = nhr_bucket_t'($bits(nhr_bucket_t)'($urandom));
      for (int i = 0; i < PATHS; i++) rep_path[r][i] = random_path_value();
    end
  endtask

  // TESTS

  // The sweep clears every table, one word of each a cycle, while commands wait.
  task automatic test_sweep();
    fill_tables();
    apply_reset(3);
    push_percent = 100;
    for (int i = 0; i < 5; i++) stage(i);
    send(op_cmd(NCMD_COMMIT));
    random_bucket();
    run_cycles(20);
    check(cmd.sweep_busy, "sweep not running after reset");
    check(cmd.level == 7, $sformatf("commands pushed during the sweep: level %0d", cmd.level));
    check(cmd.open_count == 0, "command ran during the sweep");
    wait (!cmd.sweep_busy);
    check(sweep_writes[0] == CTRL_WORDS && sweep_writes[1] == BUCKETS && sweep_writes[2] == PATHS,
          $sformatf(
          "sweep cleared %0d control words, %0d buckets, %0d paths",
          sweep_writes[0],
          sweep_writes[1],
          sweep_writes[2]
          ));
    check(sweep_cycles <= SWEEP_WORDS + 4, $sformatf("sweep took %0d cycles", sweep_cycles));
    $display("MEASURE sweep %0d cycles for %0d words", sweep_cycles, SWEEP_WORDS);
    wait_quiet();
    check_status();
    check_tables();
  endtask

  // Stages of next hops 0 to 15, each refusal in order, poison, abort, plain writes, DOWN and UP.
  task automatic test_directed();
    nhr_slot_t s;
    logic [3:0][PATH_IDX_W-1:0] path;
    fill_tables();
    apply_reset(3);
    wait (!cmd.sweep_busy);
    check_tables();
    for (int i = 0; i < 16; i++) stage(i);
    stage(3);
    send(op_cmd(NCMD_COMMIT));
    wait_quiet();
    check_status();
    check(cmd.last_state == TXN_RETIRED, "first transaction retired");

    // range, then slot: each poisons, and the poisoned commit aborts
    send(stage_cmd(NH_ENTRIES, '0));
    stage(20);
    send(op_cmd(NCMD_COMMIT));
    s = '0;
    s.kind = 2'd3;
    send(stage_cmd(21, s));
    send(op_cmd(NCMD_COMMIT));
    s.kind = 2'(SLOT_GROUP);
    s.k = K_W'(K_MAX + 1);
    send(stage_cmd(22, s));
    send(op_cmd(NCMD_COMMIT));
    s.k = 4;
    s.index = 16'h0008;
    send(stage_cmd(23, s));
    send(op_cmd(NCMD_ABORT));
    s.k = K_W'(K_MAX);
    s.index = PATH_IDX_W'(BUCKETS - (1 << K_MAX));
    send(stage_cmd(24, s));
    s.index = PATH_IDX_W'(BUCKETS);
    send(stage_cmd(25, s));
    send(op_cmd(NCMD_COMMIT));
    s = '0;
    s.kind = 2'(SLOT_PATH);
    s.index = PATH_IDX_W'(PATHS);
    send(stage_cmd(26, s));
    send(stage_cmd(NH_ENTRIES + 5, s));
    send(op_cmd(NCMD_COMMIT));
    wait_quiet();
    check_status();

    // bad opcode and NOP, neither poisons
    stage(30);
    send(nhr_cmd_t'({4'd1, 124'd0}));
    send(nhr_cmd_t'({4'd15, 124'd0}));
    send(op_cmd(NCMD_NOP));
    stage(31);
    send(op_cmd(NCMD_COMMIT));
    wait_quiet();
    check_status();

    // plain writes in and out of range, mixed with stages
    for (int i = 0; i < 4; i++) path[i] = PATH_IDX_W'(i + 1);
    send(bucket_cmd(0, 4, 4'b1111, path));
    send(bucket_cmd(BUCKETS - 4, 4, 4'b0101, path));
    send(bucket_cmd(BUCKETS - 3, 4, 4'b0000, path));
    path[2] = PATH_IDX_W'(PATHS);
    send(bucket_cmd(100, 3, 4'b1011, path));
    send(bucket_cmd(104, 2, 4'b1011, path));
    send(bucket_cmd(108, 3, 4'b0011, path));
    stage(40);
    random_path();
    send(path_cmd(PATHS, '0));
    send(path_cmd(PATHS - 1, random_path_value()));
    stage(41);
    send(op_cmd(NCMD_COMMIT));
    wait_quiet();
    check_status();

    // DOWN and UP, with events racing on the same groups
    event_percent = 50;
    for (int i = 0; i < 40; i++) begin
      if ($urandom_range(2) == 0) random_bucket();
      send(group_cmd($urandom_range(1), $urandom_range(7)));
    end
    wait_quiet();
    event_percent = 0;
    check_status();
    check_tables();
    check(up_refusals != 0, "no UP was refused");
  endtask

  // The 257th distinct entry is refused; restaging stays allowed; the commit aborts.
  task automatic test_limit();
    apply_reset(3);
    wait (!cmd.sweep_busy);
    for (int i = 0; i < TXN_MAX_ENTRIES; i++) stage(i * 3);
    stage(0);
    stage(NH_ENTRIES - 1);
    stage(3);
    send(op_cmd(NCMD_COMMIT));
    for (int i = 0; i < TXN_MAX_ENTRIES; i++) stage(i * 5 + 1);
    send(op_cmd(NCMD_COMMIT));
    wait_quiet();
    check_status();
  endtask

  // An empty commit retires only after every frame below its boundary has read in both pipes.
  task automatic test_empty_commit();
    int unsigned waited;
    apply_reset(3);
    wait (!cmd.sweep_busy);
    emit_percent = 60;
    read_percent = 90;
    for (int round = 0; round < 4; round++) begin
      hold_pipe[round%2] = 1'b1;
      run_cycles(20);
      send(op_cmd(NCMD_COMMIT));
      wait (cmd.last_state == TXN_COMMITTED);
      run_cycles(300);
      check(cmd.last_state == TXN_COMMITTED, "empty commit retired while a pipe held frames");
      hold_pipe[round%2] = 1'b0;
      waited = 0;
      while (cmd.last_state != TXN_RETIRED && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      check(cmd.last_state == TXN_RETIRED, "empty commit never retired");
    end
    // an in-place write fenced by an empty commit
    random_bucket();
    send(op_cmd(NCMD_COMMIT));
    wait_quiet();
    check_status();
    emit_percent = 0;
  endtask

  // Random command mix under traffic with queue backpressure and refused pushes.
  task automatic test_random(int unsigned commands);
    int unsigned roll;
    apply_reset(3);
    wait (!cmd.sweep_busy);
    allow_refusal = 1'b1;
    auto_clear = 1'b1;
    event_percent = 20;
    for (int i = 0; i < commands; i++) begin
      roll = $urandom_range(99);
      if (roll < 45) stage(($urandom_range(3) == 0) ? $urandom_range(15) : pick_nh());
      else if (roll < 55) send(op_cmd(NCMD_COMMIT));
      else if (roll < 58) send(op_cmd(NCMD_ABORT));
      else if (roll < 70) random_bucket();
      else if (roll < 78) random_path();
      else if (roll < 83) send(group_cmd($urandom_range(1), $urandom_range(7)));
      else if (roll < 85)
        send(stage_cmd($urandom_range(NH_ENTRIES - 1), nhr_slot_t'(NHR_SLOT_W'($urandom))));
      else if (roll < 86) send(op_cmd(NCMD_NOP));
      else if (roll < 87) send(nhr_cmd_t'({4'($urandom_range(9, 15)), 124'($urandom)}));
      else if (roll < 88) send(path_cmd(PATHS + $urandom_range(3), '0));
      else stage(pick_nh());
      if (software.size() > 32) wait (software.size() < 8);
    end
    send(op_cmd(NCMD_COMMIT));
    wait (software.size() == 0);
    allow_refusal = 1'b0;
    wait_quiet();
    event_percent = 0;
    check_status();
    check_tables();
  endtask

  // Table writes a second under full traffic, NH stages and plain writes mixed.
  task automatic test_rate();
    longint unsigned start;
    int unsigned writes;
    real rate;
    apply_reset(3);
    wait (!cmd.sweep_busy);
    emit_percent = 60;
    read_percent = 100;
    land_percent = 0;
    start = cycle;
    writes = 0;
    for (int t = 0; t < 4; t++) begin
      for (int i = 0; i < 64; i++) begin
        stage(t * 512 + i);
        random_bucket();
        random_path();
      end
      send(op_cmd(NCMD_COMMIT));
    end
    wait_quiet();
    writes = model.writes.size();
    rate   = real'(writes) * CLOCK_MHZ / real'(cycle - start);
    $display("MEASURE %0d table writes in %0d cycles, %.1f M writes/s at %.0f MHz", writes,
             cycle - start, rate, CLOCK_MHZ);
    check(rate >= 10.0, $sformatf("update rate %.1f M writes/s under 10", rate));
    check_status();
    check_tables();
  endtask

  // Reset while commands, writes and a retire pass are in flight.
  task automatic test_reset();
    apply_reset(3);
    wait (!cmd.sweep_busy);
    for (int i = 0; i < 40; i++) begin
      stage(pick_nh());
      random_bucket();
    end
    send(op_cmd(NCMD_COMMIT));
    run_cycles(300 + $urandom_range(300));
    apply_reset(2);
    wait (!cmd.sweep_busy);
    for (int i = 0; i < 20; i++) stage(pick_nh());
    send(op_cmd(NCMD_COMMIT));
    wait_quiet();
    check_status();
    check_tables();
  endtask

  initial begin
    string test;
    int unsigned commands;
    model = new(NH_ENTRIES, BUCKETS, PATHS);
    rst = 1'b1;
    cmd.push = 1'b0;
    cmd.refused = 1'b0;
    cmd.cmd = '0;
    event_now = 1'b0;
    event_group = '0;
    emit_percent = 40;
    read_percent = 70;
    land_percent = 50;
    queue_depth[0] = 2;
    queue_depth[1] = 3;
    event_percent = 0;
    hot_percent = 50;
    push_percent = 60;
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("commands=%d", commands)) commands = 3000;
    case (test)
      "sweep": test_sweep();
      "directed": test_directed();
      "limit": test_limit();
      "empty_commit": test_empty_commit();
      "random": test_random(commands);
      "rate": test_rate();
      "reset": test_reset();
      default: check(1'b0, {"unknown test ", test});
    endcase
    $display("MEASURE commit latency at most %0d cycles over %0d commits, %0d aborts, %0d retires",
             commit_latency_max, commits_seen, aborts_seen, retires_seen);
    check(reads != 0 || test == "sweep", "no frame read");
    if (failures == 0) begin
      $display("PASS nhr_update_%s: %0d checks, %0d reads, %0d hits checked, %0d writes", test,
               checks, reads, hits_checked, model.writes.size());
    end else begin
      $error("FAIL nhr_update_%s: %0d of %0d checks failed", test, failures, checks);
    end
    $finish;
  end

endmodule
