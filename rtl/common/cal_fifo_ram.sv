// Show-ahead FIFO in a 1R1W RAM with a three-entry output queue in flops.
module cal_fifo_ram #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic                       push,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       full,
    input  logic                       pop,
    output logic [          WIDTH-1:0] pop_data,
    output logic                       empty,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [AW-1:0] LAST = AW'(DEPTH - 1);
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = 2;

  logic [LEVEL_W-1:0] count;
  logic [LEVEL_W-1:0] ram_count;
  logic [AW-1:0] wr_ptr;
  logic [AW-1:0] rd_ptr;
  logic read_pending;  // RAM read issued last cycle
  logic [WIDTH-1:0] ram_rdata;

  logic [WIDTH-1:0] out_store[OUT_DEPTH];
  logic [OUT_COUNT_W-1:0] out_count;

  logic do_push;
  logic do_pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic out_write;

  // DECISIONS
  // The output queue takes a push directly only when nothing older sits in the RAM or in flight.
  assign do_push = push && !full;
  assign do_pop = pop && !empty;
  assign bypass = do_push && (ram_count == '0) && !read_pending &&
      (out_count < OUT_COUNT_W'(OUT_DEPTH));
  assign ram_write = do_push && !bypass;
  assign ram_read = (ram_count != '0) &&
      ({1'b0, out_count} + {2'b00, read_pending} < (OUT_COUNT_W + 1)'(OUT_DEPTH));
  assign out_write = bypass || read_pending;

  // RAM SIDE
  always_ff @(posedge clk) begin
    if (rst) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr <= (wr_ptr == LAST) ? '0 : wr_ptr + 1'b1;
      end
      if (ram_read) begin
        rd_ptr <= (rd_ptr == LAST) ? '0 : rd_ptr + 1'b1;
      end
      if (ram_write && !ram_read) begin
        ram_count <= ram_count + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count <= ram_count - 1'b1;
      end
      read_pending <= ram_read;
    end
  end

  cal_rf_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (ram_write),
      .waddr(wr_ptr),
      .wdata(push_data),
      .wmask({WIDTH{1'b1}}),
      .re   (ram_read),
      .raddr(rd_ptr),
      .rdata(ram_rdata)
  );

  // OUTPUT QUEUE
  // Entry 0 is the head, so pop_data comes straight from flops. A pop shifts the queue down.
  logic [OUT_COUNT_W-1:0] out_slot;  // entry the arriving word goes to
  logic [WIDTH-1:0] out_data;

  assign out_slot = out_count - OUT_COUNT_W'(do_pop);
  assign out_data = read_pending ? ram_rdata : push_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_count <= '0;
    end else if (out_write && !do_pop) begin
      out_count <= out_count + 1'b1;
    end else if (do_pop && !out_write) begin
      out_count <= out_count - 1'b1;
    end
  end

  for (genvar e = 0; e < OUT_DEPTH; e++) begin : g_out
    always_ff @(posedge clk) begin
      if (out_write && (out_slot == OUT_COUNT_W'(e))) begin
        out_store[e] <= out_data;
      end else if (do_pop && (e < OUT_DEPTH - 1)) begin
        out_store[e] <= out_store[(e+1)%OUT_DEPTH];
      end
    end
  end

  assign pop_data = out_store[0];

  // LEVEL
  always_ff @(posedge clk) begin
    if (rst) begin
      count <= '0;
    end else if (do_push && !do_pop) begin
      count <= count + 1'b1;
    end else if (do_pop && !do_push) begin
      count <= count - 1'b1;
    end
  end

  assign empty = (out_count == '0);
  assign full  = (count == LEVEL_W'(DEPTH));
  assign level = count;

endmodule
