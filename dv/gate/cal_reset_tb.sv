// Reset check of the synthesized top, which starts from unknown values in every register and RAM.
`timescale 1ns / 1ps
module cal_reset_tb;

  localparam int unsigned SEGMENTS = 4;
  localparam int unsigned CHECK_CYCLES = 2000;  // past the clear sweep at 4,096 entries

  logic                       clk;
  logic                       rst;

  logic        [SEGMENTS-1:0] in_valid;
  logic        [SEGMENTS-1:0] in_start;
  logic        [SEGMENTS-1:0] in_end;
  logic        [        19:0] in_empty;
  logic        [SEGMENTS-1:0] in_error;
  logic        [         7:0] in_port;
  logic        [      1023:0] in_data;

  logic        [SEGMENTS-1:0] out_valid;
  logic        [SEGMENTS-1:0] out_start;
  logic        [SEGMENTS-1:0] out_end;
  logic        [        19:0] out_empty;
  logic        [SEGMENTS-1:0] out_error;
  logic        [         7:0] out_port;
  logic        [      1023:0] out_data;
  logic        [        63:0] out_nh;
  logic        [        31:0] out_ttl;
  logic        [SEGMENTS-1:0] out_ttl_valid;
  logic                       out_ready;

  logic        [SEGMENTS-1:0] punt_valid;
  logic        [SEGMENTS-1:0] punt_start;
  logic        [SEGMENTS-1:0] punt_end;
  logic        [        19:0] punt_empty;
  logic        [SEGMENTS-1:0] punt_error;
  logic        [         7:0] punt_port;
  logic        [      1023:0] punt_data;
  logic        [        15:0] punt_cause;
  logic                       punt_ready;

  logic                       s_axi_awvalid;
  logic                       s_axi_awready;
  logic        [        11:0] s_axi_awaddr;
  logic        [         2:0] s_axi_awprot;
  logic                       s_axi_wvalid;
  logic                       s_axi_wready;
  logic        [        31:0] s_axi_wdata;
  logic        [         3:0] s_axi_wstrb;
  logic                       s_axi_bvalid;
  logic                       s_axi_bready;
  logic        [         1:0] s_axi_bresp;
  logic                       s_axi_arvalid;
  logic                       s_axi_arready;
  logic        [        11:0] s_axi_araddr;
  logic        [         2:0] s_axi_arprot;
  logic                       s_axi_rvalid;
  logic                       s_axi_rready;
  logic        [        31:0] s_axi_rdata;
  logic        [         1:0] s_axi_rresp;
  logic                       irq;

  `include "cal_reset_check.svh"

  // DEVICE UNDER TEST
  cal_top u_dut (
      .clk(clk),
      .rst(rst),
      .in_valid(in_valid),
      .in_start(in_start),
      .in_end(in_end),
      .in_empty(in_empty),
      .in_error(in_error),
      .in_port(in_port),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_start(out_start),
      .out_end(out_end),
      .out_empty(out_empty),
      .out_error(out_error),
      .out_port(out_port),
      .out_data(out_data),
      .out_nh(out_nh),
      .out_ttl(out_ttl),
      .out_ttl_valid(out_ttl_valid),
      .out_ready(out_ready),
      .punt_valid(punt_valid),
      .punt_start(punt_start),
      .punt_end(punt_end),
      .punt_empty(punt_empty),
      .punt_error(punt_error),
      .punt_port(punt_port),
      .punt_data(punt_data),
      .punt_cause(punt_cause),
      .punt_ready(punt_ready),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .irq(irq)
  );

  // IDLE INPUTS
  // Under +idle_x every field that its valid leaves unused is driven unknown, which the
  // specification allows because the block ignores such fields.
  task automatic drive_idle();
    logic fill;
    fill = idle_unknown ? 1'bx : 1'b0;
    in_valid = '0;
    in_start = {SEGMENTS{fill}};
    in_end = {SEGMENTS{fill}};
    in_empty = {20{fill}};
    in_error = {SEGMENTS{fill}};
    in_port = {8{fill}};
    in_data = {1024{fill}};
    out_ready = 1'b1;
    punt_ready = 1'b1;
    s_axi_awvalid = 1'b0;
    s_axi_awaddr = {12{fill}};
    s_axi_awprot = {3{fill}};
    s_axi_wvalid = 1'b0;
    s_axi_wdata = {32{fill}};
    s_axi_wstrb = {4{fill}};
    s_axi_bready = 1'b1;
    s_axi_arvalid = 1'b0;
    s_axi_araddr = {12{fill}};
    s_axi_arprot = {3{fill}};
    s_axi_rready = 1'b1;
  endtask

  // CONTROL OUTPUTS
  // From the first edge with rst high, no valid, no AXI ready and no irq
  task automatic check_during_reset(int unsigned cycle);
    expect_zero("out_valid", out_valid, cycle);
    expect_zero("punt_valid", punt_valid, cycle);
    expect_zero("s_axi_awready", s_axi_awready, cycle);
    expect_zero("s_axi_wready", s_axi_wready, cycle);
    expect_zero("s_axi_arready", s_axi_arready, cycle);
    expect_zero("irq", irq, cycle);
  endtask

  task automatic check_after_reset(int unsigned cycle);
    expect_known("out_valid", out_valid, cycle);
    expect_known("out_start", out_start, cycle);
    expect_known("out_end", out_end, cycle);
    expect_known("out_ttl_valid", out_ttl_valid, cycle);
    expect_known("punt_valid", punt_valid, cycle);
    expect_known("punt_start", punt_start, cycle);
    expect_known("punt_end", punt_end, cycle);
    expect_known("s_axi_awready", s_axi_awready, cycle);
    expect_known("s_axi_wready", s_axi_wready, cycle);
    expect_known("s_axi_bvalid", s_axi_bvalid, cycle);
    expect_known("s_axi_bresp", s_axi_bresp, cycle);
    expect_known("s_axi_arready", s_axi_arready, cycle);
    expect_known("s_axi_rvalid", s_axi_rvalid, cycle);
    expect_known("s_axi_rresp", s_axi_rresp, cycle);
    expect_known("irq", irq, cycle);

    // No frame and no write go in, so none come out
    expect_idle("out_valid", out_valid, cycle);
    expect_idle("punt_valid", punt_valid, cycle);
    expect_idle("s_axi_bvalid", s_axi_bvalid, cycle);

    count_unknown("out_error", $isunknown(out_error));
    count_unknown("out_empty", $isunknown(out_empty));
    count_unknown("out_port", $isunknown(out_port));
    count_unknown("out_data", $isunknown(out_data));
    count_unknown("out_nh", $isunknown(out_nh));
    count_unknown("out_ttl", $isunknown(out_ttl));
    count_unknown("punt_error", $isunknown(punt_error));
    count_unknown("punt_empty", $isunknown(punt_empty));
    count_unknown("punt_port", $isunknown(punt_port));
    count_unknown("punt_data", $isunknown(punt_data));
    count_unknown("punt_cause", $isunknown(punt_cause));
    count_unknown("s_axi_rdata", $isunknown(s_axi_rdata));
  endtask

  // READS
  // A read of ETYPE in the first cycle after reset
  bit          read_done = 1'b0;
  int unsigned read_wait = 0;

  task automatic drive_reads(int unsigned cycle);
    if (cycle == 1) issue_read(ETYPE_ADDRESS);
  endtask

  task automatic watch_reads(int unsigned cycle);
    if (read_returned()) begin
      if (!read_taken || read_done) fail($sformatf("cycle %0d after reset: s_axi_rvalid without a read", cycle));
      else check_etype();
      read_done = 1'b1;
    end
    note_accepted_read();
    if (!read_done && ++read_wait > READ_LIMIT) begin
      fail($sformatf(
           "the read of ETYPE issued in the first cycle after reset got no response in %0d cycles",
           READ_LIMIT
           ));
      read_done = 1'b1;
    end
  endtask

endmodule
