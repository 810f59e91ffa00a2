// One-write one-read RAM, in two banks of fakeram7_256x34 macros above 4,096 bits.
module cal_rf_2p #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic [WIDTH-1:0] wmask,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata  // good in the cycle after the read only
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] store[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        store[waddr] <= (store[waddr] & ~wmask) | (wdata & wmask);
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= store[raddr];
      end
    end

  end else begin : g_macros

    // verilator lint_off UNUSEDSIGNAL
    // The single-port macros have no write mask, so this build takes whole words only
    logic [WIDTH-1:0] mask_unused;
    // verilator lint_on UNUSEDSIGNAL

    assign mask_unused = wmask;

    cal_rf_2p_parity #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_banks (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );

  end

endmodule
