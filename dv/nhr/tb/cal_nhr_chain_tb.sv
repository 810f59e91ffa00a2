// Testbench of the engine and the resolver chained port for port.
module cal_nhr_chain_tb #(
    parameter int unsigned ILM_ENTRIES = 4096,
    parameter int unsigned NH_ENTRIES = 4096,
    parameter int unsigned BUCKETS = 4096,
    parameter int unsigned PATHS = 2048
);

  logic clk;
  logic engine_irq;
  logic resolver_irq;

  // ENGINE SIDE
  cal_tb_ctl_if engine_ctl (.clk(clk));
  cal_tb_in_if engine_in (
      .clk(clk),
      .rst(engine_ctl.rst)
  );
  cal_tb_out_if engine_main (
      .clk(clk),
      .rst(engine_ctl.rst)
  );
  cal_tb_out_if engine_punt (
      .clk(clk),
      .rst(engine_ctl.rst)
  );
  cal_tb_out_if unused_ready (
      .clk(clk),
      .rst(engine_ctl.rst)
  );
  cal_tb_axi_if engine_axi (
      .clk(clk),
      .rst(engine_ctl.rst)
  );

  // RESOLVER SIDE
  cal_tb_ctl_if resolver_ctl (.clk(clk));
  cal_nhr_tb_in_if resolver_in (
      .clk(clk),
      .rst(resolver_ctl.rst)
  );
  cal_nhr_tb_out_if resolver_out (
      .clk(clk),
      .rst(resolver_ctl.rst)
  );
  cal_nhr_tb_prot_if resolver_prot (
      .clk(clk),
      .rst(resolver_ctl.rst)
  );
  cal_tb_axi_if resolver_axi (
      .clk(clk),
      .rst(resolver_ctl.rst)
  );

  // BETWEEN THE BLOCKS
  logic [3:0] link_valid;
  logic [3:0] link_start;
  logic [3:0] link_end;
  logic [19:0] link_empty;
  logic [3:0] link_error;
  logic [7:0] link_port;
  logic [1023:0] link_data;
  logic [63:0] link_nh;
  logic [31:0] link_ttl;
  logic [3:0] link_ttl_valid;
  logic link_ready;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cal_top u_engine (
      .clk(clk),
      .rst(engine_ctl.rst),
      .in_valid(engine_in.valid),
      .in_start(engine_in.start),
      .in_end(engine_in.eop),
      .in_empty(engine_in.empty),
      .in_error(engine_in.error),
      .in_port(engine_in.port),
      .in_data(engine_in.data),
      .out_valid(link_valid),
      .out_start(link_start),
      .out_end(link_end),
      .out_empty(link_empty),
      .out_error(link_error),
      .out_port(link_port),
      .out_data(link_data),
      .out_nh(link_nh),
      .out_ttl(link_ttl),
      .out_ttl_valid(link_ttl_valid),
      .out_ready(link_ready),
      .punt_valid(engine_punt.valid),
      .punt_start(engine_punt.start),
      .punt_end(engine_punt.eop),
      .punt_empty(engine_punt.empty),
      .punt_error(engine_punt.error),
      .punt_port(engine_punt.port),
      .punt_data(engine_punt.data),
      .punt_cause(engine_punt.cause),
      .punt_ready(engine_punt.ready),
      .s_axi_awvalid(engine_axi.awvalid),
      .s_axi_awready(engine_axi.awready),
      .s_axi_awaddr(engine_axi.awaddr),
      .s_axi_awprot(engine_axi.awprot),
      .s_axi_wvalid(engine_axi.wvalid),
      .s_axi_wready(engine_axi.wready),
      .s_axi_wdata(engine_axi.wdata),
      .s_axi_wstrb(engine_axi.wstrb),
      .s_axi_bvalid(engine_axi.bvalid),
      .s_axi_bready(engine_axi.bready),
      .s_axi_bresp(engine_axi.bresp),
      .s_axi_arvalid(engine_axi.arvalid),
      .s_axi_arready(engine_axi.arready),
      .s_axi_araddr(engine_axi.araddr),
      .s_axi_arprot(engine_axi.arprot),
      .s_axi_rvalid(engine_axi.rvalid),
      .s_axi_rready(engine_axi.rready),
      .s_axi_rdata(engine_axi.rdata),
      .s_axi_rresp(engine_axi.rresp),
      .irq(engine_irq)
  );

  cal_nhr_top u_resolver (
      .clk(clk),
      .rst(resolver_ctl.rst),
      .in_valid(link_valid),
      .in_start(link_start),
      .in_end(link_end),
      .in_empty(link_empty),
      .in_error(link_error),
      .in_port(link_port),
      .in_data(link_data),
      .in_nh(link_nh),
      .in_ttl(link_ttl),
      .in_ttl_valid(link_ttl_valid),
      .in_ready(link_ready),
      .out_valid(resolver_out.valid),
      .out_start(resolver_out.start),
      .out_end(resolver_out.eop),
      .out_empty(resolver_out.empty),
      .out_error(resolver_out.error),
      .out_port(resolver_out.port),
      .out_data(resolver_out.data),
      .out_dest(resolver_out.dest),
      .out_adj(resolver_out.adj),
      .out_backup(resolver_out.backup),
      .out_ttl(resolver_out.ttl),
      .out_ttl_valid(resolver_out.ttl_valid),
      .out_ready(resolver_out.ready),
      .prot_valid(resolver_prot.valid),
      .prot_group(resolver_prot.group),
      .s_axi_awvalid(resolver_axi.awvalid),
      .s_axi_awready(resolver_axi.awready),
      .s_axi_awaddr(resolver_axi.awaddr),
      .s_axi_awprot(resolver_axi.awprot),
      .s_axi_wvalid(resolver_axi.wvalid),
      .s_axi_wready(resolver_axi.wready),
      .s_axi_wdata(resolver_axi.wdata),
      .s_axi_wstrb(resolver_axi.wstrb),
      .s_axi_bvalid(resolver_axi.bvalid),
      .s_axi_bready(resolver_axi.bready),
      .s_axi_bresp(resolver_axi.bresp),
      .s_axi_arvalid(resolver_axi.arvalid),
      .s_axi_arready(resolver_axi.arready),
      .s_axi_araddr(resolver_axi.araddr),
      .s_axi_arprot(resolver_axi.arprot),
      .s_axi_rvalid(resolver_axi.rvalid),
      .s_axi_rready(resolver_axi.rready),
      .s_axi_rdata(resolver_axi.rdata),
      .s_axi_rresp(resolver_axi.rresp),
      .irq(resolver_irq)
  );

`ifndef CAL_TB_NETLIST
  defparam u_engine.ILM_ENTRIES = ILM_ENTRIES;
  defparam u_resolver.NH_ENTRIES = NH_ENTRIES;
  defparam u_resolver.BUCKETS = BUCKETS;
  defparam u_resolver.PATHS = PATHS;
`endif

  // Both testbenches watch the link, neither drives it
  assign engine_main.valid = link_valid;
  assign engine_main.start = link_start;
  assign engine_main.eop = link_end;
  assign engine_main.empty = link_empty;
  assign engine_main.error = link_error;
  assign engine_main.port = link_port;
  assign engine_main.data = link_data;
  assign engine_main.nh = link_nh;
  assign engine_main.ttl = link_ttl;
  assign engine_main.ttl_valid = link_ttl_valid;
  assign engine_main.cause = '0;
  assign engine_main.ready = link_ready;
  assign engine_punt.nh = '0;
  assign engine_punt.ttl = '0;
  assign engine_punt.ttl_valid = '0;
  assign resolver_in.valid = link_valid;
  assign resolver_in.start = link_start;
  assign resolver_in.eop = link_end;
  assign resolver_in.empty = link_empty;
  assign resolver_in.error = link_error;
  assign resolver_in.port = link_port;
  assign resolver_in.data = link_data;
  assign resolver_in.nh = link_nh;
  assign resolver_in.ttl = link_ttl;
  assign resolver_in.ttl_valid = link_ttl_valid;
  assign resolver_in.ready = link_ready;
  assign unused_ready.valid = '0;
  assign unused_ready.start = '0;
  assign unused_ready.eop = '0;
  assign unused_ready.empty = '0;
  assign unused_ready.error = '0;
  assign unused_ready.port = '0;
  assign unused_ready.data = '0;
  assign unused_ready.nh = '0;
  assign unused_ready.ttl = '0;
  assign unused_ready.ttl_valid = '0;
  assign unused_ready.cause = '0;
  assign engine_ctl.irq = engine_irq;
  assign resolver_ctl.irq = resolver_irq;

  // TEST
  // The engine's ILM gives next hops 0x100 to 0x1FF, each of which the resolver sends to a path or a
  // group. Engine frames are checked by the engine's model on the link, and the resolver's results
  // by the resolver's model at its output. The resolver's watchdog runs in its clocked loop, so a
  // held output fails here as in the resolver's own tests.
  initial begin
    cal_tb_pkg::cal_tb_env engine;
    cal_nhr_tb_pkg::cal_nhr_tb_env resolver;
    int frames;
    int value;
    int errors;
    frames = 3000;
    if ($value$plusargs("frames_count=%d", value)) frames = value;
    engine = new(engine_ctl, engine_in, engine_main, engine_punt, engine_axi, ILM_ENTRIES);
    engine.test_name = "chain_engine";
    engine.main_ready.vif = unused_ready;
    engine.generator.max_len = 1600;
    engine.generator.mac_error_percent = 1;
    resolver = new(resolver_ctl, resolver_in, resolver_out, resolver_prot, resolver_axi, NH_ENTRIES, BUCKETS,
                   PATHS);
    resolver.test_name = "chain_resolver";
    resolver.driver.passive = 1;
    resolver.ready.ready_percent = 90;
    $display("chain: ILM_ENTRIES %0d, NH_ENTRIES %0d, BUCKETS %0d, PATHS %0d", ILM_ENTRIES, NH_ENTRIES, BUCKETS, PATHS);

    fork
      engine.start();
      resolver.start();
    join
    resolver.sweep();
    resolver.build_tables(64, 16, 0, 32);
    for (int nh = 'h100; nh < 'h200; nh++) begin
      if (nh % 3 == 0) begin
        int members[$];
        int base;
        repeat (4) members.push_back($urandom_range(63));
        resolver.write_group(2, members, base);
        resolver.commands.stage(nh, cal_nhr_tb_pkg::SLOT_GROUP, base, 2);
      end else begin
        resolver.commands.stage(nh, cal_nhr_tb_pkg::SLOT_PATH, nh % 64);
      end
    end
    resolver.commands.commit_retire();
    engine.wait_sweep();
    engine.build_pool(200, '{cal_tb_pkg::OP_SWAP, cal_tb_pkg::OP_SWAP_PUSH1, cal_tb_pkg::OP_SWAP_PUSH2,
                             cal_tb_pkg::OP_POP}, 10);
    engine.send(frames);
    engine.wait_sent();

    // Engine frames first, then the resolver's output
    engine.drain();
    engine.check_counters();
    engine.check_sticky();
    resolver.drain();
    resolver.check_all();
    if (resolver.monitor.open != null)
      resolver.scoreboard.fail($sformatf("output frame started at edge %0d has no end after the drain",
                                         resolver.monitor.open.start_cycle));
    engine.summary();
    resolver.summary();
    if (resolver.scoreboard.forwarded < frames / 2)
      resolver.scoreboard.fail($sformatf("only %0d frames forwarded through both blocks", resolver.scoreboard.forwarded));
    errors = engine.scoreboard.errors + resolver.scoreboard.errors;
    if (errors == 0) begin
      $display("TEST PASSED");
      $display("PASS chain");
    end else begin
      $display("TEST FAILED: chain with %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end
endmodule
