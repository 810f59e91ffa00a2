// TABLE CONTENT THE TEST SET UP

class cal_nhr_tb_path;
  int index;
  bit primary_valid;
  int primary_dest;
  int primary_adj;
  int primary_group;
  bit backup_valid;
  int backup_dest;
  int backup_adj;
  int backup_group;
endclass

// ENVIRONMENT

class cal_nhr_tb_env;
  virtual cal_tb_ctl_if ctl;
  virtual cal_nhr_tb_in_if in_vif;
  virtual cal_nhr_tb_out_if out_vif;
  virtual cal_nhr_tb_backdoor_if backdoor;
  cal_nhr_tb_clock clock;
  cal_nhr_tb_frame_gen generator;
  cal_nhr_tb_driver driver;
  cal_nhr_tb_monitor monitor;
  cal_nhr_tb_ready_driver ready;
  cal_nhr_tb_prot_driver prot;
  cal_nhr_tb_axi_master axi;
  cal_nhr_tb_cmd_driver commands;
  cal_nhr_tb_scoreboard scoreboard;

  int unsigned nh_entries;
  int unsigned buckets;
  int unsigned paths;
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
  longint reset_release;      // first edge with rst low
  bit beat_at_release;        // the first beat after reset is on the bus as rst falls
  bit release_beat;           // such a beat was put on the bus
  bit events_in_reset;        // random events keep coming while rst is high
  event reset_done;

  // Watchdog
  longint last_progress;
  int hang_cycles = 20000;
  int hold_cycles = 25000;    // limits_fill holds the output for up to 20000 cycles
  longint hold_start;
  longint cycle_limit = 4000000;
  int drain_cycles = 4000;

  // Ready watch: edges where in_ready was low while out_ready had been high for a while
  longint ready_low_unblocked;
  int out_ready_run;

  // Configuration at reset
  int unsigned etype = 32'h8847;
  int unsigned tag_types = 32'h88A8_8100;
  int unsigned hash_fields = 32'h1F;
  int unsigned hash_seed = 0;

  // Tables the test set up
  cal_nhr_tb_path path_table[int];
  int nh_path[$];             // next hops with a PATH slot
  int nh_group[$];            // next hops with a GROUP slot
  int nh_drop[$];             // next hops with a DROP slot
  int next_bucket;
  int groups_up[$];

  function new(virtual cal_tb_ctl_if ctl, virtual cal_nhr_tb_in_if in_bus, virtual cal_nhr_tb_out_if out_bus,
               virtual cal_nhr_tb_prot_if prot_bus, virtual cal_tb_axi_if axi_bus, int unsigned nh_entries,
               int unsigned buckets, int unsigned paths);
    this.ctl = ctl;
    this.in_vif = in_bus;
    this.out_vif = out_bus;
    this.nh_entries = nh_entries;
    this.buckets = buckets;
    this.paths = paths;
    clock = new();
    scoreboard = new();
    generator = new();
    generator.nh_entries = nh_entries;
    driver = new();
    driver.vif = in_bus;
    driver.scoreboard = scoreboard;
    monitor = new();
    monitor.vif = out_bus;
    monitor.scoreboard = scoreboard;
    ready = new();
    ready.vif = out_bus;
    prot = new();
    prot.vif = prot_bus;
    axi = new();
    axi.vif = axi_bus;
    axi.scoreboard = scoreboard;
    axi.clock = clock;
    commands = new();
    commands.axi = axi;
    commands.scoreboard = scoreboard;
    commands.clock = clock;
  endfunction

  // FILES

  function void open_files();
    string frames;
    scoreboard.verbose = $test$plusargs("verbose");
    if (!$value$plusargs("outprefix=%s", out_dir)) out_dir = "";
    if (out_dir != "") begin
      scoreboard.fd_keys = $fopen({out_dir, "keys.txt"}, "w");
      if (scoreboard.fd_keys == 0) scoreboard.fail($sformatf("cannot write into %s", out_dir));
    end
    if ($value$plusargs("frames=%s", frames)) begin
      frame_file = $fopen(frames, "r");
      if (frame_file == 0) scoreboard.fail($sformatf("cannot read frame file %s", frames));
    end
  endfunction

  function void close_files();
    if (scoreboard.fd_keys != 0) $fclose(scoreboard.fd_keys);
    if (frame_file != 0) $fclose(frame_file);
  endfunction

  // A line of the frame file: flags, port, next hop, ttl_valid, ttl and the bytes
  function cal_nhr_tb_frame from_line(int unsigned flags, int port, int unsigned nh, int ttl_valid, int unsigned ttl,
                                      string hex);
    cal_nhr_tb_frame frame = new();
    frame.id = generator.next_id++;
    frame.port = port & 3;
    frame.nh = nh & 16'hFFFF;
    frame.ttl_valid = ttl_valid != 0;
    frame.ttl = ttl & 8'hFF;
    frame.mac_error = flags[0];
    frame.has_id = 0;
    for (int i = 0; i + 1 < hex.len(); i += 2) frame.data.push_back(8'(hex.substr(i, i + 1).atohex()));
    return frame;
  endfunction

  function cal_nhr_tb_frame next_frame();
    int unsigned flags;
    int port;
    int unsigned nh;
    int ttl_valid;
    int unsigned ttl;
    string hex;
    if (frame_file != 0) begin
      if ($fscanf(frame_file, "%h %d %h %d %h %s", flags, port, nh, ttl_valid, ttl, hex) == 6)
        return from_line(flags, port, nh, ttl_valid, ttl, hex);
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
      clock.cycle = cycle;
      scoreboard.cycle = cycle;
      monitor.sample(cycle);
      ready.step();
      watch_ready();
      axi.observe(cycle);

      // rst rises at the edge after the one that starts a reset and stays high for reset_left edges
      if (reset_starting) begin
        driver.cut(reset_tail);
        scoreboard.reset();
        reset_starting = 0;
        in_reset = 1;
        prot.step(cycle, 1, 0);
        ctl.cb.rst <= 1'b1;
        driver.idle();
        continue;
      end
      if (reset_left > 0) begin
        // Events driven at the last reset edge would be taken after it, so they stop one edge early
        prot.step(cycle, 0, events_in_reset && reset_left > 1);
        reset_left--;
        if (reset_left == 0) begin
          ctl.cb.rst <= 1'b0;
          restart_model();
          in_reset = 0;
          reset_release = cycle + 1;
          ->reset_done;
          if (beat_at_release) begin
            refill();
            driver.step(cycle);
            release_beat = driver.beat_waiting;
          end else begin
            driver.idle();
          end
        end else begin
          driver.idle();
        end
        continue;
      end
      prot.step(cycle, cycle > reset_release, 1);

      refill();
      driver.step(cycle);
      scoreboard.step(cycle);
      watchdog();
    end
  endtask

  function void refill();
    while (frames_to_send > 0 && driver.pending.size() < queue_depth) begin
      cal_nhr_tb_frame frame = next_frame();
      if (frame == null) break;
      driver.pending.push_back(frame);
      frames_to_send--;
    end
  endfunction

  function void watch_ready();
    if (in_reset || cycle <= reset_release + 1) begin
      out_ready_run = 0;
      return;
    end
    if (out_ready_run >= 4 && !in_vif.driver_cb.ready) ready_low_unblocked++;
    out_ready_run = out_vif.monitor_cb.ready ? out_ready_run + 1 : 0;
  endfunction

  function void watchdog();
    if (scoreboard.idle() && !driver.busy()) last_progress = cycle;
    if (monitor.last_transfer == cycle || driver.last_taken == cycle) last_progress = cycle;
    if (ready.stall_left > 0 && !ready.hold_low) last_progress = cycle;
    if (!ready.hold_low) hold_start = cycle;
    if (cycle - hold_start > hold_cycles) begin
      scoreboard.fail($sformatf("out_ready held low for more than %0d cycles with %0d frames outstanding",
                                hold_cycles, scoreboard.pending()));
      summary();
      $fatal(1, "TEST FAILED: output held");
    end
    if (cycle - last_progress > hang_cycles) begin
      scoreboard.fail($sformatf("no progress for %0d cycles with %0d frames outstanding", hang_cycles,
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
    if (cal_nhr_ref_init(nh_entries, buckets, paths) != 0)
      scoreboard.fail($sformatf("model refuses sizes %0d, %0d, %0d", nh_entries, buckets, paths));
    cal_nhr_ref_config(etype, tag_types[15:0], tag_types[31:16], hash_fields, hash_seed);
    path_table.delete();
    nh_path.delete();
    nh_group.delete();
    nh_drop.delete();
    groups_up.delete();
    next_bucket = 0;
    generator.nh_pool.delete();
    generator.flow_headers.delete();
    generator.flow_ip_offset.delete();
    generator.flow_ip_version.delete();
    generator.flow_nh.delete();
  endfunction

  // Reset for the given cycles with the register port idle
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
    if (value != {8'd8, 8'd6, 8'd4, 8'($clog2(nh_entries))})
      scoreboard.fail($sformatf("CONFIG 0x%08h with NH_ENTRIES %0d", value, nh_entries));
    axi.read_ok(REG_SIZES, value);
    if (value != {8'd0, 8'd10, 8'($clog2(paths)), 8'($clog2(buckets))})
      scoreboard.fail($sformatf("SIZES 0x%08h with BUCKETS %0d and PATHS %0d", value, buckets, paths));
  endtask

  // Returns the edge at which the sweep was seen to end
  task wait_sweep(output longint ended);
    bit [31:0] status;
    longint limit = cycle + longint'(buckets > paths ? buckets : paths) + nh_entries / 8 + 4000;
    forever begin
      axi.read_ok(REG_CMD_STATUS, status);
      if (!status[16]) begin
        ended = axi.read_cycle;
        return;
      end
      if (cycle > limit) begin
        scoreboard.fail("clear sweep does not end");
        ended = cycle;
        return;
      end
    end
  endtask

  task sweep();
    longint ended;
    wait_sweep(ended);
  endtask

  // TABLE SET-UP

  function cal_nhr_tb_path random_path(int index, int groups, int backup_percent = 50);
    cal_nhr_tb_path entry = new();
    entry.index = index;
    entry.primary_valid = 1;
    entry.primary_dest = $urandom_range(12'hFFF);
    entry.primary_adj = $urandom_range(16'hFFFF);
    entry.primary_group = $urandom_range(groups - 1);
    entry.backup_valid = $urandom_range(99) < backup_percent;
    entry.backup_dest = $urandom_range(12'hFFF);
    entry.backup_adj = $urandom_range(16'hFFFF);
    entry.backup_group = $urandom_range(groups - 1);
    return entry;
  endfunction

  task write_path(cal_nhr_tb_path entry);
    path_table[entry.index] = entry;
    commands.path(entry.index, entry.primary_valid, entry.primary_dest, entry.primary_adj, entry.primary_group,
                  entry.backup_valid, entry.backup_dest, entry.backup_adj, entry.backup_group);
  endtask

  // A bucket array of 2^k entries at a fresh aligned base, pointing at the given paths in turn
  task write_group(int k, int members[$], output int base, input int invalid_percent = 0);
    int size = 1 << k;
    base = (next_bucket + size - 1) / size * size;
    if (base + size > buckets) base = 0;
    next_bucket = base + size;
    for (int first = 0; first < size; first += 4) begin
      int targets[$];
      bit valid[$];
      for (int i = first; i < first + 4 && i < size; i++) begin
        targets.push_back(members[i % members.size()]);
        valid.push_back($urandom_range(99) >= invalid_percent);
      end
      commands.buckets(base + first, targets, valid);
    end
  endtask

  task bring_up(int groups[$]);
    foreach (groups[i]) begin
      commands.up(groups[i]);
      groups_up.push_back(groups[i]);
    end
  endtask

  // Paths, groups over them and next hops of each kind, committed and retired, with the
  // protection groups of the paths brought up
  task build_tables(int path_count = 64, int group_count = 16, int nh_count = 96, int prot_count = 32,
                    int backup_percent = 50, int drop_percent = 5);
    int result;
    int used_nh[int];
    int up_groups[$];
    for (int i = 0; i < path_count; i++) write_path(random_path(i, prot_count, backup_percent));
    for (int g = 0; g < prot_count; g++) up_groups.push_back(g);
    bring_up(up_groups);
    for (int i = 0; i < nh_count; i++) begin
      int nh;
      int roll = $urandom_range(99);
      do nh = $urandom_range(nh_entries - 1);
      while (used_nh.exists(nh));
      used_nh[nh] = 1;
      if (i > 0 && i % TRANSACTION_LIMIT == 0) commands.commit_retire();
      if (roll < drop_percent) begin
        commands.stage(nh, SLOT_DROP, $urandom_range(16'hFFFF), $urandom_range(15));
        nh_drop.push_back(nh);
      end else if (roll < 50 || group_count == 0) begin
        commands.stage(nh, SLOT_PATH, $urandom_range(path_count - 1));
        nh_path.push_back(nh);
      end else begin
        int members[$];
        int k = $urandom_range(4);
        int base;
        int member_count = $urandom_range(8, 1);
        for (int m = 0; m < member_count; m++) members.push_back($urandom_range(path_count - 1));
        write_group(k, members, base);
        commands.stage(nh, SLOT_GROUP, base, k);
        nh_group.push_back(nh);
      end
      generator.nh_pool.push_back(nh);
    end
    commands.commit_retire();
  endtask

  // TRAFFIC

  task send(int count);
    frames_to_send += count;
  endtask

  task send_frame(cal_nhr_tb_frame frame);
    driver.pending.push_back(frame);
  endtask

  task wait_sent();
    while (frames_to_send > 0 || driver.busy()) @(ctl.cb);
  endtask

  // Wait until the output has given back every frame or stayed quiet
  task drain();
    longint quiet = 0;
    wait_sent();
    ready.release_all();
    while (!scoreboard.idle() && quiet < drain_cycles) begin
      @(ctl.cb);
      if (monitor.last_transfer == cycle) quiet = 0;
      else quiet++;
    end
    repeat (scoreboard.judge_delay + 16) @(ctl.cb);
    scoreboard.step(cycle);
    scoreboard.drain_end();
  endtask

  // CHECKS AT QUIET POINTS

  task check_counters();
    longint unsigned device[COUNTERS];
    longint unsigned model[COUNTERS];
    longint unsigned device_sum = 0;
    bit [31:0] value;
    for (int i = 0; i < COUNTERS; i++) begin
      axi.read_counter(i, device[i]);
      model[i] = {cal_nhr_ref_counter_hi(i), cal_nhr_ref_counter_lo(i)};
    end
    for (int i = 0; i < COUNTERS; i++) begin
      longint unsigned spread = cal_nhr_ref_counter_spread(i);
      if (device[i] + spread < model[i] || device[i] > model[i] + spread)
        scoreboard.fail($sformatf("counter %0d is %0d, model %0d (spread %0d)", i, device[i], model[i], spread));
      if (i <= CAUSE_PATH_DOWN) begin
        device_sum += device[i];
      end
    end
    // Every frame counts once, under forwarded or one cause, and refused frames under CONTRACT
    if (device_sum != scoreboard.judged + driver.refused_since_reset) begin
      string text = "";
      for (int i = 0; i < COUNTERS; i++) text = {text, $sformatf(" %0d/%0d", device[i], model[i])};
      scoreboard.fail($sformatf("forwarded and dropped frames sum to %0d, %0d judged and %0d refused (counters, design/model:%s)",
                                device_sum, scoreboard.judged, driver.refused_since_reset, text));
    end
    axi.read_ok(REG_SEQ_NEXT, value);
    if (value != scoreboard.next_seq)
      scoreboard.fail($sformatf("SEQ_NEXT %0d, %0d frames accepted", value, scoreboard.next_seq));
  endtask

  task check_sticky();
    bit [31:0] value;
    int unsigned allowed = cal_nhr_ref_sticky_allowed();
    axi.read_ok(REG_STICKY, value);
    if (value[30:3] != 0) scoreboard.fail($sformatf("STICKY 0x%08h sets reserved bits", value));
    else if (value[31] ? !allowed[value[2:0]] || value[2:0] == 0 : !allowed[0])
      scoreboard.fail($sformatf("STICKY 0x%08h, model 0x%08h (allowed causes 0x%02h)", value, cal_nhr_ref_sticky(),
                                allowed));
  endtask

  task clear_sticky();
    axi.write_ok(REG_STICKY, 32'h8000_0000);
    cal_nhr_ref_sticky_clear();
  endtask

  // Every view the model keeps, once the output and the commands are quiet
  task check_all();
    repeat (16) @(ctl.cb);
    check_counters();
    check_sticky();
    commands.check_status();
    commands.check_protection();
  endtask

  function void summary();
    $display("%s: %0d frames accepted, %0d forwarded (%0d on backup), %0d dropped, %0d aborted seen in part, %0d lost to reset",
             test_name, scoreboard.frames_in, scoreboard.forwarded, scoreboard.backups, scoreboard.dropped,
             scoreboard.aborted_seen, scoreboard.lost_to_reset);
    $display("%s: drops by cause: contract %0d, nh_range %0d, nh_miss %0d, bucket_invalid %0d, path_invalid %0d, path_down %0d",
             test_name, scoreboard.drop_causes[CAUSE_CONTRACT], scoreboard.drop_causes[CAUSE_NH_RANGE],
             scoreboard.drop_causes[CAUSE_NH_MISS], scoreboard.drop_causes[CAUSE_BUCKET_INVALID],
             scoreboard.drop_causes[CAUSE_PATH_INVALID], scoreboard.drop_causes[CAUSE_PATH_DOWN]);
    $display("%s: input %0d beats, %0d held, %0d refused, %0d aborted, %0d two-start beats, %0d three-end beats, %0d one-segment frames, %0d straddling starts",
             test_name, driver.beats, driver.held_cycles, driver.refused, driver.aborted, driver.two_start_beats,
             driver.three_end_beats, driver.single_segment_frames, driver.straddles);
    $display("%s: output %0d beats, %0d stalled, %0d beats with three ends; %0d events (%0d cycles with four); %0d commits, %0d aborts, %0d table writes",
             test_name, monitor.beats, monitor.stalled, monitor.ends_in_beat[3], prot.events, prot.cycles_with_four,
             commands.commits, commands.aborts, commands.table_writes);
    if (scoreboard.latency_count > 0)
      $display("%s: start-to-start latency max %0d cycles, mean %0.1f", test_name, scoreboard.latency_max,
               real'(scoreboard.latency_sum) / scoreboard.latency_count);
  endfunction

  task finish();
    drain();
    check_all();

    // A frame cut by reset is forgotten by the monitor, so only a start left open now counts
    if (monitor.open != null)
      scoreboard.fail($sformatf("output frame started at edge %0d has no end after the drain",
                                monitor.open.start_cycle));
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
