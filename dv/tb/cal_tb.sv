// Top-level testbench of the label-switching engine.
module cal_tb
  import cal_tb_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = 4096
);

  logic clk;
  logic irq;

  cal_tb_ctl_if ctl (.clk(clk));
  cal_tb_in_if in_bus (
      .clk(clk),
      .rst(ctl.rst)
  );
  cal_tb_out_if main_bus (
      .clk(clk),
      .rst(ctl.rst)
  );
  cal_tb_out_if punt_bus (
      .clk(clk),
      .rst(ctl.rst)
  );
  cal_tb_axi_if axi_bus (
      .clk(clk),
      .rst(ctl.rst)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICE UNDER TEST
  cal_top u_dut (
      .clk(clk),
      .rst(ctl.rst),
      .in_valid(in_bus.valid),
      .in_start(in_bus.start),
      .in_end(in_bus.eop),
      .in_empty(in_bus.empty),
      .in_error(in_bus.error),
      .in_port(in_bus.port),
      .in_data(in_bus.data),
      .out_valid(main_bus.valid),
      .out_start(main_bus.start),
      .out_end(main_bus.eop),
      .out_empty(main_bus.empty),
      .out_error(main_bus.error),
      .out_port(main_bus.port),
      .out_data(main_bus.data),
      .out_nh(main_bus.nh),
      .out_ttl(main_bus.ttl),
      .out_ttl_valid(main_bus.ttl_valid),
      .out_ready(main_bus.ready),
      .punt_valid(punt_bus.valid),
      .punt_start(punt_bus.start),
      .punt_end(punt_bus.eop),
      .punt_empty(punt_bus.empty),
      .punt_error(punt_bus.error),
      .punt_port(punt_bus.port),
      .punt_data(punt_bus.data),
      .punt_cause(punt_bus.cause),
      .punt_ready(punt_bus.ready),
      .s_axi_awvalid(axi_bus.awvalid),
      .s_axi_awready(axi_bus.awready),
      .s_axi_awaddr(axi_bus.awaddr),
      .s_axi_awprot(axi_bus.awprot),
      .s_axi_wvalid(axi_bus.wvalid),
      .s_axi_wready(axi_bus.wready),
      .s_axi_wdata(axi_bus.wdata),
      .s_axi_wstrb(axi_bus.wstrb),
      .s_axi_bvalid(axi_bus.bvalid),
      .s_axi_bready(axi_bus.bready),
      .s_axi_bresp(axi_bus.bresp),
      .s_axi_arvalid(axi_bus.arvalid),
      .s_axi_arready(axi_bus.arready),
      .s_axi_araddr(axi_bus.araddr),
      .s_axi_arprot(axi_bus.arprot),
      .s_axi_rvalid(axi_bus.rvalid),
      .s_axi_rready(axi_bus.rready),
      .s_axi_rdata(axi_bus.rdata),
      .s_axi_rresp(axi_bus.rresp),
      .irq(irq)
  );

  // A netlist is built at one size and keeps no parameter, so the size is set apart from the
  // instance and left out for a netlist.
`ifndef CAL_TB_NETLIST
  defparam u_dut.ILM_ENTRIES = ILM_ENTRIES;
`endif

  assign ctl.irq = irq;

  // Outputs the main bus lacks and the punt bus lacks
  assign main_bus.cause = '0;
  assign punt_bus.nh = '0;
  assign punt_bus.ttl = '0;
  assign punt_bus.ttl_valid = '0;

  // TEST
  initial begin
    cal_tb_env env;
    cal_tb_test test;
    string name;
    int unsigned entries;
    if (!$value$plusargs("test=%s", name)) name = "swap_400g";
    if ($value$plusargs("ilm_entries=%d", entries) && entries != ILM_ENTRIES)
      $fatal(1, "TEST FAILED: +ilm_entries=%0d but the testbench is built with ILM_ENTRIES=%0d", entries,
             ILM_ENTRIES);
    env = new(ctl, in_bus, main_bus, punt_bus, axi_bus, ILM_ENTRIES);
    env.test_name = name;
    test = cal_tb_create_test(name, env);
    if (test == null) $fatal(1, "TEST FAILED: no test named %s", name);
    $display("%s: ILM_ENTRIES %0d", name, ILM_ENTRIES);
    test.run();
    env.finish();
  end
endmodule
