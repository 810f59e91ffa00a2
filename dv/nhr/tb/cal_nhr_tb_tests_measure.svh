// MEASUREMENT BASE
// Next hops on paths whose groups are up, so every frame is forwarded.
class cal_nhr_tb_measure_test extends cal_nhr_tb_test;
  int sizes[$];
  bit stop_sending;           // ends a background send_size

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  function void read_sizes(string name);
    string text;
    int value;
    int from = 0;
    if (!$value$plusargs({name, "=%s"}, text)) return;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        value = text.substr(from, i - 1).atoi();
        sizes.push_back(value);
        from = i + 1;
      end
    end
  endfunction

  task forwarding_tables();
    env.sweep();
    env.build_tables(64, 8, 64, 32, 0, 0);
  endtask

  // Frames as the engine emits them pushing two labels, at its 400 Gb/s for that size
  task send_size(int size, int count);
    env.driver.rate_gbps = 400.0 * (size + 8 + WIRE_OVERHEAD) / (size + WIRE_OVERHEAD);
    for (int i = 0; i < count && !stop_sending; i++) begin
      cal_nhr_tb_frame frame = env.generator.next();
      while (frame.data.size() < size + 8) frame.data.push_back(8'($urandom));
      while (frame.data.size() > size + 8) void'(frame.data.pop_back());
      frame.has_id = 0;
      frame.mac_error = 0;
      env.send_frame(frame);
      while (env.driver.pending.size() > 8) @(env.ctl.cb);
    end
  endtask
endclass

// THROUGHPUT
// Each size for a window of cycles. The input and output rates count bus bytes plus 20 bytes a
// frame, and in_ready must never be low while out_ready has been high.
class cal_nhr_tb_throughput_test extends cal_nhr_tb_measure_test;
  int window = 4000;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int value;
    if ($value$plusargs("window=%d", value)) window = value;
    read_sizes("sizes");
    if (sizes.size() == 0) sizes = '{64, 65, 89, 1518, 9216};
    env.scoreboard.keep_history = 1;
    env.generator.range_percent = 0;
    env.generator.any_nh_percent = 0;
  endfunction

  // Rate of frame starts, from the first to the last, in Gb/s of bus bytes plus overhead
  function real rate(longint first, longint last, int count, int size);
    if (count < 2 || last <= first) return 0.0;
    return real'(count - 1) * (size + 8 + WIRE_OVERHEAD) * 8.0 / (real'(last - first) * CLOCK_NS);
  endfunction

  virtual task body();
    forwarding_tables();
    foreach (sizes[i]) begin
      int size = sizes[i];
      real per_cycle = 400.0 * CLOCK_NS / 8.0 / (size + WIRE_OVERHEAD);
      int count = int'(per_cycle * window) + 4;
      int first = env.scoreboard.history.size();
      longint forwarded = env.scoreboard.forwarded;
      longint low_before = env.ready_low_unblocked;
      real offered;
      real delivered;
      real engine;
      cal_nhr_tb_frame head;
      cal_nhr_tb_frame tail;
      send_size(size, count);
      env.wait_sent();
      env.drain();
      head = env.scoreboard.history[first];
      tail = env.scoreboard.history[env.scoreboard.history.size()-1];
      offered = rate(head.start_cycle, tail.start_cycle, count, size);
      delivered = rate(head.out_cycle, tail.out_cycle, count, size);
      engine = delivered * (size + WIRE_OVERHEAD) / (size + 8 + WIRE_OVERHEAD);
      $display("NHR_THROUGHPUT size=%0d bus_length=%0d frames=%0d offered_gbps=%0.1f delivered_gbps=%0.1f engine_gbps=%0.1f lost=%0d in_ready_low=%0d",
               size, size + 8, count, offered, delivered, engine, count - (env.scoreboard.forwarded - forwarded),
               env.ready_low_unblocked - low_before);
      require(env.scoreboard.forwarded - forwarded == count, $sformatf("size %0d: %0d of %0d frames forwarded", size,
                                                                       env.scoreboard.forwarded - forwarded, count));
      require(env.ready_low_unblocked == low_before, $sformatf("size %0d: in_ready low %0d cycles with out_ready high",
                                                               size, env.ready_low_unblocked - low_before));
      require(engine >= 399.5, $sformatf("size %0d: %0.1f Gb/s delivered as the engine counts it", size, engine));
      env.scoreboard.history.delete();
    end
  endtask
endclass

// LATENCY
// Start of frame in to start of frame out for every size at line rate with out_ready high.
class cal_nhr_tb_latency_test extends cal_nhr_tb_measure_test;
  int per_size = 60;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int value;
    if ($value$plusargs("latency_frames=%d", value)) per_size = value;
    read_sizes("sizes");
    if (sizes.size() == 0) sizes = '{64, 65, 89, 1518, 9216};
    env.generator.range_percent = 0;
    env.generator.any_nh_percent = 0;
  endfunction

  virtual task body();
    forwarding_tables();
    foreach (sizes[i]) begin
      env.scoreboard.latency_max = 0;
      env.scoreboard.latency_sum = 0;
      env.scoreboard.latency_count = 0;
      send_size(sizes[i], per_size);
      env.wait_sent();
      env.drain();
      $display("NHR_LATENCY size=%0d bus_length=%0d frames=%0d max_cycles=%0d mean_cycles=%0.1f", sizes[i],
               sizes[i] + 8, env.scoreboard.latency_count, env.scoreboard.latency_max,
               real'(env.scoreboard.latency_sum) / (env.scoreboard.latency_count > 0 ? env.scoreboard.latency_count : 1));
      require(env.scoreboard.latency_count == per_size, $sformatf("size %0d: %0d of %0d frames measured", sizes[i],
                                                                  env.scoreboard.latency_count, per_size));
      require(env.scoreboard.latency_max <= 32, $sformatf("size %0d: latency %0d cycles", sizes[i],
                                                          env.scoreboard.latency_max));
    end
  endtask
endclass

// UPDATE RATE
// Table writes as fast as the register port takes them under 400 Gb/s of the shortest frames: NH
// stages in transactions of 16 with commits, bucket and path writes between them.
class cal_nhr_tb_update_rate_test extends cal_nhr_tb_measure_test;
  int writes = 600;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int value;
    if ($value$plusargs("writes=%d", value)) writes = value;
    env.generator.range_percent = 0;
    env.generator.any_nh_percent = 0;
  endfunction

  virtual task body();
    longint first;
    longint last;
    int done = 0;
    int result;
    real rate;
    forwarding_tables();
    fork
      send_size(64, 60000);
    join_none
    wait_cycles(200);
    first = env.cycle;
    while (done < writes) begin
      for (int i = 0; i < 16 && done < writes; i++, done++) begin
        case (i % 4)
          0, 1: env.commands.stage(env.generator.nh_pool[$urandom_range(env.generator.nh_pool.size() - 1)], SLOT_PATH,
                                   $urandom_range(63));
          2: env.write_path(env.random_path(64 + $urandom_range(63), 32, 0));
          default: env.commands.buckets(2048 + 4 * $urandom_range(255), '{64, 65, 66, 67}, '{1, 1, 1, 1});
        endcase
      end
      env.commands.commit(result);
    end
    env.commands.wait_settled();
    last = env.commands.last_settle_cycle;
    rate = real'(writes) / ((last - first) * CLOCK_NS * 1.0e-9) / 1.0e6;
    $display("NHR_UPDATE_RATE writes=%0d cycles=%0d rate_mps=%0.1f under 400 Gb/s of 72-byte frames (target 10)",
             writes, last - first, rate);
    require(rate >= 10.0, $sformatf("%0.1f M table writes a second", rate));
    stop_sending = 1;
    env.wait_sent();
    quiet_point();
  endtask
endclass

// COMMIT LATENCY
// Each commit is pushed once the previous one has retired and every command has landed, then
// LAST_STATE is read back to back. The figure includes one register read, so it is an upper bound.
class cal_nhr_tb_commit_latency_test extends cal_nhr_tb_measure_test;
  int commits = 50;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int value;
    if ($value$plusargs("commits=%d", value)) commits = value;
    env.generator.range_percent = 0;
    env.generator.any_nh_percent = 0;
  endfunction

  virtual task body();
    int worst = 0;
    longint sum = 0;
    forwarding_tables();
    fork
      send_size(64, 100000);
    join_none
    for (int i = 0; i < commits; i++) begin
      int result;
      int unsigned txn = cal_nhr_ref_open_id();
      longint seen;
      bit [31:0] state;
      bit [31:0] id;
      int latency;
      env.commands.stage(env.generator.nh_pool[i % env.generator.nh_pool.size()], SLOT_PATH, $urandom_range(63));
      env.commands.wait_settled();
      env.commands.push(env.commands.opcode_word(OPCODE_COMMIT), result);
      do begin
        env.axi.read_ok(REG_LAST_STATE, state);
        seen = env.axi.read_cycle;
        env.axi.read_ok(REG_LAST_ID, id);
      end while (!(id == txn && state[1:0] inside {STATE_COMMITTED, STATE_RETIRED}) && seen - env.commands.last_push_cycle < 2000);
      latency = int'(seen - env.commands.last_push_cycle);
      if (latency > worst) worst = latency;
      sum += latency;
      env.commands.finish(txn, result);
      env.commands.wait_retired(txn, seen);
    end
    $display("NHR_COMMIT_LATENCY commits=%0d max_cycles=%0d mean_cycles=%0.1f from the COMMIT write to COMMITTED read (target 64)",
             commits, worst, real'(sum) / commits);
    require(worst <= 64, $sformatf("a commit took %0d cycles", worst));
    stop_sending = 1;
    env.wait_sent();
    quiet_point();
  endtask
endclass

// HASH BALANCE
// Distinct random flows into one group at a time, with 2, 4, 8 and 16 paths on 16 buckets and 3 to 15
// path counts on 4,096 buckets whose counts differ by at most one. Every path's share of the
// frames must lie within 10 % of the mean.
class cal_nhr_tb_hash_balance_test extends cal_nhr_tb_measure_test;
  int flows = 65536;
  int path_counts[$] = '{2, 4, 8, 16, 3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15};

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int value;
    if ($value$plusargs("flows=%d", value)) flows = value;
    env.scoreboard.keep_history = 1;
    env.driver.rate_gbps = 0.0;
    env.generator.max_len = 96;
    env.generator.short_percent = 0;
    env.generator.min_len = 64;
  endfunction

  virtual task body();
    int worst_all = 0;
    env.sweep();
    for (int p = 0; p < 16; p++) begin
      cal_nhr_tb_path entry = env.random_path(p, 1, 0);
      entry.primary_dest = p;
      env.write_path(entry);
    end
    env.bring_up('{0});
    foreach (path_counts[g]) begin
      int n = path_counts[g];
      int k = (n & (n - 1)) == 0 ? 4 : 12;
      int members[$];
      int base;
      int nh = 100 + g;
      int counts[16];
      int first = env.scoreboard.history.size();
      real mean;
      int worst = 0;
      for (int p = 0; p < n; p++) members.push_back(p);
      env.next_bucket = 0;
      env.write_group(k, members, base);
      env.commands.stage(nh, SLOT_GROUP, base, k);
      env.commands.commit_retire();
      env.generator.nh_pool = '{nh};
      env.send(flows);
      env.wait_sent();
      env.drain();
      for (int i = first; i < env.scoreboard.history.size(); i++)
        if (env.scoreboard.history[i].seen) counts[env.scoreboard.history[i].out_dest % 16]++;
      env.scoreboard.history.delete();
      mean = real'(flows) / n;
      for (int p = 0; p < n; p++) begin
        int deviation = int'(1000.0 * (counts[p] > mean ? counts[p] - mean : mean - counts[p]) / mean);
        if (deviation > worst) worst = deviation;
      end
      if (worst > worst_all) worst_all = worst;
      $display("NHR_HASH_BALANCE paths=%0d buckets=%0d flows=%0d worst_deviation=%0.1f%% (target 10%%)", n, 1 << k,
               flows, worst / 10.0);
      require(worst <= 100, $sformatf("%0d paths: a share %0.1f %% from the mean", n, worst / 10.0));
    end
    env.check_all();
  endtask
endclass
