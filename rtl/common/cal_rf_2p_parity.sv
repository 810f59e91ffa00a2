// One-write one-read RAM from two single-port banks split by address parity.
module cal_rf_2p_parity #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned BANK_AW = AW - 1;

  if (DEPTH % BANKS != 0 || DEPTH < 2 * BANKS) begin : g_depth_check
    $error("cal_rf_2p_parity needs an even depth of 4 or more, got %0d", DEPTH);
  end

  // HOLDING REGISTER
  // A write whose bank is busy waits here for one cycle. The flag reloads every cycle, so it needs
  // no reset. A stale write from power-up lands or is dropped in the first cycle, before any entry
  // is live.
  logic held_valid;
  logic [AW-1:0] held_addr;
  logic [WIDTH-1:0] held_data;

  logic read_held;  // read of the held address, answered from the register
  logic [BANKS-1:0] read_busy;
  logic drain;
  logic [BANKS-1:0] write_busy;
  logic write_direct;
  logic hold_write;

  assign read_held = re && held_valid && (raddr == held_addr);

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      read_busy[b] = re && !read_held && (raddr[0] == b[0]);
    end
  end

  // The read always takes its bank. The user keeps the held write's bank free of other reads in
  // the next cycle, which a FIFO does because its reads and writes step through the addresses.
  assign drain = held_valid && !read_busy[held_addr[0]];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      write_busy[b] = read_busy[b] || (drain && (held_addr[0] == b[0]));
    end
  end

  assign write_direct = we && !write_busy[waddr[0]];
  assign hold_write = we && !write_direct;

  always_ff @(posedge clk) begin
    held_valid <= hold_write;
    if (hold_write) begin
      held_addr <= waddr;
      held_data <= wdata;
    end
  end

  // BANKS
  logic [BANKS-1:0] bank_en;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][BANK_AW-1:0] bank_addr;
  logic [BANKS-1:0][WIDTH-1:0] bank_wdata;
  logic [BANKS-1:0][WIDTH-1:0] bank_rdata;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic drain_here;
      logic write_here;

      drain_here = drain && (held_addr[0] == b[0]);
      write_here = write_direct && (waddr[0] == b[0]);
      bank_en[b] = read_busy[b] || drain_here || write_here;
      bank_we[b] = drain_here || write_here;
      if (read_busy[b]) begin
        bank_addr[b] = raddr[AW-1:1];
      end else if (drain_here) begin
        bank_addr[b] = held_addr[AW-1:1];
      end else begin
        bank_addr[b] = waddr[AW-1:1];
      end
      bank_wdata[b] = drain_here ? held_data : wdata;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cal_sram_bank #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // READ DATA
  logic read_bank;
  logic bypass;
  logic [WIDTH-1:0] bypass_data;

  always_ff @(posedge clk) begin
    if (re) begin
      read_bank <= raddr[0];
      bypass    <= read_held;
    end
    if (read_held) begin
      bypass_data <= held_data;
    end
  end

  assign rdata = bypass ? bypass_data : bank_rdata[read_bank];

endmodule
