// INTERRUPT
// IRQ_ENABLE bit 0 raises irq while STICKY is valid and bit 1 while any event flag is set. Each
// step writes one register and compares irq with what the model's STICKY and flags give. irq is
// also watched through a reset with both sources set.
class cal_nhr_tb_irq_test extends cal_nhr_tb_test;
  int settle_cycles = 4;      // irq follows a register change within this many edges
  bit [1:0] enable;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  function bit model_irq();
    bit flags = 0;
    for (int w = 0; w < PROT_WINDOWS; w++) if (cal_nhr_ref_prot_flags(w) != 0) flags = 1;
    return (enable[0] && cal_nhr_ref_sticky()[31]) || (enable[1] && flags);
  endfunction

  // irq must reach the model's value within settle_cycles and then hold it
  task expect_irq(string what);
    bit expected = model_irq();
    int waited = 0;
    @(negedge env.ctl.clk);
    while (env.ctl.irq !== expected && waited < settle_cycles) begin
      @(negedge env.ctl.clk);
      waited++;
    end
    for (int i = 0; i < 16; i++) begin
      if (env.ctl.irq !== expected) begin
        require(0, $sformatf("%s: irq %b, expected %0d (IRQ_ENABLE %0d)", what, env.ctl.irq, expected, enable));
        return;
      end
      @(negedge env.ctl.clk);
    end
  endtask

  task set_enable(bit [1:0] value);
    bit [31:0] readback;
    enable = value;
    env.axi.write_ok(REG_IRQ_ENABLE, 32'(value));
    env.axi.read_ok(REG_IRQ_ENABLE, readback);
    require(readback == 32'(value), $sformatf("IRQ_ENABLE reads 0x%08h after a write of %0d", readback, value));
  endtask

  // irq stays low through traffic and events while nothing enables it
  task watch_low(int cycles, string what);
    for (int i = 0; i < cycles; i++) begin
      @(negedge env.ctl.clk);
      if (env.ctl.irq !== 1'b0) begin
        require(0, $sformatf("%s: irq %b with IRQ_ENABLE %0d", what, env.ctl.irq, enable));
        return;
      end
    end
  endtask

  virtual task body();
    int good_nh = 40;
    int miss_nh = 41;
    bit [31:0] value;
    bit in_reset_high = 0;

    env.axi.read_ok(REG_IRQ_ENABLE, value);
    $display("irq: IRQ_ENABLE 0x%08h after reset", value);
    enable = value[1:0];
    require(env.ctl.irq === 1'b0, "irq high after reset");
    env.sweep();
    env.write_path(env.random_path(0, 1, 0));
    env.bring_up('{0});
    env.commands.stage(good_nh, SLOT_PATH, 0);
    env.commands.commit_retire();
    env.generator.nh_pool = '{good_nh};

    // STICKY source
    set_enable(2'b01);
    expect_irq("sticky enabled, STICKY clear");
    env.send(40);
    env.wait_sent();
    quiet_point();
    expect_irq("forwarded frames only");
    set_enable(2'b00);
    for (int f = 0; f < 4; f++) env.send_frame(frame_to(miss_nh));
    env.wait_sent();
    fork
      watch_low(200, "drops with irq disabled");
      quiet_point();
    join
    require(cal_nhr_ref_sticky()[31], "model STICKY not valid after NH_MISS frames");
    expect_irq("STICKY valid, irq disabled");
    set_enable(2'b10);
    expect_irq("STICKY valid, only the flag source enabled");
    set_enable(2'b01);
    expect_irq("STICKY valid and enabled");
    set_enable(2'b00);
    expect_irq("STICKY source disabled again");
    set_enable(2'b01);
    expect_irq("STICKY source enabled again");
    env.clear_sticky();
    expect_irq("STICKY cleared");

    // Event flag source
    set_enable(2'b01);
    env.prot.fire('{5, -1, -1, -1});
    fork
      watch_low(100, "event with only the STICKY source enabled");
      while (env.prot.busy()) @(env.ctl.cb);
    join
    expect_irq("flag set, flag source disabled");
    set_enable(2'b10);
    expect_irq("flag set and enabled");
    env.prot.fire('{-1, -1, 40, -1});
    while (env.prot.busy()) @(env.ctl.cb);
    expect_irq("flags in two windows");
    env.commands.clear_flags(0, 1 << 5);
    expect_irq("flag of window 0 cleared, window 1 still set");
    env.commands.clear_flags(1, 1 << (40 % 32));
    expect_irq("every flag cleared");

    // Both sources, then a reset with both set
    set_enable(2'b11);
    env.prot.fire('{7, -1, -1, -1});
    while (env.prot.busy()) @(env.ctl.cb);
    expect_irq("flag set, both enabled");
    env.commands.clear_flags(0, 1 << 7);
    expect_irq("flag cleared, both enabled");
    for (int f = 0; f < 4; f++) env.send_frame(frame_to(miss_nh));
    env.prot.fire('{9, -1, -1, -1});
    env.wait_sent();
    quiet_point();
    expect_irq("STICKY and a flag, both enabled");
    require(env.ctl.irq === 1'b1, "irq low with both sources set and enabled");
    fork
      env.reset(6);
      begin
        // From the first edge with rst high on, irq stays low
        while (!env.in_reset) @(env.ctl.cb);
        @(env.ctl.cb);
        while (env.in_reset) begin
          @(negedge env.ctl.clk);
          if (env.ctl.irq !== 1'b0) in_reset_high = 1;
          @(env.ctl.cb);
        end
      end
    join
    require(!in_reset_high, "irq high during reset");
    env.axi.read_ok(REG_IRQ_ENABLE, value);
    enable = value[1:0];
    expect_irq("after reset");
    set_enable(2'b11);
    expect_irq("both enabled after reset, nothing pending");
    env.sweep();
    quiet_point();
    expect_irq("end");
  endtask
endclass

// FLAG CLEAR AND EVENT IN ONE CYCLE
// A PROT_FLAGS clear and an event on the same group at every offset around the write, so that some
// land in the same cycle, where the flag must stay set. The model hears both at the edges that took
// them. A second group in the same clear has no event and must clear.
class cal_nhr_tb_flag_clear_event_test extends cal_nhr_tb_prot_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int offsets[int];
    build_protected();
    env.send(1500);
    for (int trial = 0; trial < 48; trial++) begin
      int group = 32 * (trial % 3) + trial % 8;
      int other = group + 16;
      int delay = trial % 12;       // edges to the event, against four to the write and two more to the clear
      int window = group / 32;
      bit [1:0] resp;
      bit [31:0] flags;
      int offset;

      // Both flags set, then the clear with an event on one of the groups
      env.prot.fire('{group, other, -1, -1});
      while (env.prot.busy()) @(env.ctl.cb);
      fork
        begin
          repeat (4) @(env.ctl.cb);
          env.axi.write(12'(REG_PROT_FLAGS + 4 * window), (1 << (group % 32)) | (1 << (other % 32)), resp);
        end
        begin
          repeat (delay) @(env.ctl.cb);
          env.prot.fire('{-1, -1, group, -1});
        end
      join
      while (env.prot.busy()) @(env.ctl.cb);
      require(resp == RESP_OKAY, $sformatf("PROT_FLAGS(%0d) clear answered %0d", window, resp));
      offset = int'(env.prot.last_event_cycle - env.axi.write_taken_cycle - env.axi.CLEAR_EDGES);
      offsets[offset] = offsets.exists(offset) ? offsets[offset] + 1 : 1;
      wait_cycles(4);
      env.axi.read_ok(12'(REG_PROT_FLAGS + 4 * window), flags);
      if (flags != cal_nhr_ref_prot_flags(window))
        require(0, $sformatf("event %0d edges after the clear edge: PROT_FLAGS(%0d) 0x%08h, model 0x%08h", offset,
                             window, flags, cal_nhr_ref_prot_flags(window)));
      if (offset >= 0) require(flags[group%32], $sformatf("event %0d edges after the clear: flag of group %0d clear",
                                                          offset, group));
      require(!flags[other%32], $sformatf("group %0d, cleared without an event, keeps its flag", other));

      // Start the next trial with clear flags
      env.commands.clear_flags(window, '1);
      env.commands.clear_flags(0, '1);
    end
    foreach (offsets[o]) $display("flag_clear_event: event %0d edges after the clear edge in %0d trials", o, offsets[o]);
    require(offsets.exists(0), "no event met its clear in one cycle");
    require(offsets.exists(-1) && offsets.exists(1), "no event one cycle before or after its clear");
    env.wait_sent();
    quiet_point();
  endtask
endclass

// HASH CONFIGURATION
// ETYPE, TAG_TYPES, HASH_FIELDS and HASH_SEED change between bursts while no traffic flows. Frames
// go to a group of 16 buckets over 16 paths, so the hash shows in every result. Each setting writes
// its own key file with the options of the tshark check.
class cal_nhr_tb_config_hash_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.generator.max_len = 400;
    env.generator.other_percent = 15;
    env.generator.ipv4_percent = 20;
    env.generator.ipv6_percent = 20;
    env.generator.tag_percent = 40;
  endfunction

  task expect_register(bit [11:0] addr, bit [31:0] expected, string name);
    bit [31:0] value;
    env.axi.read_ok(addr, value);
    require(value == expected, $sformatf("%s reads 0x%08h, expected 0x%08h", name, value, expected));
  endtask

  // A new setting with the output quiet, and a key file of its own
  task setting(int number, int unsigned etype, int unsigned tag0, int unsigned tag1, int unsigned fields,
               int unsigned seed);
    int fd;
    env.etype = etype;
    env.tag_types = {tag1[15:0], tag0[15:0]};
    env.hash_fields = fields;
    env.hash_seed = seed;
    env.axi.write_ok(REG_ETYPE, etype);
    env.axi.write_ok(REG_TAG_TYPES, env.tag_types);
    env.axi.write_ok(REG_HASH_FIELDS, fields);
    env.axi.write_ok(REG_HASH_SEED, seed);
    expect_register(REG_ETYPE, etype, "ETYPE");
    expect_register(REG_TAG_TYPES, env.tag_types, "TAG_TYPES");
    expect_register(REG_HASH_FIELDS, fields, "HASH_FIELDS");
    expect_register(REG_HASH_SEED, seed, "HASH_SEED");
    cal_nhr_ref_config(etype, tag0, tag1, fields, seed);
    env.generator.etype = etype;
    env.generator.tag_type0 = tag0;
    env.generator.tag_type1 = tag1;
    if (env.out_dir == "") return;
    if (env.scoreboard.fd_keys != 0) $fclose(env.scoreboard.fd_keys);
    env.scoreboard.fd_keys = $fopen($sformatf("%skeys_%0d.txt", env.out_dir, number), "w");
    fd = $fopen($sformatf("%skeys_%0d.options", env.out_dir, number), "w");
    if (env.scoreboard.fd_keys == 0 || fd == 0) begin
      require(0, $sformatf("cannot write the key files of setting %0d", number));
      return;
    end
    $fdisplay(fd, "--etype 0x%04h --tags 0x%04h,0x%04h --hash-fields 0x%02h", etype, tag0, tag1, fields);
    $fclose(fd);
  endtask

  task burst();
    env.send(300);
    env.wait_sent();
    quiet_point();
    require(exact(), "the model leaves a count open");
  endtask

  virtual task body();
    int base;
    int members[$];
    env.sweep();
    expect_register(REG_ETYPE, 32'h8847, "ETYPE after reset");
    expect_register(REG_TAG_TYPES, 32'h88A8_8100, "TAG_TYPES after reset");
    expect_register(REG_HASH_FIELDS, 32'h1F, "HASH_FIELDS after reset");
    expect_register(REG_HASH_SEED, 0, "HASH_SEED after reset");
    for (int p = 0; p < 16; p++) begin
      env.write_path(env.random_path(p, 1, 0));
      members.push_back(p);
    end
    env.bring_up('{0});
    env.write_group(4, members, base);
    env.commands.stage(600, SLOT_GROUP, base, 4);
    env.commands.commit_retire();
    env.generator.nh_pool = '{600};

    // Default setting into keys.txt, then the others
    burst();
    setting(1, 'h8847, 'h8100, 'h88A8, 'h1F, 'h1234_5678);
    burst();
    setting(2, 'h8848, 'h88A8, 'h8100, 'h0B, 'hFFFF_FFFF);
    burst();
    setting(3, 'h8847, 'h9100, 'h8100, 'h16, 'h0000_0001);
    burst();
    setting(4, 'h8848, 'h8100, 'h9100, 'h01, 'hC0DE_0000);
    burst();
    setting(5, 'h8847, 'h8100, 'h88A8, 'h1F, 0);
    burst();
    require(env.scoreboard.forwarded >= 1700, $sformatf("only %0d frames forwarded", env.scoreboard.forwarded));
  endtask
endclass

// MAC ERRORS
// Frames with in_error on their end segment, forwarded and dropped under every cause, short and
// long, the long ones cut through before the error arrives. A forwarded one leaves with error and
// counts as forwarded and upstream; a dropped one counts under its cause alone. STICKY names only
// drop causes.
class cal_nhr_tb_mac_error_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.rate_gbps = 0.0;
  endfunction

  task burst(int nh, int count, int min_len, int max_len, int error_percent);
    for (int f = 0; f < count; f++) begin
      cal_nhr_tb_frame frame = frame_to(nh, $urandom_range(max_len, min_len));
      frame.mac_error = $urandom_range(99) < error_percent;
      env.send_frame(frame);
    end
  endtask

  task phase(string what);
    bit [31:0] sticky;
    env.wait_sent();
    quiet_point();
    require(exact(), $sformatf("%s: the model leaves a count open", what));
    env.axi.read_ok(REG_STICKY, sticky);
    require(sticky == cal_nhr_ref_sticky(), $sformatf("%s: STICKY 0x%08h, model 0x%08h", what, sticky,
                                                       cal_nhr_ref_sticky()));
    env.clear_sticky();
  endtask

  virtual task body();
    int causes[$] = '{CAUSE_NH_MISS, CAUSE_PATH_DOWN, CAUSE_NH_RANGE, CAUSE_BUCKET_INVALID, CAUSE_PATH_INVALID};
    int next_hops[7];
    int base;
    int members[$] = '{0};
    longint unsigned upstream;
    env.sweep();
    env.write_path(env.random_path(0, 1, 0));
    env.commands.path(1, 0, 0, 0, 0);
    env.commands.path(2, 1, 12'h0AB, 16'hCDEF, 700, 0, 0, 0, 0);
    env.bring_up('{0});
    env.write_group(2, members, base, 100);
    env.commands.stage(10, SLOT_PATH, 0);
    env.commands.stage(12, SLOT_GROUP, base, 2);
    env.commands.stage(13, SLOT_PATH, 1);
    env.commands.stage(14, SLOT_PATH, 2);
    env.commands.commit_retire();
    next_hops[CAUSE_NONE] = 10;
    next_hops[CAUSE_NH_RANGE] = env.nh_entries + 3;
    next_hops[CAUSE_NH_MISS] = 11;
    next_hops[CAUSE_BUCKET_INVALID] = 12;
    next_hops[CAUSE_PATH_INVALID] = 13;
    next_hops[CAUSE_PATH_DOWN] = 14;
    env.clear_sticky();

    // Forwarded frames only, most with errors, from one segment to cut-through lengths
    burst(next_hops[CAUSE_NONE], 30, 29, 32, 70);
    burst(next_hops[CAUSE_NONE], 30, 33, 200, 70);
    burst(next_hops[CAUSE_NONE], 20, 1000, 3000, 70);
    phase("forwarded with errors");
    env.axi.read_counter(COUNT_UPSTREAM_ERROR, upstream);
    require(upstream > 0, "no upstream error counted");
    require(!cal_nhr_ref_sticky()[31], "model names a cause for forwarded frames");

    // Each drop cause first, all of its frames with errors, then forwarded and dropped mixed
    foreach (causes[i]) begin
      burst(next_hops[causes[i]], 6, 29, 600, 100);
      burst(next_hops[CAUSE_NONE], 6, 29, 600, 50);
      burst(next_hops[causes[(i + 1) % causes.size()]], 6, 29, 600, 50);
      phase($sformatf("cause %0d with errors", causes[i]));
    end

    // A frame with an error and a contract abort counts as CONTRACT only
    for (int round = 0; round < 4; round++) begin
      cal_nhr_tb_frame frame = frame_to(next_hops[CAUSE_NONE], 400);
      frame.mac_error = 1;
      frame.bad_empty_segment = 4 + round;
      env.send_frame(frame);
      burst(next_hops[CAUSE_NONE], 4, 29, 300, 100);
    end
    phase("errors and contract aborts");
  endtask
endclass

// FIRST CYCLE AFTER RESET
// Resets land in mid-traffic. As rst falls, a register read, a register write and an input beat are
// already presented, and each must be taken at the edge after the first edge with rst low. Some
// resets leave the rest of an input frame on the bus, which the checker hunts through.
class cal_nhr_tb_first_cycle_test extends cal_nhr_tb_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.gap_percent = 2;
    env.generator.max_len = 1500;
    env.generator.mac_error_percent = 2;
  endfunction

  // A setting that reset takes back; the environment keeps the reset values for the model
  function void tell_model(int unsigned fields, int unsigned seed);
    cal_nhr_ref_config(env.etype, env.tag_types[15:0], env.tag_types[31:16], fields, seed);
  endfunction

  virtual task body();
    int unsigned seed_now = env.hash_seed;
    for (int round = 0; round < 6; round++) begin
      bit [31:0] fields;
      bit [1:0] read_resp;
      bit [1:0] write_resp;
      int unsigned seed = $urandom;
      env.sweep();
      env.build_tables(32, 8, 48, 16);
      env.axi.write_ok(REG_HASH_FIELDS, 32'h05);
      tell_model(32'h05, seed_now);
      env.ready.ready_percent = round % 3 == 2 ? 30 : 100;
      env.send(400);
      wait_accepted(env.scoreboard.frames_in + 100 + $urandom_range(50));
      wait_cycles($urandom_range(8));

      // The resolver's own reset, with the beat and both accesses waiting for its end. The beat
      // goes out whatever the rate allows.
      env.beat_at_release = 1;
      env.release_beat = 0;
      fork
        env.reset($urandom_range(8, 1), round % 2);
        begin
          while (!env.in_reset) @(env.ctl.cb);
          env.driver.rate_gbps = 0.0;
        end
        begin
          @(env.reset_done);
          fork
            env.axi.read_raw(REG_HASH_FIELDS, fields, read_resp);
            env.axi.write_raw(REG_HASH_SEED, seed, 4'hF, write_resp);
          join
        end
      join
      env.beat_at_release = 0;
      env.driver.rate_gbps = 400.0;
      env.ready.ready_percent = 100;
      require(env.release_beat, $sformatf("round %0d: no beat on the bus as rst fell", round));
      seed_now = seed;
      tell_model(env.hash_fields, seed);

      require(read_resp == RESP_OKAY && fields == 32'h1F,
              $sformatf("round %0d: first read HASH_FIELDS 0x%08h (answer %0d), reset value 0x1F", round, fields,
                        read_resp));
      require(write_resp == RESP_OKAY, $sformatf("round %0d: first write answered %0d", round, write_resp));
      require(env.axi.read_taken_cycle == env.reset_release + 1,
              $sformatf("round %0d: read address taken at edge %0d, rst fell before edge %0d", round,
                        env.axi.read_taken_cycle, env.reset_release));
      require(env.axi.write_taken_cycle == env.reset_release + 1,
              $sformatf("round %0d: write taken at edge %0d, rst fell before edge %0d", round,
                        env.axi.write_taken_cycle, env.reset_release));
      require(env.driver.first_taken == env.reset_release + 1,
              $sformatf("round %0d: first beat taken at edge %0d, rst fell before edge %0d", round,
                        env.driver.first_taken, env.reset_release));
      begin
        bit [31:0] value;
        env.axi.read_ok(REG_HASH_SEED, value);
        require(value == seed, $sformatf("round %0d: HASH_SEED 0x%08h after the first write of 0x%08h", round, value,
                                         seed));
      end
      env.sweep();
      env.wait_sent();
      quiet_point();
      require(exact(), $sformatf("round %0d: the model leaves a count open", round));
    end
    require(env.scoreboard.lost_to_reset > 0, "no reset landed under traffic");
  endtask
endclass

// REGISTER MAP
// Every word of the 4 KB space is read and written with random address bits 1:0. Mapped registers
// answer OKAY and hold their reset values, unmapped ones answer SLVERR and read zero, writes to
// read-only registers answer SLVERR and change nothing. Read-write registers take byte strobes, W1C
// registers clear by byte, and write address and data may come in either order.
class cal_nhr_tb_regs_map_test extends cal_nhr_tb_test;
  int checked;

  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  function bit [11:0] any_low_bits(bit [11:0] addr);
    return addr | 12'($urandom_range(3));
  endfunction

  task expect_read(bit [11:0] addr, string what);
    bit [31:0] value;
    bit [1:0] resp;
    int unsigned expected;
    int access = cal_nhr_ref_reg_access(addr);
    env.axi.read(any_low_bits(addr), value, resp);
    checked++;
    if (access == REF_REG_UNMAPPED) begin
      require(resp == RESP_SLVERR && value == 0,
              $sformatf("%s: read of unmapped 0x%03h answered %0d with 0x%08h", what, addr, resp, value));
      return;
    end
    require(resp == RESP_OKAY, $sformatf("%s: read of 0x%03h answered %0d", what, addr, resp));
    if (cal_nhr_ref_reg_known(addr, expected))
      require(((value ^ expected) & cal_nhr_ref_reg_fields(addr)) == 0,
              $sformatf("%s: 0x%03h reads 0x%08h, model 0x%08h", what, addr, value, expected));
  endtask

  task expect_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, string what);
    bit [1:0] resp;
    int expected = cal_nhr_ref_reg_write(addr, data, strb);
    env.axi.write(any_low_bits(addr), data, resp, strb);
    require(resp == expected, $sformatf("%s: write of 0x%08h strobes %b to 0x%03h answered %0d, model %0d", what,
                                        data, strb, addr, resp, expected));
  endtask

  // Every value the model knows, then the views it keeps
  task expect_all(string what);
    for (int addr = 0; addr < 'h1000; addr += 4) begin
      int unsigned expected;
      if (cal_nhr_ref_reg_access(addr) != REF_REG_UNMAPPED && cal_nhr_ref_reg_known(addr, expected))
        expect_read(12'(addr), what);
    end
    env.check_all();
  endtask

  // A write whose address and data handshakes come in the given order, some cycles apart
  task split_write(bit [11:0] addr, bit [31:0] data, bit address_first, int gap, output bit [1:0] resp);
    int waited = 0;
    env.axi.lock.get();
    if (address_first) begin
      env.axi.vif.master_cb.awvalid <= 1'b1;
      env.axi.vif.master_cb.awaddr <= addr;
    end else begin
      env.axi.vif.master_cb.wvalid <= 1'b1;
      env.axi.vif.master_cb.wdata <= data;
      env.axi.vif.master_cb.wstrb <= 4'hF;
    end
    do @(env.axi.vif.master_cb);
    while (!(address_first ? env.axi.vif.master_cb.awvalid && env.axi.vif.master_cb.awready :
                             env.axi.vif.master_cb.wvalid && env.axi.vif.master_cb.wready) && ++waited < 100);
    if (address_first) env.axi.vif.master_cb.awvalid <= 1'b0;
    else env.axi.vif.master_cb.wvalid <= 1'b0;
    repeat (gap) @(env.axi.vif.master_cb);
    if (address_first) begin
      env.axi.vif.master_cb.wvalid <= 1'b1;
      env.axi.vif.master_cb.wdata <= data;
      env.axi.vif.master_cb.wstrb <= 4'hF;
    end else begin
      env.axi.vif.master_cb.awvalid <= 1'b1;
      env.axi.vif.master_cb.awaddr <= addr;
    end
    do @(env.axi.vif.master_cb);
    while (!(address_first ? env.axi.vif.master_cb.wvalid && env.axi.vif.master_cb.wready :
                             env.axi.vif.master_cb.awvalid && env.axi.vif.master_cb.awready) && ++waited < 200);
    env.axi.vif.master_cb.awvalid <= 1'b0;
    env.axi.vif.master_cb.wvalid <= 1'b0;
    env.axi.vif.master_cb.bready <= 1'b1;
    do @(env.axi.vif.master_cb);
    while (!(env.axi.vif.master_cb.bvalid && env.axi.vif.master_cb.bready) && ++waited < 300);
    resp = env.axi.vif.master_cb.bresp;
    env.axi.vif.master_cb.bready <= 1'b0;
    env.axi.lock.put();
    require(waited < 300, $sformatf("write of 0x%03h with %s first got no answer", addr,
                                    address_first ? "address" : "data"));
  endtask

  virtual task body();
    bit [11:0] rw_regs[$] = '{REG_ETYPE, REG_TAG_TYPES, REG_HASH_FIELDS, REG_HASH_SEED, REG_CMD0, REG_CMD1,
                              REG_CMD2, REG_IRQ_ENABLE};
    bit [11:0] zero_regs[$] = '{REG_ERR_FLAGS, REG_OPEN_STATUS, REG_LAST_STATE, REG_SEQ_NEXT, REG_STICKY};
    bit [31:0] value;
    bit [1:0] resp;
    int nh = 70;
    int result;
    bit [31:0] status;

    // Reset values while the sweep runs
    env.axi.read_ok(REG_CMD_STATUS, status);
    require(status[16] && status[4:0] == 0 && !status[8], $sformatf("CMD_STATUS 0x%08h after reset", status));
    for (int addr = 0; addr < 'h1000; addr += 4)
      if (cal_nhr_ref_reg_access(addr) != REF_REG_UNMAPPED) expect_read(12'(addr), "after reset");
    for (int w = 0; w < PROT_WINDOWS; w++) begin
      env.axi.read_ok(12'(REG_PROT_DOWN + 4 * w), value);
      require(value == '1, $sformatf("PROT_DOWN(%0d) 0x%08h after reset", w, value));
      env.axi.read_ok(12'(REG_PROT_FLAGS + 4 * w), value);
      require(value == 0, $sformatf("PROT_FLAGS(%0d) 0x%08h after reset", w, value));
    end
    for (int i = 0; i < COUNTERS; i++) begin
      longint unsigned count;
      env.axi.read_counter(i, count);
      require(count == 0, $sformatf("counter %0d is %0d after reset", i, count));
    end
    foreach (zero_regs[i]) begin
      env.axi.read_ok(zero_regs[i], value);
      require(value == 0, $sformatf("0x%03h reads 0x%08h after reset", zero_regs[i], value));
    end
    env.sweep();

    // Tables and traffic, so that counters, STICKY and flags hold values the writes must not disturb
    env.write_path(env.random_path(0, 1, 0));
    env.bring_up('{0});
    env.commands.stage(nh, SLOT_PATH, 0);
    env.commands.commit_retire();
    env.generator.nh_pool = '{nh};
    env.send(200);
    for (int f = 0; f < 4; f++) env.send_frame(frame_to(nh + 1));
    env.prot.fire('{3, 12, 40, -1});
    quiet_point();

    // Every word read, unmapped ones refused
    for (int addr = 0; addr < 'h1000; addr += 4) expect_read(12'(addr), "address sweep");

    // Writes to every unmapped and read-only word, under traffic
    env.send(600);
    for (int addr = 0; addr < 'h1000; addr += 4) begin
      int access = cal_nhr_ref_reg_access(addr);
      if (access == REF_REG_UNMAPPED || access == REF_REG_RO)
        expect_write(12'(addr), $urandom, 4'($urandom_range(15, 1)), "refused write");
    end
    env.wait_sent();
    quiet_point();
    expect_all("after refused writes");

    // Read-write registers with random data and strobes
    for (int round = 0; round < 12; round++)
      foreach (rw_regs[i]) begin
        expect_write(rw_regs[i], $urandom, 4'($urandom_range(15)), "strobed write");
        expect_read(rw_regs[i], $sformatf("strobed write round %0d", round));
      end

    // Write address and data in either order
    for (int order = 0; order < 2; order++) begin
      bit address_first = order == 0;
      bit [31:0] seed = $urandom;
      split_write(REG_HASH_SEED, seed, address_first, 3, resp);
      require(resp == RESP_OKAY, $sformatf("split write answered %0d", resp));
      void'(cal_nhr_ref_reg_write(REG_HASH_SEED, seed, 4'hF));
      expect_read(REG_HASH_SEED, address_first ? "address before data" : "data before address");
    end

    // A read and a write in progress together
    fork
      expect_write(REG_CMD1, 32'hA5A5_0F0F, 4'hF, "write beside a read");
      expect_read(REG_CMD0, "read beside a write");
    join
    expect_read(REG_CMD1, "after a read beside a write");

    // Reset values back, then traffic hashed with them
    expect_write(REG_ETYPE, 32'h8847, 4'hF, "ETYPE back");
    expect_write(REG_TAG_TYPES, 32'h88A8_8100, 4'hF, "TAG_TYPES back");
    expect_write(REG_HASH_FIELDS, 32'h1F, 4'hF, "HASH_FIELDS back");
    expect_write(REG_HASH_SEED, 0, 4'hF, "HASH_SEED back");
    expect_write(REG_IRQ_ENABLE, 0, 4'hF, "IRQ_ENABLE off");

    // ERR_FLAGS clears by byte: bad opcode, write range, stage range and a poisoned stage
    env.commands.push(env.commands.opcode_word(9), result);
    env.commands.push(env.commands.path_word(env.paths, 1, 1, 1, 0, 0, 0, 0, 0), result);
    env.commands.push(env.commands.stage_word(env.nh_entries, SLOT_PATH, 0), result);
    env.commands.push(env.commands.stage_word(5, SLOT_PATH, 0), result);
    env.commands.wait_settled();
    expect_read(REG_ERR_FLAGS, "flags set");
    require(cal_nhr_ref_err_flags() == (ERR_BAD_OPCODE | ERR_WRITE_RANGE | ERR_STAGE_RANGE | ERR_REFUSED_POISONED),
            $sformatf("model ERR_FLAGS 0x%02h", cal_nhr_ref_err_flags()));
    expect_write(REG_ERR_FLAGS, 32'hFFFF_FFFF, 4'hE, "ERR_FLAGS without byte 0");
    env.commands.check_status();
    expect_write(REG_ERR_FLAGS, ERR_BAD_OPCODE, 4'h1, "ERR_FLAGS one bit");
    env.commands.check_status();
    expect_write(REG_ERR_FLAGS, 32'hFFFF_FF00, 4'hF, "ERR_FLAGS zero in byte 0");
    env.commands.check_status();
    expect_write(REG_ERR_FLAGS, ERR_ALL, 4'h1, "ERR_FLAGS all");
    env.commands.check_status();
    env.axi.read_ok(REG_ERR_FLAGS, value);
    require(value == 0, $sformatf("ERR_FLAGS 0x%02h after clearing all", value));
    env.commands.abort(result);

    // STICKY clears only with bit 31 strobed
    for (int f = 0; f < 4; f++) env.send_frame(frame_to(nh + 1));
    quiet_point();
    env.axi.read_ok(REG_STICKY, value);
    require(value == (32'h8000_0000 | CAUSE_NH_MISS), $sformatf("STICKY 0x%08h after NH_MISS frames", value));
    expect_write(REG_STICKY, 32'h8000_0000, 4'h7, "STICKY without byte 3");
    env.check_sticky();
    expect_write(REG_STICKY, 32'h7FFF_FFFF, 4'hF, "STICKY with bit 31 zero");
    env.check_sticky();
    expect_write(REG_STICKY, 32'h8000_0000, 4'h8, "STICKY byte 3");
    env.check_sticky();
    env.axi.read_ok(REG_STICKY, value);
    require(value == 0, $sformatf("STICKY 0x%08h after its clear", value));

    // PROT_FLAGS clear by byte; the master tells the model at the clear's edge
    env.prot.fire('{3, 12, 40, 1023});
    while (env.prot.busy()) @(env.ctl.cb);
    env.axi.write(REG_PROT_FLAGS, '1, resp, 4'h0);
    require(resp == RESP_OKAY, "PROT_FLAGS write without strobes refused");
    env.axi.write(REG_PROT_FLAGS, '1, resp, 4'h2);
    require(resp == RESP_OKAY, "PROT_FLAGS write of byte 1 refused");
    wait_cycles(4);
    env.commands.check_protection();
    env.axi.read_ok(REG_PROT_FLAGS, value);
    require(value == 32'h8, $sformatf("PROT_FLAGS(0) 0x%08h after clearing byte 1 of groups 3 and 12", value));
    env.axi.write(12'(REG_PROT_FLAGS + 4 * 31), 32'h7FFF_FFFF, resp, 4'hF);
    wait_cycles(4);
    env.axi.read_ok(12'(REG_PROT_FLAGS + 4 * 31), value);
    require(value == 32'h8000_0000, $sformatf("PROT_FLAGS(31) 0x%08h after a clear without bit 31", value));

    env.send(300);
    quiet_point();
    expect_all("end");
    $display("regs_map: %0d register reads checked", checked);
  endtask
endclass

// REGISTER MAP WITH SLOW RESPONSE READY
// The register map test again, with bready and rready held low for up to eight cycles after the
// answer could be taken. Every answer must wait unchanged.
class cal_nhr_tb_regs_slow_test extends cal_nhr_tb_regs_map_test;
  function new(cal_nhr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.axi.ready_delay = 8;
    env.axi.max_delay = 3;
  endfunction

  virtual task body();
    super.body();
    $display("regs_slow: %0d of %0d reads and %0d of %0d writes answered before their ready", env.axi.held_reads,
             env.axi.reads, env.axi.held_writes, env.axi.writes);
    require(env.axi.held_reads > 500, $sformatf("only %0d read answers waited for rready", env.axi.held_reads));
    require(env.axi.held_writes > 500, $sformatf("only %0d write answers waited for bready", env.axi.held_writes));
  endtask
endclass
