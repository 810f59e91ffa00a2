// Directed and random testbench of the resolver's register block, with expectations from the specification.
module cal_nhr_regs_tb;
  import cal_pkg::*;
  import cal_nhr_pkg::*;

  localparam int unsigned NH_ENTRIES = 16384;
  localparam int unsigned BUCKETS = 16384;
  localparam int unsigned PATHS = 4096;
  localparam int unsigned COUNTERS = 11;
  localparam int unsigned MAX_CYCLES = 200000;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register offsets as the specification lists them
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CONFIG = 12'h004;
  localparam logic [11:0] A_SIZES = 12'h008;
  localparam logic [11:0] A_ETYPE = 12'h010;
  localparam logic [11:0] A_TAG_TYPES = 12'h014;
  localparam logic [11:0] A_HASH_FIELDS = 12'h018;
  localparam logic [11:0] A_HASH_SEED = 12'h01C;
  localparam logic [11:0] A_CMD0 = 12'h020;
  localparam logic [11:0] A_CMD3 = 12'h02C;
  localparam logic [11:0] A_CMD_STATUS = 12'h030;
  localparam logic [11:0] A_ERR_FLAGS = 12'h034;
  localparam logic [11:0] A_OPEN_ID = 12'h040;
  localparam logic [11:0] A_OPEN_STATUS = 12'h044;
  localparam logic [11:0] A_LAST_ID = 12'h048;
  localparam logic [11:0] A_LAST_BOUNDARY = 12'h04C;
  localparam logic [11:0] A_LAST_STATE = 12'h050;
  localparam logic [11:0] A_SEQ_NEXT = 12'h058;
  localparam logic [11:0] A_STICKY = 12'h060;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h064;
  localparam logic [11:0] A_COUNTER = 12'h100;
  localparam logic [11:0] A_PROT_DOWN = 12'h400;
  localparam logic [11:0] A_PROT_FLAGS = 12'h480;

  logic clk;
  logic rst;
  int unsigned cycle;
  int unsigned errors;

  cal_axil_if axi ();
  cal_nhr_cmd_if commands ();
  cal_nhr_cfg_if cfg ();
  cal_nhr_prot_if prot ();
  cal_nhr_event_if events ();
  logic [SEQ_W-1:0] seq_next;
  logic irq;

  cal_nhr_regs #(
      .NH_ENTRIES(NH_ENTRIES),
      .BUCKETS   (BUCKETS),
      .PATHS     (PATHS)
  ) dut (
      .clk     (clk),
      .rst     (rst),
      .axi     (axi.slv),
      .cmd     (commands.regs),
      .cfg     (cfg.regs),
      .prot    (prot.regs),
      .events  (events.cnt),
      .seq_next(seq_next),
      .irq     (irq)
  );

  // CLOCK AND CYCLE COUNT
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $error("testbench ran past %0d cycles", MAX_CYCLES);
      $finish;
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // UPDATE ENGINE AND PROTECTION STUBS
  logic [127:0] pushed[$];
  int unsigned refusals;
  logic clear_seen;
  logic [4:0] clear_window_seen;
  logic [31:0] clear_mask_seen;

  always @(posedge clk) begin
    if (!rst && commands.push) begin
      pushed.push_back(commands.cmd);
    end
    if (!rst && commands.refused) begin
      refusals++;
    end
    if (!rst && prot.clear_valid) begin
      clear_seen <= 1'b1;
      clear_window_seen <= prot.clear_window;
      clear_mask_seen <= prot.clear_mask;
    end
  end

  // EVENT MODEL
  // Cumulative counts after the events sampled at each edge, for the counter read window
  longint unsigned cum[COUNTERS];
  longint unsigned cum_at[int unsigned][COUNTERS];
  int unsigned frames_started;
  int unsigned frames_ended;

  // Causes named since the last clear, keyed by place: input cause at P gets 2P, frame n gets 2n+1
  longint unsigned first_key;
  int unsigned first_cause;

  task automatic name_cause(input longint unsigned key, input int unsigned cause);
    if (cause != 0 && key < first_key) begin
      first_key = key;
      first_cause = cause;
    end
  endtask

  task automatic model_clear();
    first_key = '1;
    first_cause = 0;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      foreach (cum[c]) cum[c] = 0;
    end else begin
      for (int i = 0; i < NHR_ENDS; i++) begin
        if (events.ends[i].valid) begin
          cum[events.ends[i].cause]++;
          if (events.ends[i].cause == NCAUSE_NONE) begin
            cum[7] += events.ends[i].backup;
            cum[8] += events.ends[i].mac_error;
          end
        end
      end
      cum[1] += events.refused_contract;
      cum[9] += prot.events;
      cum[10] += events.contract_events;
    end
    for (int c = 0; c < COUNTERS; c++) cum_at[cycle][c] = cum[c];
  end

  // DRIVERS
  task automatic idle_inputs();
    events.ends = '0;
    events.refused_contract = '0;
    events.contract_events = '0;
    events.input_valid = 1'b0;
    events.input_place = '0;
    prot.events = '0;
  endtask

  // One cycle of events, driven after the falling edge and sampled at the next rising edge
  task automatic drive_cycle(input int unsigned n_ends, input int unsigned cause[3],
                             input bit backup[3], input bit mac[3], input bit input_cause,
                             input int unsigned refused, input int unsigned runs,
                             input int unsigned prot_events);
    @(negedge clk);
    idle_inputs();
    if (input_cause) begin
      events.input_valid = 1'b1;
      events.input_place = frames_started;
      name_cause(2 * longint'(frames_started), 1);
    end
    events.refused_contract = refused;
    events.contract_events = runs;
    prot.events = prot_events;
    for (int i = 0; i < n_ends; i++) begin
      events.ends[i].valid = 1'b1;
      events.ends[i].seq = frames_ended;
      events.ends[i].cause = nhr_cause_e'(cause[i]);
      events.ends[i].backup = backup[i];
      events.ends[i].mac_error = mac[i];
      name_cause(2 * longint'(frames_ended) + 1, cause[i]);
      frames_ended++;
    end
  endtask

  task automatic settle(input int unsigned cycles);
    @(negedge clk);
    idle_inputs();
    repeat (cycles) @(posedge clk);
  endtask

  // AXI4-LITE MASTER
  // order 0 sends the address first, 1 the data first, 2 both together
  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp, input int unsigned order = 2,
                           input int unsigned hold = 0);
    bit aw_done;
    bit w_done;
    bit held;
    logic [1:0] held_resp;
    aw_done = 1'b0;
    w_done  = 1'b0;
    @(negedge clk);
    axi.awaddr = addr;
    axi.awprot = 3'($urandom);
    axi.wdata  = data;
    axi.wstrb  = strb;
    axi.bready = 1'b0;
    axi.awvalid = (order != 1);
    axi.wvalid = (order != 0);
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (axi.awvalid && axi.awready) aw_done = 1'b1;
      if (axi.wvalid && axi.wready) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) axi.awvalid = 1'b0;
      if (w_done) axi.wvalid = 1'b0;
      if (aw_done && !w_done) axi.wvalid = 1'b1;
      if (w_done && !aw_done) axi.awvalid = 1'b1;
    end
    held = 1'b0;
    repeat (hold > 0 ? hold : $urandom_range(0, 2)) begin
      @(posedge clk);
      if (axi.bvalid && !held) begin
        held = 1'b1;
        held_resp = axi.bresp;
      end else if (held) begin
        check(axi.bvalid && axi.bresp === held_resp, $sformatf(
              "write response of 0x%03h dropped or changed before bready", addr));
      end
      @(negedge clk);
    end
    axi.bready = 1'b1;
    do @(posedge clk); while (!axi.bvalid);
    resp = axi.bresp;
    if (held) begin
      held_writes++;
      check(resp === held_resp, $sformatf("write response of 0x%03h changed before bready", addr));
    end
    @(negedge clk);
    axi.bready = 1'b0;
  endtask

  int unsigned read_cycle;
  int unsigned held_reads;  // answers that waited for rready
  int unsigned held_writes;  // responses that waited for bready

  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                          input int unsigned hold = 0);
    bit held;
    logic [31:0] held_data;
    logic [1:0] held_resp;
    @(negedge clk);
    axi.araddr  = addr;
    axi.arprot  = 3'($urandom);
    axi.arvalid = 1'b1;
    axi.rready  = 1'b0;
    do @(posedge clk); while (!axi.arready);
    read_cycle = cycle;
    @(negedge clk);
    axi.arvalid = 1'b0;
    held = 1'b0;
    repeat (hold > 0 ? hold : $urandom_range(0, 2)) begin
      @(posedge clk);
      if (axi.rvalid && !held) begin
        held = 1'b1;
        held_data = axi.rdata;
        held_resp = axi.rresp;
      end else if (held) begin
        check(axi.rvalid && axi.rdata === held_data && axi.rresp === held_resp, $sformatf(
              "read answer of 0x%03h dropped or changed before rready", addr));
      end
      @(negedge clk);
    end
    axi.rready = 1'b1;
    do @(posedge clk); while (!axi.rvalid);
    data = axi.rdata;
    resp = axi.rresp;
    if (held) begin
      held_reads++;
      check(data === held_data && resp === held_resp, $sformatf(
            "read of 0x%03h answered 0x%08h/%0d while waiting, 0x%08h/%0d when taken", addr, held_data,
            held_resp, data, resp));
    end
    @(negedge clk);
    axi.rready = 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value,
                             input logic [1:0] resp = OKAY);
    logic [31:0] data;
    logic [ 1:0] got;
    axi_read(addr, data, got);
    check(data === value && got === resp,
          $sformatf("read 0x%03h: 0x%08h resp %0d, expected 0x%08h resp %0d", addr, data, got,
                    value, resp));
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic [1:0] resp);
    logic [1:0] got;
    axi_write(addr, data, strb, got, $urandom_range(0, 2));
    check(got === resp, $sformatf("write 0x%03h: resp %0d, expected %0d", addr, got, resp));
  endtask

  function automatic logic [31:0] strobe_bits(input logic [3:0] strb);
    for (int b = 0; b < 4; b++) strobe_bits[b*8+:8] = {8{strb[b]}};
  endfunction

  // RESET
  task automatic do_reset();
    @(negedge clk);
    rst = 1'b1;
    idle_inputs();
    @(posedge clk);
    #1;
    check(!axi.awready && !axi.wready && !axi.arready && !irq,
          "ready or irq high after the first edge with rst high");
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    frames_started = 0;
    frames_ended = 0;
    model_clear();
    #1;
    check(!axi.awready && !axi.wready && !axi.arready, "ready high in the cycle rst falls");
    @(posedge clk);
    #1;
    check(axi.awready && axi.wready && axi.arready, "ready low one cycle after rst fell");
  endtask

  // TESTS
  task automatic test_reset_values();
    expect_read(A_ID, 32'hCA15_4E01);
    expect_read(A_CONFIG, {8'd8, 8'd6, 8'd4, 8'($clog2(NH_ENTRIES))});
    expect_read(A_SIZES, {8'd0, 8'd10, 8'($clog2(PATHS)), 8'($clog2(BUCKETS))});
    expect_read(A_ETYPE, 32'h0000_8847);
    expect_read(A_TAG_TYPES, 32'h88A8_8100);
    expect_read(A_HASH_FIELDS, 32'h0000_001F);
    expect_read(A_HASH_SEED, 32'h0);
    for (int w = 0; w < 4; w++) expect_read(A_CMD0 + 12'(4 * w), 32'h0);
    expect_read(A_ERR_FLAGS, 32'h0);
    expect_read(A_STICKY, 32'h0);
    expect_read(A_IRQ_ENABLE, 32'h0);
    for (int c = 0; c < COUNTERS; c++) begin
      expect_read(A_COUNTER + 12'(8 * c), 32'h0);
      expect_read(A_COUNTER + 12'(8 * c + 4), 32'h0);
    end
    check(cfg.etype == 16'h8847 && cfg.tag_type[0] == 16'h8100 && cfg.tag_type[1] == 16'h88A8 &&
          cfg.hash_fields == 5'h1F && cfg.hash_seed == 32'h0, "configuration outputs after reset");
  endtask

  task automatic test_read_write();
    logic [11:0] rw_addr[8] = '{A_ETYPE, A_TAG_TYPES, A_HASH_FIELDS, A_HASH_SEED, A_CMD0, A_CMD0 + 4,
                                A_CMD0 + 8, A_IRQ_ENABLE};
    logic [31:0] rw_mask[8] = '{32'hFFFF, '1, 32'h1F, '1, '1, '1, '1, 32'h3};
    logic [31:0] model[8];
    model = '{32'h8847, 32'h88A8_8100, 32'h1F, 0, 0, 0, 0, 0};
    repeat (60) begin
      int r = $urandom_range(0, 7);
      logic [31:0] data = $urandom;
      logic [3:0] strb = 4'($urandom);
      logic [31:0] bits = strobe_bits(strb);
      expect_write(rw_addr[r], data, strb, OKAY);
      model[r] = ((model[r] & ~bits) | (data & bits)) & rw_mask[r];
      expect_read(rw_addr[r] | 12'($urandom_range(0, 3)), model[r]);
    end
    check(cfg.etype == model[0][15:0] && cfg.tag_type[0] == model[1][15:0] &&
          cfg.tag_type[1] == model[1][31:16] && cfg.hash_fields == model[2][4:0] &&
          cfg.hash_seed == model[3], "configuration outputs follow the registers");
    expect_write(A_IRQ_ENABLE, 0, 4'hF, OKAY);
  endtask

  // Answers left waiting for up to 12 cycles, on read-write, read-only and unmapped words
  task automatic test_held_answers();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned reads_before = held_reads;
    int unsigned writes_before = held_writes;
    for (int i = 0; i < 24; i++) begin
      logic [31:0] value = $urandom;
      logic [11:0] word = A_CMD0 + 12'(4 * $urandom_range(0, 2));
      axi_write(word, value, 4'hF, resp, $urandom_range(0, 2), $urandom_range(12, 3));
      check(resp === OKAY, $sformatf("held write of 0x%03h: resp %0d", word, resp));
      axi_read(word, data, resp, $urandom_range(12, 3));
      check(data === value && resp === OKAY, $sformatf("held read of 0x%03h: 0x%08h resp %0d, expected 0x%08h",
                                                       word, data, resp, value));
      axi_read(A_ID, data, resp, $urandom_range(12, 3));
      check(data === 32'hCA15_4E01 && resp === OKAY, $sformatf("held read of ID: 0x%08h resp %0d", data, resp));
      axi_write(A_ID, $urandom, 4'hF, resp, 2, $urandom_range(12, 3));
      check(resp === SLVERR, $sformatf("held write of ID: resp %0d", resp));
      axi_read(12'h200, data, resp, $urandom_range(12, 3));
      check(data === 32'h0 && resp === SLVERR, $sformatf("held read of 0x200: 0x%08h resp %0d", data, resp));
    end
    for (int w = 0; w < 3; w++) expect_write(A_CMD0 + 12'(4 * w), 0, 4'hF, OKAY);
    check(held_reads - reads_before >= 60 && held_writes - writes_before >= 40, $sformatf(
          "only %0d reads and %0d writes waited for their ready", held_reads - reads_before,
          held_writes - writes_before));
  endtask

  task automatic test_read_only_and_unmapped();
    logic [11:0] ro[] = '{A_ID, A_CONFIG, A_SIZES, A_CMD_STATUS, A_OPEN_ID, A_OPEN_STATUS, A_LAST_ID,
                          A_LAST_BOUNDARY, A_LAST_STATE, A_SEQ_NEXT, A_COUNTER, A_COUNTER + 4,
                          A_COUNTER + 80, A_COUNTER + 84, A_PROT_DOWN, A_PROT_DOWN + 124};
    logic [11:0] unmapped[] = '{12'h00C, 12'h038, 12'h03C, 12'h054, 12'h05C, 12'h068, 12'h0FC,
                                12'h158, 12'h15C, 12'h200, 12'h3FC, 12'h500, 12'hFFC};
    foreach (ro[i]) expect_write(ro[i], $urandom, 4'hF, SLVERR);
    expect_read(A_ID, 32'hCA15_4E01);
    expect_read(A_CONFIG, {8'd8, 8'd6, 8'd4, 8'($clog2(NH_ENTRIES))});
    foreach (unmapped[i]) begin
      expect_write(unmapped[i], $urandom, 4'hF, SLVERR);
      expect_read(unmapped[i], 32'h0, SLVERR);
    end
  endtask

  task automatic test_status();
    repeat (8) begin
      @(negedge clk);
      commands.level = 5'($urandom_range(0, 16));
      commands.full = 1'($urandom);
      commands.sweep_busy = 1'($urandom);
      commands.open_id = $urandom;
      commands.open_count = 9'($urandom);
      commands.open_poisoned = 1'($urandom);
      commands.last_id = $urandom;
      commands.last_boundary = $urandom;
      commands.last_state = cal_txn_state_e'($urandom);
      seq_next = $urandom;
      expect_read(A_CMD_STATUS, 32'(commands.level) | (32'(commands.full) << 8) |
                  (32'(commands.sweep_busy) << 16));
      expect_read(A_OPEN_ID, commands.open_id);
      expect_read(A_OPEN_STATUS, 32'(commands.open_count) | (32'(commands.open_poisoned) << 16));
      expect_read(A_LAST_ID, commands.last_id);
      expect_read(A_LAST_BOUNDARY, commands.last_boundary);
      expect_read(A_LAST_STATE, 32'(commands.last_state));
      expect_read(A_SEQ_NEXT, seq_next);
    end
    @(negedge clk);
    commands.full = 1'b0;
  endtask

  task automatic test_commands();
    logic [31:0] word[4];
    logic [1:0] resp;
    int unsigned refused_before;
    // Accepted pushes carry the four words
    repeat (6) begin
      foreach (word[w]) word[w] = $urandom;
      for (int w = 0; w < 3; w++) expect_write(A_CMD0 + 12'(4 * w), word[w], 4'hF, OKAY);
      pushed.delete();
      expect_write(A_CMD3, word[3], 4'hF, OKAY);
      repeat (2) @(posedge clk);
      check(pushed.size() == 1 && pushed[0] == {word[3], word[2], word[1], word[0]},
            "CMD3 write pushes the 128-bit command");
      expect_read(A_CMD3, word[3]);
    end
    // Full FIFO: SLVERR, CMD3 unchanged, ERR_PUSH_FULL set and later pushes refused
    @(negedge clk);
    commands.full = 1'b1;
    pushed.delete();
    refused_before = refusals;
    expect_write(A_CMD3, ~word[3], 4'hF, SLVERR);
    expect_read(A_CMD3, word[3]);
    expect_read(A_ERR_FLAGS, 32'h1);
    @(negedge clk);
    commands.full = 1'b0;
    expect_write(A_CMD3, ~word[3], 4'hF, SLVERR);
    check(pushed.size() == 0 && refusals == refused_before + 2, "refused pushes reported, none pushed");
    // An unstrobed byte clears nothing
    expect_write(A_ERR_FLAGS, 32'h1, 4'hE, OKAY);
    expect_read(A_ERR_FLAGS, 32'h1);
    expect_write(A_ERR_FLAGS, 32'h1, 4'h1, OKAY);
    expect_read(A_ERR_FLAGS, 32'h0);
    expect_write(A_CMD3, ~word[3], 4'hF, OKAY);
    repeat (2) @(posedge clk);
    check(pushed.size() == 1 && pushed[0][127:96] == ~word[3], "push accepted after the clear");
  endtask

  task automatic test_error_flags();
    logic [7:0] flags;
    flags = 8'($urandom) | 8'h80;
    @(negedge clk);
    commands.err_set = flags;
    @(negedge clk);
    commands.err_set = '0;
    expect_read(A_ERR_FLAGS, 32'(flags));
    expect_write(A_ERR_FLAGS, 32'h80, 4'hF, OKAY);
    flags[7] = 1'b0;
    expect_read(A_ERR_FLAGS, 32'(flags));
    // A flag set in the cycle of its clear stays set
    @(negedge clk);
    commands.err_set = 8'h40;
    expect_write(A_ERR_FLAGS, 32'hFF, 4'hF, OKAY);
    @(negedge clk);
    commands.err_set = '0;
    expect_read(A_ERR_FLAGS, 32'h40);
    expect_write(A_ERR_FLAGS, 32'hFF, 4'hF, OKAY);
    expect_read(A_ERR_FLAGS, 32'h0);
  endtask

  task automatic test_protection();
    @(negedge clk);
    for (int g = 0; g < GROUPS; g++) begin
      prot.down[g]  = 1'($urandom);
      prot.flags[g] = 1'($urandom);
    end
    for (int w = 0; w < PROT_WINDOWS; w++) begin
      expect_read(A_PROT_DOWN + 12'(4 * w), prot.down[32*w+:32]);
      expect_read(A_PROT_FLAGS + 12'(4 * w), prot.flags[32*w+:32]);
    end
    repeat (8) begin
      int w = $urandom_range(0, PROT_WINDOWS - 1);
      logic [31:0] data = $urandom;
      logic [3:0] strb = 4'($urandom);
      clear_seen = 1'b0;
      expect_write(A_PROT_FLAGS + 12'(4 * w), data, strb, OKAY);
      check(clear_seen && clear_window_seen == 5'(w) && clear_mask_seen == (data & strobe_bits(strb)),
            $sformatf("PROT_FLAGS(%0d) write clears the strobed ones", w));
      expect_write(A_PROT_DOWN + 12'(4 * w), data, 4'hF, SLVERR);
    end
    @(negedge clk);
    prot.flags = '0;
  endtask

  // Random traffic with up to three ends a cycle and every cause; counters read while it runs
  task automatic traffic(input int unsigned cycles, input int unsigned cause_weight,
                         input bit counter_reads);
    fork
      begin
        repeat (cycles) begin
          int unsigned n;
          int unsigned cause[3];
          bit backup[3];
          bit mac[3];
          bit input_cause;
          int unsigned starts;
          starts = $urandom_range(0, 2);
          input_cause = ($urandom_range(0, 99) < 3);
          n = $urandom_range(0, 3);
          if (frames_started + starts - frames_ended > 100) starts = 0;
          if (n > frames_started - frames_ended) n = frames_started - frames_ended;
          for (int i = 0; i < 3; i++) begin
            cause[i] = ($urandom_range(0, 99) < cause_weight) ? $urandom_range(1, 6) : 0;
            backup[i] = 1'($urandom);
            mac[i] = ($urandom_range(0, 9) == 0);
          end
          drive_cycle(n, cause, backup, mac, input_cause, input_cause ? $urandom_range(0, 4) : 0,
                      input_cause ? $urandom_range(0, 2) : 0, $urandom_range(0, 4));
          frames_started += starts;
        end
        // Let every started frame end
        while (frames_ended != frames_started) begin
          int unsigned cause[3] = '{0, 0, 0};
          bit none[3] = '{0, 0, 0};
          int unsigned n = frames_started - frames_ended;
          drive_cycle(n > 3 ? 3 : n, cause, none, none, 0, 0, 0, 0);
        end
        settle(1);
      end
      if (counter_reads) begin
        repeat (cycles / 40) begin
          int c = $urandom_range(0, COUNTERS - 1);
          logic [31:0] data;
          logic [1:0] resp;
          axi_read(A_COUNTER + 12'(8 * c), data, resp);
          check(resp == OKAY && data >= 32'(cum_at[read_cycle-11][c]) &&
                data <= 32'(cum_at[read_cycle][c]),
                $sformatf("counter %0d read %0d at cycle %0d, expected %0d to %0d", c, data,
                          read_cycle, cum_at[read_cycle-11][c], cum_at[read_cycle][c]));
        end
      end
    join
  endtask

  task automatic check_counters();
    settle(12);
    for (int c = 0; c < COUNTERS; c++) begin
      expect_read(A_COUNTER + 12'(8 * c), cum[c][31:0]);
      expect_read(A_COUNTER + 12'(8 * c + 4), cum[c][63:32]);
    end
  endtask

  task automatic check_sticky(input string what);
    settle(8);
    expect_read(A_STICKY, first_cause == 0 ? 32'h0 : (32'h8000_0000 | 32'(first_cause)));
    if (errors != 0) $display("sticky case: %s", what);
  endtask

  task automatic clear_sticky();
    expect_write(A_STICKY, 32'h8000_0000, 4'h8, OKAY);
    model_clear();
  endtask

  task automatic test_sticky_cases();
    int unsigned cause[3];
    bit none[3] = '{0, 0, 0};
    // three ends in one cycle, the first named cause wins
    for (int first = 1; first <= 6; first++) begin
      frames_started += 3;
      cause = '{0, first, (first % 6) + 1};
      drive_cycle(3, cause, none, none, 0, 0, 0, 0);
      check_sticky("three ends");
      clear_sticky();
      cause = '{first, 0, 0};
      frames_started += 3;
      drive_cycle(3, cause, none, none, 0, 0, 0, 0);
      check_sticky("three ends, cause in lane 0");
      clear_sticky();
      cause = '{0, 0, first};
      frames_started += 3;
      drive_cycle(3, cause, none, none, 0, 0, 0, 0);
      check_sticky("three ends, cause in lane 2");
      clear_sticky();
    end

    // an input cause waits for the frames placed before it
    frames_started += 4;
    drive_cycle(0, cause, none, none, 1, 1, 0, 0);
    cause = '{0, 0, 0};
    drive_cycle(2, cause, none, none, 0, 0, 0, 0);
    settle(8);
    expect_read(A_STICKY, 32'h0);
    drive_cycle(2, cause, none, none, 0, 0, 0, 0);
    check_sticky("input cause after its frames ended forwarded");
    clear_sticky();

    // a frame placed before a pending input cause names its cause later and still wins
    frames_started += 2;
    drive_cycle(0, cause, none, none, 1, 0, 1, 0);
    cause = '{0, NCAUSE_PATH_INVALID, 0};
    settle(5);
    drive_cycle(2, cause, none, none, 0, 0, 0, 0);
    check_sticky("frame before the pending input cause");
    clear_sticky();

    // the frame at the input cause's place comes after it, even in the same cycle
    frames_started += 2;
    drive_cycle(0, cause, none, none, 1, 1, 0, 0);
    frames_started += 1;
    cause = '{0, NCAUSE_NH_RANGE, NCAUSE_PATH_DOWN};
    drive_cycle(3, cause, none, none, 0, 0, 0, 0);
    check_sticky("frame at the input cause's place");
    clear_sticky();

    // an input cause named while every earlier frame has ended shows at once
    drive_cycle(0, cause, none, none, 1, 1, 0, 0);
    check_sticky("input cause with no frame in flight");
    // STICKY holds while valid
    frames_started += 1;
    cause = '{NCAUSE_NH_MISS, 0, 0};
    drive_cycle(1, cause, none, none, 0, 0, 0, 0);
    first_cause = NCAUSE_CONTRACT;
    check_sticky("STICKY held until cleared");
    clear_sticky();
    check_sticky("cleared");
  endtask

  task automatic test_interrupt();
    int unsigned cause[3] = '{NCAUSE_NH_MISS, 0, 0};
    bit none[3] = '{0, 0, 0};
    check(!irq, "irq low with nothing enabled");
    frames_started += 1;
    drive_cycle(1, cause, none, none, 0, 0, 0, 0);
    settle(8);
    check(!irq, "irq low with STICKY valid and the enable clear");
    expect_write(A_IRQ_ENABLE, 32'h1, 4'h1, OKAY);
    settle(2);
    check(irq, "irq high with STICKY valid and enabled");
    clear_sticky();
    settle(4);
    check(!irq, "irq low after the STICKY clear");
    @(negedge clk);
    prot.flags[777] = 1'b1;
    settle(4);
    check(!irq, "irq low with a flag set and its enable clear");
    expect_write(A_IRQ_ENABLE, 32'h2, 4'h1, OKAY);
    settle(4);
    check(irq, "irq high with a flag set and enabled");
    @(negedge clk);
    prot.flags = '0;
    settle(4);
    check(!irq, "irq low once every flag is clear");
    expect_write(A_IRQ_ENABLE, 32'h0, 4'hF, OKAY);
  endtask

  task automatic test_random_sticky(input int unsigned rounds);
    repeat (rounds) begin
      traffic($urandom_range(20, 200), $urandom_range(0, 8), 1'b0);
      check_sticky("random traffic");
      clear_sticky();
    end
  endtask

  initial begin
    int unsigned seed;
    errors = 0;
    cycle = 0;
    rst = 1'b1;
    idle_inputs();
    axi.awvalid = 1'b0;
    axi.wvalid = 1'b0;
    axi.bready = 1'b0;
    axi.arvalid = 1'b0;
    axi.rready = 1'b0;
    axi.awaddr = '0;
    axi.awprot = '0;
    axi.wdata = '0;
    axi.wstrb = '0;
    axi.araddr = '0;
    axi.arprot = '0;
    commands.level = '0;
    commands.full = 1'b0;
    commands.open_id = '0;
    commands.open_count = '0;
    commands.open_poisoned = 1'b0;
    commands.last_id = '0;
    commands.last_boundary = '0;
    commands.last_state = TXN_NONE;
    commands.sweep_busy = 1'b0;
    commands.err_set = '0;
    prot.down = '1;
    prot.flags = '0;
    seq_next = '0;
    clear_seen = 1'b0;
    refusals = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    do_reset();
    test_reset_values();
    test_read_write();
    test_read_only_and_unmapped();
    test_status();
    test_commands();
    test_error_flags();
    test_protection();
    test_sticky_cases();
    test_interrupt();
    test_held_answers();
    check_counters();
    traffic(4000, 10, 1'b1);
    check_counters();
    test_random_sticky(20);
    check_counters();

    // reset under traffic, then the counters start again from zero
    fork
      traffic(300, 20, 1'b0);
    join_none
    repeat (150) @(posedge clk);
    @(negedge clk);
    rst = 1'b1;
    repeat (4) @(posedge clk);
    disable fork;
    do_reset();
    test_reset_values();
    traffic(1000, 30, 1'b1);
    check_counters();

    $display("%0d read answers and %0d write responses waited for their ready", held_reads, held_writes);
    if (errors == 0) begin
      $display("PASS nhr_regs: every register, counter and STICKY check held");
    end else begin
      $error("FAIL nhr_regs: %0d errors", errors);
    end
    $finish;
  end

endmodule
