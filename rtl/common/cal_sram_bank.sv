// Single-port RAM tiled from fakeram7_256x34 macros, for the banks of the two-port wrappers.
module cal_sram_bank #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 34,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 34;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
  localparam int unsigned LOW_W = (AW < MACRO_ADDR_W) ? AW : MACRO_ADDR_W;

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [ROW_W-1:0] row;
  logic [PAD_W-1:0] wdata_padded;
  logic [PAD_W-1:0] row_rdata[ROWS];

  assign macro_addr   = MACRO_ADDR_W'(addr[LOW_W-1:0]);
  assign wdata_padded = PAD_W'(wdata);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_en;

    assign row_en = en && (row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (row_en),
          .we_in  (we),
          .addr_in(macro_addr),
          .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Row of the last read picks the output
  if (ROWS > 1) begin : g_row_select
    logic [ROW_W-1:0] read_row;

    assign row = addr[AW-1:MACRO_ADDR_W];

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];
  end else begin : g_one_row
    assign row   = '0;
    assign rdata = row_rdata[0][WIDTH-1:0];
  end

endmodule
