// Unit testbench of the two-port RAM wrappers against a plain array.
module cal_rf_2p_tb #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 40
);

  localparam int unsigned AW = $clog2(DEPTH);

  typedef logic [AW-1:0] addr_t;
  typedef logic [WIDTH-1:0] data_t;

  logic clk = 1'b0;
  logic rst;
  logic we;
  addr_t waddr;
  data_t wdata;
  logic re;
  addr_t raddr;
  data_t parity_rdata;
  data_t mapped_rdata;

  always #5 clk = ~clk;

  // DEVICES
  // Both wrappers take the same traffic, which keeps the parity banks' rule.
  cal_rf_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_parity (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .wmask({WIDTH{1'b1}}),
      .re   (re),
      .raddr(raddr),
      .rdata(parity_rdata)
  );

  cal_rf_2p_mapped #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_mapped (
      .clk  (clk),
      .rst  (rst),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(mapped_rdata)
  );

  // REFERENCE
  data_t reference[DEPTH];
  bit written[DEPTH];
  int checks;
  int failures;
  int conflicts;
  int bypasses;
  int cycles;

  // Write held by the parity banks, as the traffic predicts it
  bit held_valid;
  addr_t held_addr;

  function automatic data_t random_data();
    data_t value;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | data_t'($urandom());
    end
    return value;
  endfunction

  function automatic addr_t random_in_bank(bit bank);
    addr_t value;
    value = addr_t'($urandom_range(0, DEPTH - 1));
    value[0] = bank;
    return value;
  endfunction

  task automatic check(string what, data_t actual, data_t expected, addr_t addr);
    checks++;
    if (actual !== expected) begin
      failures++;
      if (failures <= 20) begin
        $error("%s read of %0d returned %h, expected %h (cycle %0d)", what, addr, actual, expected,
               cycles);
      end
    end
  endtask

  // One cycle of traffic. A read sees the array before this cycle's write.
  task automatic cycle(bit write, addr_t write_addr, bit read, addr_t read_addr);
    bit expect_valid;
    data_t expected;
    bit read_bypassed;
    bit bank_busy[2];
    bit drain;

    // The parity banks' rule: the cycle after a held write, reads keep off its bank
    if (held_valid && read && read_addr != held_addr && read_addr[0] == held_addr[0]) begin
      $fatal(1, "traffic breaks the parity rule at cycle %0d", cycles);
    end

    we = write;
    waddr = write_addr;
    wdata = random_data();
    re = read;
    raddr = read_addr;

    read_bypassed = read && held_valid && read_addr == held_addr;
    bank_busy[0] = read && !read_bypassed && read_addr[0] == 1'b0;
    bank_busy[1] = read && !read_bypassed && read_addr[0] == 1'b1;
    drain = held_valid;
    if (drain) bank_busy[held_addr[0]] = 1'b1;
    bypasses += int'(read_bypassed);

    @(posedge clk);
    expect_valid = read && written[read_addr];
    expected = reference[read_addr];
    if (write) begin
      reference[write_addr] = wdata;
      written[write_addr] = 1'b1;
    end
    held_valid = write && bank_busy[write_addr[0]];
    held_addr = write_addr;
    conflicts += int'(held_valid);
    cycles++;

    #1;
    if (expect_valid) begin
      check("parity", parity_rdata, expected, read_addr);
      check("mapped", mapped_rdata, expected, read_addr);
    end
  endtask

  task automatic idle(int count);
    repeat (count) cycle(1'b0, '0, 1'b0, '0);
  endtask

  // TESTS
  // A bank conflict in every cycle: the read either takes the address written in the cycle
  // before, whose bank the held write then needs, or the other bank, where the write then goes.
  task automatic test_conflict(int count);
    repeat (count) begin
      addr_t read_addr;
      addr_t write_addr;
      bit bank;

      if (held_valid && $urandom_range(0, 1) == 0) begin
        read_addr = held_addr;
        bank = held_addr[0];
      end else begin
        bank = held_valid ? !held_addr[0] : 1'($urandom_range(0, 1));
        read_addr = random_in_bank(bank);
      end
      write_addr = random_in_bank(bank);
      if (held_valid && $urandom_range(0, 7) == 0 && held_addr[0] == bank) begin
        write_addr = held_addr;
      end
      cycle(1'b1, write_addr, 1'b1, read_addr);
    end
  endtask

  // Any mix that keeps the rule, idle cycles and reads of unwritten words included
  task automatic test_random(int count);
    repeat (count) begin
      bit write;
      bit read;
      addr_t read_addr;

      write = $urandom_range(0, 3) != 0;
      read = $urandom_range(0, 3) != 0;
      read_addr = addr_t'($urandom_range(0, DEPTH - 1));
      if (held_valid && read_addr[0] == held_addr[0]) begin
        read_addr = ($urandom_range(0, 1) == 0) ? held_addr : read_addr ^ addr_t'(1);
      end
      cycle(write, addr_t'($urandom_range(0, DEPTH - 1)), read, read_addr);
    end
  endtask

  // Every word written is read back at the end
  task automatic read_back();
    for (int a = 0; a < DEPTH; a++) begin
      addr_t read_addr;
      read_addr = addr_t'(a);
      if (held_valid && read_addr[0] == held_addr[0] && read_addr != held_addr) idle(1);
      cycle(1'b0, '0, 1'b1, read_addr);
    end
  endtask

  // MAIN
  string test;
  int seed;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test)) test = "conflict";
    we = 1'b0;
    re = 1'b0;
    rst = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;

    // The holding register starts from any value and drains in the first cycle
    rst = 1'b1;
    idle(2);
    rst = 1'b0;
    case (test)
      "conflict": test_conflict(20000);
      "random": test_random(20000);
      default: $fatal(1, "unknown test %s", test);
    endcase
    read_back();

    $display("cal_rf_2p_tb: %s, %s at %0d x %0d, %0d checks, %0d failed, %0d conflicts, %0d bypasses in %0d cycles",
             failures == 0 && checks > DEPTH ? "PASS" : "FAIL", test, DEPTH, WIDTH, checks, failures,
             conflicts, bypasses, cycles);
    if (failures != 0 || checks <= DEPTH) $fatal(1, "two-port RAM unit test failed");
    $finish;
  end

endmodule
