// TESTS

class cal_tb_test;
  cal_tb_env env;
  int frames = 2000;
  int all_ops[$] = '{OP_POP, OP_SWAP, OP_SWAP_PUSH1, OP_SWAP_PUSH2};
  int swap_ops[$] = '{OP_SWAP};

  function new(cal_tb_env env);
    this.env = env;
  endfunction

  // Knobs any test takes from the command line
  function void apply_plusargs();
    int value;
    if ($value$plusargs("frames_count=%d", value)) frames = value;
    if ($value$plusargs("rate=%d", value)) env.driver.rate_gbps = value;
    if ($value$plusargs("gap=%d", value)) env.driver.gap_percent = value;
    if ($value$plusargs("idle=%d", value)) env.driver.idle_percent = value;
    if ($value$plusargs("ready=%d", value)) env.main_ready.ready_percent = value;
    if ($value$plusargs("punt_ready=%d", value)) env.punt_ready.ready_percent = value;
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

  task wait_frames_started(longint count);
    while (env.driver.frames_started < count) @(env.ctl.cb);
  endtask

  // Fresh content for labels already in the pool, marked with the transaction number
  task restage(int count, int unsigned marker, int ops[$]);
    int result;
    bit used[int unsigned];
    int unsigned label;
    for (int i = 0; i < count && used.size() < env.generator.pool.size(); i++) begin
      do label = env.generator.pool[$urandom_range(env.generator.pool.size() - 1)];
      while (used.exists(label));
      used[label] = 1;
      env.commands.stage(env.random_entry(label, ops, {marker[7:0], 8'(i)}), result);
    end
  endtask
endclass

// SWAP AT LINE RATE
// Short and long frames at 400 Gb/s, two starts a beat, headers straddling beats, gaps inside frames.
class cal_tb_swap_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 3000;
    env.driver.gap_percent = 3;
    env.driver.idle_percent = 2;
    env.generator.mac_error_percent = 2;
    env.generator.max_len = 9216;
    env.generator.jumbo_percent = 1;
  endfunction

  // Line-rate phases alternate with short frames filling every segment, which SWAP can carry
  virtual task body();
    env.wait_sweep();
    env.build_pool(64, swap_ops);
    for (int phase = 0; phase < 6; phase++) begin
      env.driver.rate_gbps = phase % 2 == 0 ? 400.0 : 0.0;
      env.generator.max_len = phase % 2 == 0 ? 9216 : 96;
      env.send(frames / 6);
      env.wait_sent();
    end
  endtask
endclass

// COMMITS UNDER TRAFFIC
// Transactions restage pool labels with content marked by their number, and turn misses into live
// labels, while traffic runs throughout. Every frame's content is judged by its number against the
// boundary read back, so a boundary one off shows on the frames next to it.
class cal_tb_commit_test extends cal_tb_test;
  int transactions = 24;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.gap_percent = 2;
    env.generator.mac_error_percent = 1;
    env.generator.miss_percent = 5;
    env.generator.max_len = 600;
  endfunction

  // Content for every pool label and for unused labels up to the transaction limit
  task stage_full(int unsigned marker);
    int result;
    bit used[int unsigned];
    int unsigned label;
    foreach (env.generator.pool[i]) used[env.generator.pool[i]] = 1;
    foreach (env.generator.miss_labels[i]) used[env.generator.miss_labels[i]] = 1;
    restage(env.generator.pool.size(), marker, all_ops);
    for (int i = env.generator.pool.size(); i < TRANSACTION_LIMIT; i++) begin
      do label = env.generator.base + $urandom_range(env.ilm_entries - 1, 16);
      while (used.exists(label));
      used[label] = 1;
      env.commands.stage(env.random_entry(label, all_ops, marker), result);
    end
  endtask

  virtual task body();
    int result;
    int unsigned label;
    env.wait_sweep();
    env.build_pool(32, all_ops, 16);
    env.send(1000000);
    wait_cycles(200);
    for (int t = 0; t < transactions; t++) begin
      wait_cycles($urandom_range(100));
      if (t == transactions / 2) stage_full(t + 2);
      else restage($urandom_range(16, 1), t + 2, all_ops);

      // A label that was a miss becomes live at the boundary
      if (env.generator.miss_labels.size() > 1 && $urandom_range(1) == 0) begin
        label = env.generator.miss_labels.pop_front();
        env.commands.stage(env.random_entry(label, all_ops, 32'hF000 + t), result);
        env.commands.commit(result);
        env.generator.pool.push_back(label);
      end else begin
        env.commands.commit(result);
      end
    end
    wait_cycles(200);
    env.frames_to_send = 0;
    env.commands.check_status();
  endtask
endclass

// PUNT CAUSES
class cal_tb_punt_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 3000;
    env.generator.reserved_percent = 8;
    env.generator.out_of_block_percent = 8;
    env.generator.ttl_percent = 8;
    env.generator.not_mpls_percent = 8;
    env.generator.payload_percent = 4;
    env.generator.mac_error_percent = 2;
    env.punt_ready.ready_percent = 70;
  endfunction

  virtual task body();
    env.wait_sweep();
    env.build_pool(64, all_ops, 0, 2000);
    env.send(frames);
  endtask
endclass

// ILM MISSES AND PARSER DROPS
class cal_tb_miss_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 2000;
    env.generator.miss_percent = 15;
    env.generator.tag_depth_percent = 2;
    env.generator.stack_depth_percent = 2;
    env.generator.mac_error_percent = 2;
  endfunction

  virtual task body();
    env.wait_sweep();
    env.build_pool(64, all_ops, 32);
    env.send(frames);
  endtask
endclass

// RANDOM OUTPUT READY WITH LONG STALLS
// Stalls overflow the data buffer and the punt queue, so frames may be refused or cut; the
// scoreboard then checks order, content and the counter sums.
class cal_tb_ready_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 3000;
    env.scoreboard.lossy = 1;
    env.main_ready.ready_percent = 60;
    env.main_ready.stall_per_mille = 2;
    env.punt_ready.ready_percent = 50;
    env.punt_ready.stall_per_mille = 2;
    env.generator.reserved_percent = 5;
    env.generator.ttl_percent = 5;
    env.generator.mac_error_percent = 2;
    env.generator.max_len = 9216;
    env.generator.jumbo_percent = 3;
  endfunction

  virtual task body();
    env.wait_sweep();
    env.build_pool(64, all_ops);
    env.send(frames);
  endtask
endclass

// RESET UNDER TRAFFIC
// Reset cuts frames on the input and both outputs; the rest of the cut input frame follows as
// segments without start. A register read waits in the first cycle after reset.
class cal_tb_reset_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 1500;
    env.generator.reserved_percent = 5;
    env.generator.max_len = 2000;
    env.main_ready.ready_percent = 90;
  endfunction

  virtual task body();
    bit [31:0] value;
    bit [1:0] resp;
    for (int round = 0; round < 3; round++) begin
      if (round > 0) begin
        wait_cycles($urandom_range(400, 100));
        env.reset($urandom_range(20, 2), 1);
        env.axi.read(REG_ID, value, resp);
        if (resp != RESP_OKAY || value != ID_VALUE)
          env.scoreboard.fail($sformatf("first read after reset gave 0x%08h, response %0d", value, resp));
      end
      env.build_pool(48, all_ops);
      env.send(frames / 3);
    end
  endtask
endclass

// THREE FRAMES RESOLVING IN ONE CYCLE
// A frame starts in segment 3 and its rest never comes; the next beat holds two whole frames.
class cal_tb_seg3_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.rate_gbps = 0.0;
  endfunction

  virtual task body();
    cal_tb_frame frame;
    env.wait_sweep();
    env.build_pool(32, all_ops);
    for (int round = 0; round < 40; round++) begin
      frame = env.generator.make(KIND_FORWARD, $urandom_range(200, 40));
      frame.start_segment = 3;
      frame.cut_segments = 1;
      env.driver.pending.push_back(frame);
      for (int i = 0; i < 2; i++) begin
        frame = env.generator.make(KIND_FORWARD, $urandom_range(64, 33));
        frame.start_segment = 2 * i;
        env.driver.pending.push_back(frame);
      end
      env.send($urandom_range(4));
      env.wait_sent();
    end
  endtask
endclass

// COMMIT WHILE A FRAME PAUSES
// A frame whose header spans two segments pauses after the first, so its number is not bound.
// The commit must still complete and retire, and the frame takes the new content.
class cal_tb_pause_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    cal_tb_frame frame;
    int result;
    int unsigned txn;
    env.wait_sweep();
    env.build_pool(32, all_ops);
    for (int round = 0; round < 4; round++) begin
      env.send(50);
      env.wait_sent();
      env.generator.force_tags = 2;
      env.generator.force_labels = 4;
      frame = env.generator.make(KIND_FORWARD, $urandom_range(300, 80));
      env.generator.force_tags = -1;
      env.generator.force_labels = -1;
      frame.pause_after = 1;
      frame.pause_cycles = 4000;
      env.driver.pending.push_back(frame);
      while (!frame.started) @(env.ctl.cb);
      wait_cycles(20);

      restage(8, 16'h100 + round, all_ops);
      txn = cal_ref_open_id();
      env.commands.commit(result);
      env.commands.wait_retired(txn);
      if (env.driver.current != frame || env.driver.pause_left == 0)
        env.scoreboard.fail("commit did not retire while the frame paused");
      if (env.commands.last_boundary != frame.seq)
        env.scoreboard.fail($sformatf("boundary %0d, paused frame has number %0d", env.commands.last_boundary,
                                      frame.seq));
      env.wait_sent();
    end
    env.send(100);
  endtask
endclass

// REFUSED STAGE ABORTS THE TRANSACTION
class cal_tb_refused_stage_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 1500;
  endfunction

  virtual task body();
    cal_tb_entry entry;
    int result;
    env.wait_sweep();
    env.build_pool(32, all_ops);
    env.send(frames);
    for (int round = 0; round < 3; round++) begin
      restage(4, 16'h200 + round, all_ops);
      entry = env.random_entry($urandom_range(15), all_ops, 16'hDEAD);
      env.commands.stage(entry, result);
      if ((result & REF_PUSH_POISONS) == 0) env.scoreboard.fail("model did not poison on a reserved label");
      restage(2, 16'h300 + round, all_ops);
      env.commands.commit(result);
      if ((result & REF_PUSH_ABORTS) == 0) env.scoreboard.fail("model does not abort the poisoned commit");
      env.commands.check_status();
      env.commands.clear_errors(ERR_ALL);

      // A clean transaction afterwards commits
      restage(4, 16'h400 + round, all_ops);
      env.commands.commit(result);
      wait_cycles(200);
    end
    env.commands.check_status();
  endtask
endclass

// BLOCK AFTER STAGE IS REFUSED
class cal_tb_block_after_stage_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 1500;
    env.generator.out_of_block_percent = 5;
  endfunction

  virtual task body();
    int result;
    env.wait_sweep();
    env.build_pool(32, all_ops, 0, 1000);
    env.send(frames);
    wait_cycles(200);
    restage(3, 16'h500, all_ops);
    env.commands.block(5000, result);
    if ((result & REF_PUSH_POISONS) == 0) env.scoreboard.fail("model did not poison on BLOCK after STAGE");
    env.commands.commit(result);
    if ((result & REF_PUSH_ABORTS) == 0) env.scoreboard.fail("model does not abort the poisoned commit");
    env.commands.check_status();
    env.commands.clear_errors(ERR_ALL);

    // A BLOCK first is taken, and the pool moves with it
    wait_cycles(300);
    env.generator.pool.delete();
    env.build_pool(32, all_ops, 0, 3000);
    env.commands.check_status();
  endtask
endclass

// COMMANDS DURING THE CLEAR SWEEP
// Commands pushed in the first cycles after reset wait for the sweep, which takes ILM_ENTRIES/8
// cycles; traffic meanwhile misses.
class cal_tb_sweep_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 1500;
  endfunction

  virtual task body();
    bit [31:0] status;
    int unsigned labels[$];
    int result;
    longint start_cycle;
    longint sweep_cycles;
    for (int round = 0; round < 2; round++) begin
      if (round > 0) env.reset(4, 0);
      start_cycle = env.reset_release;
      env.axi.read_ok(REG_CMD_STATUS, status);
      if (!status[16]) env.scoreboard.fail("sweep_busy clear in the first cycles after reset");

      // Pushed while the sweep runs
      env.generator.pool.delete();
      for (int i = 0; i < 3; i++) labels.push_back($urandom_range(env.ilm_entries - 1, 16));
      env.send(frames / 4);
      foreach (labels[i]) env.commands.stage(env.random_entry(labels[i], all_ops, 16'h600 + i), result);
      env.axi.read_ok(REG_CMD_STATUS, status);
      if (status[16] && status[4:0] != 3)
        env.scoreboard.fail($sformatf("FIFO level %0d during the sweep with three commands pushed", status[4:0]));
      forever begin
        env.axi.read_ok(REG_CMD_STATUS, status);
        if (!status[16]) break;
      end
      sweep_cycles = env.cycle - start_cycle;
      $display("%s: clear sweep ended within %0d cycles of reset, ILM_ENTRIES/8 is %0d", env.test_name,
               sweep_cycles, env.ilm_entries / 8);
      if (sweep_cycles < env.ilm_entries / 8 - 4 || sweep_cycles > env.ilm_entries / 8 + 64)
        env.scoreboard.fail($sformatf("clear sweep took about %0d cycles", sweep_cycles));
      env.commands.commit(result);
      foreach (labels[i]) env.generator.pool.push_back(labels[i]);
      labels.delete();
      env.send(frames / 4);
      env.wait_sent();
    end
    env.commands.check_status();
  endtask
endclass

// INPUT CONTRACT VIOLATIONS
// One-segment frames, a third start in a beat, nonzero empty without end inside and after the header,
// and segments without start outside a frame, with and without error. The model's contract checker
// decides each outcome.
class cal_tb_contract_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.rate_gbps = 0.0;
  endfunction

  function cal_tb_frame placed(int len, int segment);
    cal_tb_frame frame;
    if (len <= SEGMENT_BYTES) begin
      env.generator.min_len = len;
      env.generator.force_tags = 0;
      env.generator.force_labels = 1;
    end
    frame = env.generator.make(KIND_FORWARD, len);
    env.generator.min_len = 33;
    env.generator.force_tags = -1;
    env.generator.force_labels = -1;
    frame.start_segment = segment;
    return frame;
  endfunction

  virtual task body();
    cal_tb_frame frame;
    env.wait_sweep();
    env.build_pool(32, all_ops);
    for (int round = 0; round < 20; round++) begin
      case (round % 4)
        // Starts in segments 1, 2 and 3 of one beat: two one-segment frames and a third start
        0: begin
          env.driver.pending.push_back(placed($urandom_range(64, 33), 3));
          env.driver.pending.push_back(placed($urandom_range(32, 20), 1));
          env.driver.pending.push_back(placed($urandom_range(32, 20), 2));
          frame = placed($urandom_range(200, 40), 3);
          frame.third_start = 1;
          env.driver.pending.push_back(frame);
        end
        // Nonzero empty without end in the header window or later
        1: begin
          frame = env.generator.make(KIND_FORWARD, $urandom_range(400, 100));
          frame.bad_empty_segment = $urandom_range(2, 1);
          env.driver.pending.push_back(frame);
        end
        // Segments without start between frames
        2: begin
          env.send(2);
          env.wait_sent();
          env.driver.add_orphans($urandom_range(5, 1), $urandom_range(1));
        end
        // A frame cut by the next start after its header left
        3: begin
          frame = env.generator.make(KIND_FORWARD, $urandom_range(600, 300));
          frame.cut_segments = $urandom_range(6, 3);
          env.driver.pending.push_back(frame);
        end
      endcase
      env.send($urandom_range(6, 2));
      env.wait_sent();
    end
  endtask
endclass

// FRAMES FROM THE GENERATOR FILE
// Every top label of the file that falls in the block is staged first, so the file's own mix of
// sizes, tags and stacks decides what is forwarded and punted.
class cal_tb_file_test extends cal_tb_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  function int top_label(cal_tb_frame frame);
    int offset = 12;
    int tags = 0;
    bit [15:0] kind;
    forever begin
      if (frame.data.size() < offset + 6) return -1;
      kind = {frame.data[offset], frame.data[offset+1]};
      if (kind != env.tag_types[15:0] && kind != env.tag_types[31:16]) break;
      if (++tags > 2) return -1;
      offset += 4;
    end
    if (kind != env.etype[15:0]) return -1;
    return {frame.data[offset+2], frame.data[offset+3], frame.data[offset+4][7:4]};
  endfunction

  virtual task body();
    cal_tb_frame frames[$];
    cal_tb_frame frame;
    int unsigned labels[$];
    bit used[int unsigned];
    int label;
    int base = 0;
    void'($value$plusargs("block_base=%d", base));
    if (env.frame_file == 0) begin
      env.scoreboard.fail("file test without +frames=FILE");
      return;
    end
    forever begin
      frame = env.next_frame();
      if (frame == null) break;
      frames.push_back(frame);
      label = top_label(frame);
      if (label >= 16 && label >= base && label < base + env.ilm_entries && !used.exists(label)) begin
        used[label] = 1;
        labels.push_back(label);
      end
    end
    env.wait_sweep();
    env.stage_and_commit(labels, all_ops, 1, base);
    foreach (frames[i]) env.driver.pending.push_back(frames[i]);
    env.wait_sent();
  endtask
endclass

function automatic cal_tb_test cal_tb_create_test(string name, cal_tb_env env);
  cal_tb_swap_test swap;
  cal_tb_commit_test commit;
  cal_tb_punt_test punt;
  cal_tb_miss_test miss;
  cal_tb_ready_test ready;
  cal_tb_reset_test reset;
  cal_tb_seg3_test seg3;
  cal_tb_pause_test pause;
  cal_tb_refused_stage_test refused;
  cal_tb_block_after_stage_test block;
  cal_tb_sweep_test sweep;
  cal_tb_file_test file;
  cal_tb_contract_test contract;
  case (name)
    "swap_400g": begin swap = new(env); return swap; end
    "commit_traffic": begin commit = new(env); return commit; end
    "punt_causes": begin punt = new(env); return punt; end
    "ilm_miss": begin miss = new(env); return miss; end
    "random_ready": begin ready = new(env); return ready; end
    "reset_traffic": begin reset = new(env); return reset; end
    "seg3_abort": begin seg3 = new(env); return seg3; end
    "pause_commit": begin pause = new(env); return pause; end
    "refused_stage": begin refused = new(env); return refused; end
    "block_after_stage": begin block = new(env); return block; end
    "sweep_commands": begin sweep = new(env); return sweep; end
    "frame_file": begin file = new(env); return file; end
    "contract": begin contract = new(env); return contract; end
    "exc_attribution": return cal_tb_create_exc_test(name, env);
    "exc_sticky_order": return cal_tb_create_exc_test(name, env);
    "exc_contract": return cal_tb_create_exc_test(name, env);
    "exc_mac_error": return cal_tb_create_exc_test(name, env);
    "exc_punt_overflow": return cal_tb_create_exc_test(name, env);
    "exc_punt_stall": return cal_tb_create_exc_test(name, env);
    "exc_punt_fill": return cal_tb_create_exc_test(name, env);
    "exc_punt_sizes": return cal_tb_create_exc_test(name, env);
    "exc_registers": return cal_tb_create_exc_test(name, env);
    "exc_parse_config": return cal_tb_create_exc_test(name, env);
    "exc_push_full": return cal_tb_create_exc_test(name, env);
    "exc_reset": return cal_tb_create_exc_test(name, env);
    "edit_mix": return cal_tb_create_edit_test(name, env);
    "edit_corners": return cal_tb_create_edit_test(name, env);
    "edit_jumbo": return cal_tb_create_edit_test(name, env);
    "edit_seven": return cal_tb_create_edit_test(name, env);
    "edit_overrate": return cal_tb_create_edit_test(name, env);
    "edit_stall": return cal_tb_create_edit_test(name, env);
    "edit_throughput": return cal_tb_create_edit_test(name, env);
    "edit_latency": return cal_tb_create_edit_test(name, env);
    "edit_burst": return cal_tb_create_edit_test(name, env);
    "txn_boundary_sweep": return cal_tb_create_txn_test(name, env);
    "txn_boundary_exact": return cal_tb_create_txn_test(name, env);
    "txn_same_word": return cal_tb_create_txn_test(name, env);
    "txn_limit_abort": return cal_tb_create_txn_test(name, env);
    "txn_refusals": return cal_tb_create_txn_test(name, env);
    "txn_first_after_reset": return cal_tb_create_txn_test(name, env);
    "txn_block_then_stage": return cal_tb_create_txn_test(name, env);
    "txn_full_pair": return cal_tb_create_txn_test(name, env);
    "txn_status_views": return cal_tb_create_txn_test(name, env);
    "txn_new_label": return cal_tb_create_txn_test(name, env);
    "txn_sweep_length": return cal_tb_create_txn_test(name, env);
    "txn_push_full": return cal_tb_create_txn_test(name, env);
    "txn_murphi": return cal_tb_create_txn_test(name, env);
    "txn_update_rate": return cal_tb_create_txn_test(name, env);
    "txn_commit_latency": return cal_tb_create_txn_test(name, env);
    "exc_punt_load": return cal_tb_create_random_test(name, env);
    "exc_punt_load_ready": return cal_tb_create_random_test(name, env);
    "mix_random": return cal_tb_create_random_test(name, env);
    default: return null;
  endcase
endfunction
