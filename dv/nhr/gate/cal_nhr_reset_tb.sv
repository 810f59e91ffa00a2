// Reset check of the resolver's synthesized netlist, which starts from unknown values in every register and RAM.
`timescale 1ns / 1ps
module cal_nhr_reset_tb;

  localparam int unsigned SEGMENTS = 4;
  localparam int unsigned LANES = 4;
  localparam int unsigned SWEEP_LIMIT = 4096 + 64;  // max(NH_ENTRIES/8, BUCKETS, PATHS) at the layout size
  localparam int unsigned CHECK_CYCLES = SWEEP_LIMIT + 1000;
  localparam logic [11:0] CMD_STATUS_ADDRESS = 12'h030;
  localparam int unsigned SWEEP_BUSY_BIT = 16;

  logic                       clk;
  logic                       rst;

  logic        [SEGMENTS-1:0] in_valid;
  logic        [SEGMENTS-1:0] in_start;
  logic        [SEGMENTS-1:0] in_end;
  logic        [        19:0] in_empty;
  logic        [SEGMENTS-1:0] in_error;
  logic        [         7:0] in_port;
  logic        [      1023:0] in_data;
  logic        [        63:0] in_nh;
  logic        [        31:0] in_ttl;
  logic        [SEGMENTS-1:0] in_ttl_valid;
  logic                       in_ready;

  logic        [SEGMENTS-1:0] out_valid;
  logic        [SEGMENTS-1:0] out_start;
  logic        [SEGMENTS-1:0] out_end;
  logic        [        19:0] out_empty;
  logic        [SEGMENTS-1:0] out_error;
  logic        [         7:0] out_port;
  logic        [      1023:0] out_data;
  logic        [        47:0] out_dest;
  logic        [        63:0] out_adj;
  logic        [SEGMENTS-1:0] out_backup;
  logic        [        31:0] out_ttl;
  logic        [SEGMENTS-1:0] out_ttl_valid;
  logic                       out_ready;

  logic        [   LANES-1:0] prot_valid;
  logic        [        39:0] prot_group;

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
  cal_nhr_top u_dut (
      .clk(clk),
      .rst(rst),
      .in_valid(in_valid),
      .in_start(in_start),
      .in_end(in_end),
      .in_empty(in_empty),
      .in_error(in_error),
      .in_port(in_port),
      .in_data(in_data),
      .in_nh(in_nh),
      .in_ttl(in_ttl),
      .in_ttl_valid(in_ttl_valid),
      .in_ready(in_ready),
      .out_valid(out_valid),
      .out_start(out_start),
      .out_end(out_end),
      .out_empty(out_empty),
      .out_error(out_error),
      .out_port(out_port),
      .out_data(out_data),
      .out_dest(out_dest),
      .out_adj(out_adj),
      .out_backup(out_backup),
      .out_ttl(out_ttl),
      .out_ttl_valid(out_ttl_valid),
      .out_ready(out_ready),
      .prot_valid(prot_valid),
      .prot_group(prot_group),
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
    in_nh = {64{fill}};
    in_ttl = {32{fill}};
    in_ttl_valid = {SEGMENTS{fill}};
    out_ready = 1'b1;
    prot_valid = '0;
    prot_group = {40{fill}};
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
  // From the first edge with rst high, no ready, no valid and no irq
  task automatic check_during_reset(int unsigned cycle);
    expect_zero("in_ready", in_ready, cycle);
    expect_zero("out_valid", out_valid, cycle);
    expect_zero("s_axi_awready", s_axi_awready, cycle);
    expect_zero("s_axi_wready", s_axi_wready, cycle);
    expect_zero("s_axi_arready", s_axi_arready, cycle);
    expect_zero("irq", irq, cycle);
  endtask

  task automatic check_after_reset(int unsigned cycle);
    expect_known("in_ready", in_ready, cycle);
    expect_known("out_valid", out_valid, cycle);
    expect_known("out_start", out_start, cycle);
    expect_known("out_end", out_end, cycle);
    expect_known("out_ttl_valid", out_ttl_valid, cycle);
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
    expect_idle("s_axi_bvalid", s_axi_bvalid, cycle);

    count_unknown("out_error", $isunknown(out_error));
    count_unknown("out_empty", $isunknown(out_empty));
    count_unknown("out_port", $isunknown(out_port));
    count_unknown("out_data", $isunknown(out_data));
    count_unknown("out_dest", $isunknown(out_dest));
    count_unknown("out_adj", $isunknown(out_adj));
    count_unknown("out_backup", $isunknown(out_backup));
    count_unknown("out_ttl", $isunknown(out_ttl));
    count_unknown("s_axi_rdata", $isunknown(s_axi_rdata));
  endtask

  // READS
  // ETYPE is read in the first cycle after reset, then CMD_STATUS until the clear sweep is over
  bit          read_done = 1'b0;
  bit          sweep_seen = 1'b0;
  bit          sweep_done = 1'b0;
  logic [11:0] read_address = ETYPE_ADDRESS;
  int unsigned read_wait = 0;
  int unsigned status_reads = 0;

  // One read at a time, the next one issued in the cycle after a response
  task automatic drive_reads(int unsigned cycle);
    if (!read_taken && !sweep_done) issue_read(read_address);
  endtask

  task automatic watch_reads(int unsigned cycle);
    if (read_returned()) begin
      if (!read_taken) fail($sformatf("cycle %0d after reset: s_axi_rvalid without a read", cycle));
      else if (read_address == ETYPE_ADDRESS) begin
        check_etype();
        read_done = 1'b1;
        read_address = CMD_STATUS_ADDRESS;
      end else begin
        status_reads++;
        if ($isunknown(s_axi_rdata) || s_axi_rresp !== RESP_OKAY)
          fail($sformatf("cycle %0d after reset: CMD_STATUS 0x%h resp %b", cycle, s_axi_rdata, s_axi_rresp));
        else if (s_axi_rdata[SWEEP_BUSY_BIT]) sweep_seen = 1'b1;
        else begin
          sweep_done = 1'b1;
          $display("reset_check: sweep over by cycle %0d after reset, %0d reads of CMD_STATUS", cycle,
                   status_reads);
          if (!sweep_seen) fail("the first read of CMD_STATUS after reset shows no sweep running");
        end
      end
      read_taken = 1'b0;
      read_wait = 0;
    end
    note_accepted_read();
    if (read_taken && ++read_wait > READ_LIMIT) begin
      fail($sformatf("cycle %0d after reset: a read got no response in %0d cycles", cycle, READ_LIMIT));
      read_taken = 1'b0;
      read_done = 1'b1;
      sweep_done = 1'b1;
    end
    if (!sweep_done && cycle > SWEEP_LIMIT) begin
      fail($sformatf("CMD_STATUS still shows the sweep busy %0d cycles after reset", SWEEP_LIMIT));
      sweep_done = 1'b1;
    end

    // At the last cycle checked
    if (cycle == CHECK_CYCLES && !read_done)
      fail("the read of ETYPE issued in the first cycle after reset got no response");
  endtask

endmodule
