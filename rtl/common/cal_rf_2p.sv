// One-write one-read RAM, tiled from fakeregfile_128x64 macros above 4,096 bits.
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
    output logic [WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;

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

    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned LOW_W = (AW < MACRO_ADDR_W) ? AW : MACRO_ADDR_W;

    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [PAD_W-1:0] wdata_padded;
    logic [PAD_W-1:0] wmask_padded;
    logic [PAD_W-1:0] row_rdata[ROWS];

    assign macro_waddr  = MACRO_ADDR_W'(waddr[LOW_W-1:0]);
    assign macro_raddr  = MACRO_ADDR_W'(raddr[LOW_W-1:0]);
    assign wdata_padded = PAD_W'(wdata);
    assign wmask_padded = PAD_W'(wmask);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we && (write_row == ROW_W'(r));
      assign row_re = re && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask_padded[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Row of the last read picks the output
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] last_read_row;

      assign write_row = waddr[AW-1:MACRO_ADDR_W];
      assign read_row  = raddr[AW-1:MACRO_ADDR_W];

      always_ff @(posedge clk) begin
        if (re) begin
          last_read_row <= read_row;
        end
      end

      assign rdata = row_rdata[last_read_row][WIDTH-1:0];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
      assign rdata     = row_rdata[0][WIDTH-1:0];
    end

  end

endmodule
