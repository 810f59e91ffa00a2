// ENVIRONMENT

class cal_tb_env;
  virtual cal_tb_ctl_if ctl;
  cal_tb_frame_gen generator;
  cal_tb_bus_driver driver;
  cal_tb_out_monitor main_monitor;
  cal_tb_out_monitor punt_monitor;
  cal_tb_ready_driver main_ready;
  cal_tb_ready_driver punt_ready;
  cal_tb_axi_master axi;
  cal_tb_cmd_driver commands;
  cal_tb_scoreboard scoreboard;

  int unsigned ilm_entries;
  longint cycle;
  string test_name;
  string out_dir;

  // Traffic source
  int frames_to_send;
  int frame_file;
  int queue_depth = 4;

  // Reset
  int reset_left;
  bit reset_starting;
  bit reset_tail;
  bit in_reset;
  longint reset_release;      // first cycle out of reset
  event reset_done;

  // Watchdog
  longint last_progress;
  int hang_cycles = 20000;
  longint cycle_limit = 4000000;
  int drain_cycles = 4000;

  int moved_frames;           // lost frames whose cause the model was told

  // Configuration at reset
  int unsigned etype = 32'h8847;
  int unsigned tag_types = 32'h88A8_8100;
  int unsigned pipe_ttl = 255;

  function new(virtual cal_tb_ctl_if ctl, virtual cal_tb_in_if in_bus, virtual cal_tb_out_if main_bus,
               virtual cal_tb_out_if punt_bus, virtual cal_tb_axi_if axi_bus, int unsigned ilm_entries);
    this.ctl = ctl;
    this.ilm_entries = ilm_entries;
    scoreboard = new();
    generator = new();
    generator.ilm_entries = ilm_entries;
    driver = new();
    driver.vif = in_bus;
    driver.scoreboard = scoreboard;
    main_monitor = new("main", 0);
    main_monitor.vif = main_bus;
    main_monitor.scoreboard = scoreboard;
    punt_monitor = new("punt", 1);
    punt_monitor.vif = punt_bus;
    punt_monitor.scoreboard = scoreboard;
    main_ready = new();
    main_ready.vif = main_bus;
    punt_ready = new();
    punt_ready.vif = punt_bus;
    axi = new();
    axi.vif = axi_bus;
    axi.scoreboard = scoreboard;
    commands = new();
    commands.axi = axi;
    commands.scoreboard = scoreboard;
  endfunction

  // FILES

  function void open_files();
    string frames;
    scoreboard.verbose = $test$plusargs("verbose");
    if (!$value$plusargs("outprefix=%s", out_dir)) out_dir = "";
    if (out_dir != "") begin
      scoreboard.fd_frames = $fopen({out_dir, "frames_out.txt"}, "w");
      scoreboard.fd_expect = $fopen({out_dir, "expect.txt"}, "w");
      if (scoreboard.fd_frames == 0 || scoreboard.fd_expect == 0)
        scoreboard.fail($sformatf("cannot write into %s", out_dir));
    end
    if ($value$plusargs("frames=%s", frames)) begin
      frame_file = $fopen(frames, "r");
      if (frame_file == 0) scoreboard.fail($sformatf("cannot read frame file %s", frames));
    end
  endfunction

  function void close_files();
    if (scoreboard.fd_frames != 0) $fclose(scoreboard.fd_frames);
    if (scoreboard.fd_expect != 0) $fclose(scoreboard.fd_expect);
    if (frame_file != 0) $fclose(frame_file);
  endfunction

  // Next frame from the file or the generator
  function cal_tb_frame next_frame();
    int unsigned flags;
    int port;
    string hex;
    if (frame_file != 0) begin
      if ($fscanf(frame_file, "%h %d %s", flags, port, hex) == 3)
        return generator.from_line(flags, port, hex);
      $fclose(frame_file);
      frame_file = 0;
      frames_to_send = 0;
      return null;
    end
    return generator.next();
  endfunction

  // CLOCKED LOOP

  task run();
    forever begin
      @(ctl.cb);
      cycle++;
      main_monitor.sample(cycle);
      punt_monitor.sample(cycle);
      main_ready.step();
      punt_ready.step();

      if (reset_left > 0) begin
        if (reset_starting) begin
          driver.cut(reset_tail);
          scoreboard.reset();
          reset_starting = 0;
          in_reset = 1;
        end
        ctl.cb.rst <= 1'b1;
        driver.idle();
        reset_left--;
        if (reset_left == 0) begin
          ctl.cb.rst <= 1'b0;
          restart_model();
          in_reset = 0;
          reset_release = cycle + 1;
          ->reset_done;
        end else begin
          continue;
        end
      end

      while (frames_to_send > 0 && driver.pending.size() < queue_depth) begin
        cal_tb_frame frame = next_frame();
        if (frame == null) break;
        driver.pending.push_back(frame);
        frames_to_send--;
      end
      driver.step(cycle);
      scoreboard.step(cycle);
      watchdog();
    end
  endtask

  function void watchdog();
    if (scoreboard.idle() && !driver.busy()) last_progress = cycle;
    if (main_monitor.last_transfer == cycle || punt_monitor.last_transfer == cycle) last_progress = cycle;
    if (main_ready.stall_left > 0 || punt_ready.stall_left > 0) last_progress = cycle;
    if (cycle - last_progress > hang_cycles) begin
      scoreboard.fail($sformatf("no output for %0d cycles with %0d frames outstanding", hang_cycles,
                                scoreboard.pending()));
      summary();
      $fatal(1, "TEST FAILED: hang");
    end
    if (cycle > cycle_limit) begin
      scoreboard.fail($sformatf("cycle limit %0d reached", cycle_limit));
      summary();
      $fatal(1, "TEST FAILED: cycle limit");
    end
  endfunction

  // RESET

  function void restart_model();
    if (cal_ref_init(ilm_entries) != 0) scoreboard.fail($sformatf("model refuses %0d entries", ilm_entries));
    cal_ref_config(etype, tag_types[15:0], tag_types[31:16], pipe_ttl);
    moved_frames = 0;
    generator.base = 0;
    generator.pool.delete();
    generator.miss_labels.delete();
  endfunction

  // Reset for the given cycles; the register port is idle meanwhile
  task reset(int cycles = 8, bit tail = 0);
    axi.lock.get();
    reset_tail = tail;
    reset_starting = 1;
    reset_left = cycles;
    @(reset_done);
    axi.lock.put();
  endtask

  // START-UP

  task start();
    axi.init();
    open_files();
    fork
      run();
    join_none
    reset(8);
    check_identity();
  endtask

  task check_identity();
    bit [31:0] value;
    axi.read_ok(REG_ID, value);
    if (value != ID_VALUE) scoreboard.fail($sformatf("ID 0x%08h", value));
    axi.read_ok(REG_CONFIG, value);
    if (value[4:0] != $clog2(ilm_entries))
      scoreboard.fail($sformatf("CONFIG says 2**%0d entries, testbench built for %0d", value[4:0], ilm_entries));
  endtask

  task wait_sweep();
    bit [31:0] status;
    int waited = 0;
    forever begin
      axi.read_ok(REG_CMD_STATUS, status);
      if (!status[16]) return;
      commands.wait_cycles(8);
      waited += 12;
      if (waited > ilm_entries / 8 + 2000) begin
        scoreboard.fail("clear sweep does not end");
        return;
      end
    end
  endtask

  // ILM SET-UP

  function cal_tb_entry random_entry(int unsigned label, int ops[$], int unsigned marker);
    cal_tb_entry entry = new();
    entry.label = label;
    entry.op = ops[$urandom_range(ops.size() - 1)];
    entry.swap_label = $urandom_range(32'hFFFFF, 16);
    entry.push_label1 = $urandom_range(32'hFFFFF, 16);
    entry.push_label2 = $urandom_range(32'hFFFFF, 16);
    entry.nh = marker;
    entry.ttl_pipe = $urandom_range(1);
    entry.tc_set = $urandom_range(1);
    entry.tc = $urandom_range(7);
    return entry;
  endfunction

  // Stage labels with fresh content in transactions of at most 256 entries, committing each
  task stage_and_commit(int unsigned labels[$], int ops[$], int unsigned marker, int base = -1);
    int result;
    int index = 0;
    if (base >= 0) commands.block(base, result);
    while (index < labels.size()) begin
      for (int i = 0; i < TRANSACTION_LIMIT && index < labels.size(); i++) begin
        commands.stage(random_entry(labels[index], ops, {marker[7:0], 8'(index)}), result);
        index++;
      end
      commands.commit(result);
    end
  endtask

  // A pool of distinct labels in the block, and some that stay unstaged
  task build_pool(int count, int ops[$], int misses = 0, int base = -1);
    int unsigned labels[$];
    bit used[int unsigned];
    int unsigned label;
    int unsigned new_base = base >= 0 ? base : generator.base;
    while (labels.size() + generator.miss_labels.size() < count + misses) begin
      label = new_base + $urandom_range(ilm_entries - 1);
      if (label < 16 || label > 32'hFFFFF || used.exists(label)) continue;
      used[label] = 1;
      if (labels.size() < count) labels.push_back(label);
      else generator.miss_labels.push_back(label);
    end
    stage_and_commit(labels, ops, 1, base);
    generator.base = new_base;
    foreach (labels[i]) generator.pool.push_back(labels[i]);
  endtask

  // TRAFFIC

  task send(int count);
    frames_to_send += count;
  endtask

  task wait_sent();
    while (frames_to_send > 0 || driver.busy()) @(ctl.cb);
  endtask

  // Wait until every prediction was seen or output stops
  task drain();
    longint quiet = 0;
    wait_sent();
    main_ready.release_all();
    punt_ready.release_all();
    while (!scoreboard.idle() && quiet < drain_cycles) begin
      @(ctl.cb);
      if (main_monitor.last_transfer == cycle || punt_monitor.last_transfer == cycle) quiet = 0;
      else quiet++;
    end
    repeat (16) @(ctl.cb);
    scoreboard.step(cycle);
    scoreboard.drain_end();
  endtask

  // END OF TEST

  task check_counters();
    longint unsigned device[COUNTERS];
    longint model[COUNTERS];
    longint device_sum = 0;
    longint model_sum = 0;
    bit [31:0] value;
    for (int i = 0; i < COUNTERS; i++) begin
      axi.read_counter(i, device[i]);
      model[i] = longint'({cal_ref_counter_hi(i), cal_ref_counter_lo(i)}) + scoreboard.adjust[i];
    end
    if (!scoreboard.lossy) begin
      for (int i = 0; i < COUNTERS; i++)
        if (device[i] != model[i])
          scoreboard.fail($sformatf("counter %0d is %0d, model %0d", i, device[i], model[i]));
    end else begin
      // Stalls move frames to OVERFLOW or PUNT_OVERFLOW in ways only the sums show
      for (int i = 1; i <= CAUSE_PUNT_OVERFLOW; i++) begin
        device_sum += device[i];
        model_sum += model[i];
        if (i != CAUSE_OVERFLOW && i != CAUSE_PUNT_OVERFLOW && device[i] > model[i])
          scoreboard.fail($sformatf("counter %0d is %0d, model at most %0d", i, device[i], model[i]));
      end
      if (device[COUNT_FORWARD] != model[COUNT_FORWARD])
        scoreboard.fail($sformatf("forwarded counter %0d, model %0d", device[COUNT_FORWARD], model[COUNT_FORWARD]));
      if (device[COUNT_FORWARD_MAC_ERROR] != model[COUNT_FORWARD_MAC_ERROR])
        scoreboard.fail($sformatf("forwarded with error %0d, model %0d", device[COUNT_FORWARD_MAC_ERROR],
                                  model[COUNT_FORWARD_MAC_ERROR]));
      if (device_sum != model_sum)
        scoreboard.fail($sformatf("discard counters sum to %0d, model %0d", device_sum, model_sum));
      if (device[COUNT_CONTRACT_EVENT] != model[COUNT_CONTRACT_EVENT])
        scoreboard.fail($sformatf("contract events %0d, model %0d", device[COUNT_CONTRACT_EVENT],
                                  model[COUNT_CONTRACT_EVENT]));
    end
    if (!scoreboard.lossy) begin
      axi.read_ok(REG_SEQ_NEXT, value);
      if (value != scoreboard.next_seq)
        scoreboard.fail($sformatf("SEQ_NEXT %0d, %0d frames admitted", value, scoreboard.next_seq));
    end
  endtask

  // A lost frame whose cause the test has told the model, so STICKY stays exact
  function void frame_moved(cal_tb_frame frame, int cause);
    if (cal_ref_frame_moved(frame.seq, cause) != 0)
      scoreboard.fail($sformatf("model has no cause to move for %s", frame.describe()));
    else moved_frames++;
  endfunction

  // Empty when STICKY holds what the model allows. The model gives the exact value after a clear or
  // reset with no frame in flight. After a clear under traffic it gives a set, because a frame that
  // started before the write may be named on either side of it. Under output stalls the device
  // also names OVERFLOW and PUNT_OVERFLOW for frames the model cannot see, each at its own place.
  function string sticky_mismatch(bit [31:0] value);
    int unsigned expected = cal_ref_sticky();
    int unsigned allowed = cal_ref_sticky_allowed();
    int unknown = int'(scoreboard.adjust[CAUSE_OVERFLOW]) + scoreboard.punt_lost - moved_frames;
    if (value[30:4] != 0) return $sformatf("STICKY 0x%08h sets reserved bits", value);
    if (scoreboard.lossy && unknown > 0) begin
      if (value[31] && (value[3:0] == CAUSE_OVERFLOW || value[3:0] == CAUSE_PUNT_OVERFLOW)) return "";
      if (value != expected)
        return $sformatf("STICKY 0x%08h, model 0x%08h or a stall cause", value, expected);
      return "";
    end
    if (cal_ref_sticky_exact()) begin
      if (value != expected) begin
        int unsigned input_first = cal_ref_sticky_input_first();
        return $sformatf("STICKY 0x%08h, model 0x%08h (causes named 0x%04h; first refusal or run %s)", value,
                         expected, cal_ref_sticky_seen(), !input_first[31] ? "none" :
                         $sformatf("cause %0d, placed %s", input_first[3:0], input_first[30] ? "later" : "no later"));
      end
      return "";
    end
    if (value[31] ? !allowed[value[3:0]] : expected[31])
      return $sformatf("STICKY 0x%08h, model allows causes 0x%04h%s", value, allowed,
                       expected[31] ? "" : " or none");
    return "";
  endfunction

  task check_sticky();
    bit [31:0] value;
    string mismatch;
    axi.read_ok(REG_STICKY, value);
    mismatch = sticky_mismatch(value);
    if (mismatch != "") scoreboard.fail(mismatch);
  endtask

  function void summary();
    $display("%s: %0d frames admitted, %0d forwarded, %0d punted, %0d dropped, %0d partial, %0d lost as allowed, %0d lost to reset",
             test_name, scoreboard.frames_in, scoreboard.forwarded, scoreboard.punted,
             scoreboard.dropped, scoreboard.partial_seen, scoreboard.lost_allowed, scoreboard.lost_to_reset);
    $display("%s: input %0d beats, %0d frames, %0d refused, %0d aborted, %0d beats with two starts, %0d straddling starts",
             test_name, driver.beats, driver.frames_started, driver.refused, driver.aborted,
             driver.two_start_beats, driver.straddles);
    $display("%s: main %0d beats, %0d stalled; punt %0d beats, %0d stalled; %0d commits, %0d aborts",
             test_name, main_monitor.beats, main_monitor.stalled, punt_monitor.beats, punt_monitor.stalled,
             commands.commits, commands.aborts);
    if (scoreboard.lost_overflow + scoreboard.lost_punt_overflow > 0)
      $display("%s: frames missing or cut: %0d as OVERFLOW, %0d as PUNT_OVERFLOW", test_name,
               scoreboard.lost_overflow, scoreboard.lost_punt_overflow);
    if (scoreboard.latency_count > 0)
      $display("%s: start-to-start latency max %0d cycles, mean %0.1f", test_name, scoreboard.latency_max,
               real'(scoreboard.latency_sum) / scoreboard.latency_count);
  endfunction

  task finish();
    drain();
    check_counters();
    check_sticky();
    close_files();
    summary();
    if (scoreboard.errors == 0) begin
      $display("TEST PASSED");
      $display("PASS %s", test_name);
    end else begin
      $display("TEST FAILED: %s with %0d errors", test_name, scoreboard.errors);
      $fatal(1, "TEST FAILED");
    end
    $finish;
  endtask
endclass
