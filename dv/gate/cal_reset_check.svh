  // TIMING
  // Inputs change 1 ns after a rising edge and outputs are sampled 1 ns before the next, so each
  // sample holds what that edge will see.
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned READ_LIMIT = 64;
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned INPUT_DELAY = 1;
  localparam int unsigned SAMPLE_DELAY = 2 * HALF_PERIOD - 2 * INPUT_DELAY;

  // REGISTERS
  localparam logic [11:0] ETYPE_ADDRESS = 12'h010;
  localparam logic [31:0] ETYPE_RESET = 32'h0000_8847;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  int unsigned errors;
  bit          idle_unknown;
  int unsigned fault_cycles  [string];
  int unsigned first_fault   [string];
  int unsigned other_unknown [string];
  bit          read_taken;
  bit          read_accepted;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // CHECKS
  // SEGMENTS, CHECK_CYCLES, clk, rst and the AXI-Lite ports come from the including testbench.
  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic expect_zero(string name, logic [SEGMENTS-1:0] value, int unsigned cycle);
    if (value !== '0)
      fail($sformatf("reset cycle %0d: %s is %0b, the specification gives 0", cycle, name, value));
  endtask

  // A fault fails once and is then only counted, so a stuck output cannot flood the log
  task automatic flag(string name, string text, int unsigned cycle);
    if (!fault_cycles.exists(name)) begin
      fault_cycles[name] = 0;
      first_fault[name]  = cycle;
      fail($sformatf("cycle %0d after reset: %s", cycle, text));
    end
    fault_cycles[name]++;
  endtask

  task automatic expect_known(string name, logic [SEGMENTS-1:0] value, int unsigned cycle);
    if ($isunknown(value))
      flag({name, " unknown"}, $sformatf("control output %s is %0b", name, value), cycle);
  endtask

  task automatic expect_idle(string name, logic [SEGMENTS-1:0] value, int unsigned cycle);
    if (value !== '0) flag({name, " set"}, $sformatf("%s is %0b with nothing sent in", name, value), cycle);
  endtask

  // Outputs whose fields are meaningful only under a valid are counted, not failed
  task automatic count_unknown(string name, logic value_unknown);
    if (value_unknown) begin
      if (!other_unknown.exists(name)) other_unknown[name] = 0;
      other_unknown[name]++;
    end
  endtask

  // AXI READS
  task automatic issue_read(logic [11:0] address);
    s_axi_arvalid = 1'b1;
    s_axi_araddr = address;
    s_axi_arprot = 3'b000;
  endtask

  // Called at input time, after the edge that took the read
  task automatic release_read();
    if (!read_accepted) return;
    read_accepted = 1'b0;
    s_axi_arvalid = 1'b0;
    if (idle_unknown) begin
      s_axi_araddr = 'x;
      s_axi_arprot = 'x;
    end
  endtask

  // Called at sample time, before the edge that takes the read
  task automatic note_accepted_read();
    if (s_axi_arvalid && s_axi_arready === 1'b1) begin
      read_taken = 1'b1;
      read_accepted = 1'b1;
    end
  endtask

  function automatic bit read_returned();
    return s_axi_rvalid === 1'b1 && s_axi_rready;
  endfunction

  task automatic check_etype();
    if (s_axi_rdata !== ETYPE_RESET || s_axi_rresp !== RESP_OKAY)
      fail($sformatf(
           "first read after reset: ETYPE 0x%h resp %b, expected 0x%h resp %b",
           s_axi_rdata,
           s_axi_rresp,
           ETYPE_RESET,
           RESP_OKAY
           ));
  endtask

  // SEQUENCE
  // Each testbench gives drive_idle, check_during_reset, check_after_reset, drive_reads and
  // watch_reads. The last two run only after reset and take the cycle counted from it.
  initial begin
    idle_unknown = $test$plusargs("idle_x");
    errors = 0;
    rst = 1'b1;
    drive_idle();
    read_taken = 1'b0;
    read_accepted = 1'b0;
    $display("reset_check: %0d reset cycles, %0d checked cycles, idle fields %s", RESET_CYCLES, CHECK_CYCLES,
             idle_unknown ? "unknown" : "zero");

    for (int unsigned cycle = 1; cycle <= RESET_CYCLES + CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #(INPUT_DELAY);

      if (cycle == RESET_CYCLES + 1) rst = 1'b0;
      release_read();
      if (cycle > RESET_CYCLES) drive_reads(cycle - RESET_CYCLES);
      #(SAMPLE_DELAY);

      if (cycle <= RESET_CYCLES) begin
        check_during_reset(cycle);
        continue;
      end
      check_after_reset(cycle - RESET_CYCLES);
      watch_reads(cycle - RESET_CYCLES);
    end

    // SUMMARY
    foreach (fault_cycles[name])
    $display(
        "reset_check: %s in %0d cycles from cycle %0d after reset",
        name,
        fault_cycles[name],
        first_fault[name]
    );
    foreach (other_unknown[name])
    $display(
        "reset_check: %s (not a control output) unknown in %0d of %0d cycles",
        name,
        other_unknown[name],
        CHECK_CYCLES
    );
    if (errors == 0) $display("PASS reset_check");
    else $display("reset_check: %0d errors", errors);
    $finish;
  end
