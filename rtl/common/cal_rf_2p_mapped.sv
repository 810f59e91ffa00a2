// One-write one-read RAM from two full-depth single-port banks and a map of the newer copy.
module cal_rf_2p_mapped #(
    parameter  int unsigned DEPTH = 128,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned BANKS = 2;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_size_check
    $error("cal_rf_2p_mapped is for arrays over %0d bits, use cal_rf_2p", FLOP_MAX_BITS);
  end

  // BANK MAP
  // Each address lives in one bank at a time. A write goes to the bank that this cycle's read
  // leaves free and moves the address there, so neither access ever waits.
  logic [DEPTH-1:0] map;
  logic read_bank;
  logic write_bank;

  assign read_bank  = map[raddr];
  assign write_bank = re ? !read_bank : 1'b0;

  always_ff @(posedge clk) begin
    if (rst) begin
      map <= '0;
    end else if (we) begin
      map[waddr] <= write_bank;
    end
  end

  // BANKS
  logic [BANKS-1:0][WIDTH-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic read_here;
    logic write_here;

    assign read_here  = re && (read_bank == b[0]);
    assign write_here = we && (write_bank == b[0]);

    cal_sram_bank #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk  (clk),
        .en   (read_here || write_here),
        .we   (write_here),
        .addr (read_here ? raddr : waddr),
        .wdata(wdata),
        .rdata(bank_rdata[b])
    );
  end

  // READ DATA
  logic last_read_bank;

  always_ff @(posedge clk) begin
    if (re) begin
      last_read_bank <= read_bank;
    end
  end

  assign rdata = bank_rdata[last_read_bank];

endmodule
