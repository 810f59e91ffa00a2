// Top-level testbench of the next-hop resolver.
module cal_nhr_tb
  import cal_nhr_tb_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 4096,
    parameter int unsigned BUCKETS = 4096,
    parameter int unsigned PATHS = 2048
);

  logic clk;
  logic irq;

  cal_tb_ctl_if ctl (.clk(clk));
  cal_nhr_tb_in_if in_bus (
      .clk(clk),
      .rst(ctl.rst)
  );
  cal_nhr_tb_out_if out_bus (
      .clk(clk),
      .rst(ctl.rst)
  );
  cal_nhr_tb_prot_if prot_bus (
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
  cal_nhr_top u_dut (
      .clk(clk),
      .rst(ctl.rst),
      .in_valid(in_bus.valid),
      .in_start(in_bus.start),
      .in_end(in_bus.eop),
      .in_empty(in_bus.empty),
      .in_error(in_bus.error),
      .in_port(in_bus.port),
      .in_data(in_bus.data),
      .in_nh(in_bus.nh),
      .in_ttl(in_bus.ttl),
      .in_ttl_valid(in_bus.ttl_valid),
      .in_ready(in_bus.ready),
      .out_valid(out_bus.valid),
      .out_start(out_bus.start),
      .out_end(out_bus.eop),
      .out_empty(out_bus.empty),
      .out_error(out_bus.error),
      .out_port(out_bus.port),
      .out_data(out_bus.data),
      .out_dest(out_bus.dest),
      .out_adj(out_bus.adj),
      .out_backup(out_bus.backup),
      .out_ttl(out_bus.ttl),
      .out_ttl_valid(out_bus.ttl_valid),
      .out_ready(out_bus.ready),
      .prot_valid(prot_bus.valid),
      .prot_group(prot_bus.group),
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

  // A netlist keeps no parameters, so the sizes are set apart from the instance
`ifndef CAL_TB_NETLIST
  defparam u_dut.NH_ENTRIES = NH_ENTRIES;
  defparam u_dut.BUCKETS = BUCKETS;
  defparam u_dut.PATHS = PATHS;
`endif

  assign ctl.irq = irq;

  // TABLE BACKDOOR
  // Writes land between the RAMs' own accesses at an edge, so a test plants only entries that no
  // command or sweep writes and no frame reads at that time.
  cal_nhr_tb_backdoor_if backdoor (.clk(clk));

`ifndef CAL_TB_NETLIST
`define CAL_NHR_TB_PLANT(NAME, PIPE, TABLE, WORDS, RAM) \
  for (genvar row = 0; row < ((WORDS) + 2047) / 2048; row++) begin : NAME \
    always @(posedge clk) \
      for (int i = 0; i < backdoor.count; i++) \
        if (!backdoor.done[i] && backdoor.pipe[i] == (PIPE) && backdoor.table_id[i] == (TABLE) \
            && backdoor.index[i] / 2048 == row) begin \
          RAM.g_macros.g_row[row].g_col[0].u_macro.mem[backdoor.index[i] % 2048] = \
              (RAM.g_macros.g_row[row].g_col[0].u_macro.mem[backdoor.index[i] % 2048] & ~backdoor.mask[i]) \
              | (backdoor.value[i] & backdoor.mask[i]); \
          backdoor.done[i] = 1'b1; \
        end \
  end

  `CAL_NHR_TB_PLANT(g_plant_control0, 0, TABLE_CONTROL, NH_ENTRIES / 8, u_dut.u_lookup.u_pipe0.u_replica.u_ctrl)
  `CAL_NHR_TB_PLANT(g_plant_slot00, 0, TABLE_SLOT0, NH_ENTRIES, u_dut.u_lookup.u_pipe0.u_replica.g_slot[0].u_slot)
  `CAL_NHR_TB_PLANT(g_plant_slot01, 0, TABLE_SLOT1, NH_ENTRIES, u_dut.u_lookup.u_pipe0.u_replica.g_slot[1].u_slot)
  `CAL_NHR_TB_PLANT(g_plant_bucket0, 0, TABLE_BUCKET, BUCKETS, u_dut.u_lookup.u_pipe0.u_replica.u_buckets)
  `CAL_NHR_TB_PLANT(g_plant_primary0, 0, TABLE_PRIMARY, PATHS, u_dut.u_lookup.u_pipe0.u_replica.u_primary)
  `CAL_NHR_TB_PLANT(g_plant_backup0, 0, TABLE_BACKUP, PATHS, u_dut.u_lookup.u_pipe0.u_replica.u_backup)
  `CAL_NHR_TB_PLANT(g_plant_control1, 1, TABLE_CONTROL, NH_ENTRIES / 8, u_dut.u_lookup.u_pipe1.u_replica.u_ctrl)
  `CAL_NHR_TB_PLANT(g_plant_slot10, 1, TABLE_SLOT0, NH_ENTRIES, u_dut.u_lookup.u_pipe1.u_replica.g_slot[0].u_slot)
  `CAL_NHR_TB_PLANT(g_plant_slot11, 1, TABLE_SLOT1, NH_ENTRIES, u_dut.u_lookup.u_pipe1.u_replica.g_slot[1].u_slot)
  `CAL_NHR_TB_PLANT(g_plant_bucket1, 1, TABLE_BUCKET, BUCKETS, u_dut.u_lookup.u_pipe1.u_replica.u_buckets)
  `CAL_NHR_TB_PLANT(g_plant_primary1, 1, TABLE_PRIMARY, PATHS, u_dut.u_lookup.u_pipe1.u_replica.u_primary)
  `CAL_NHR_TB_PLANT(g_plant_backup1, 1, TABLE_BACKUP, PATHS, u_dut.u_lookup.u_pipe1.u_replica.u_backup)
  `CAL_NHR_TB_PLANT(g_plant_shadow, 0, TABLE_SHADOW, NH_ENTRIES / 8, u_dut.u_update.u_core.u_rmw.u_shadow)
`undef CAL_NHR_TB_PLANT

  // The formal-properties checker keeps its own image of the tables, written by the commands only,
  // and planted content bypasses them. It alone is switched off once a test plants.
  always @(posedge backdoor.planted) $assertoff(0, u_dut.u_formal_props_chk);

  initial begin
    backdoor.available = 1'b1;
    backdoor.words[TABLE_CONTROL] = NH_ENTRIES / 8;
    backdoor.words[TABLE_SLOT0] = NH_ENTRIES;
    backdoor.words[TABLE_SLOT1] = NH_ENTRIES;
    backdoor.words[TABLE_BUCKET] = BUCKETS;
    backdoor.words[TABLE_PRIMARY] = PATHS;
    backdoor.words[TABLE_BACKUP] = PATHS;
    backdoor.words[TABLE_SHADOW] = NH_ENTRIES / 8;
  end
`endif

  // TEST
  initial begin
    cal_nhr_tb_env env;
    cal_nhr_tb_test test;
    string name;
    if (!$value$plusargs("test=%s", name)) name = "basic";
    env = new(ctl, in_bus, out_bus, prot_bus, axi_bus, NH_ENTRIES, BUCKETS, PATHS);
    env.test_name = name;
    env.backdoor = backdoor;
    test = cal_nhr_tb_create_test(name, env);
    if (test == null) $fatal(1, "TEST FAILED: no test named %s", name);
    $display("%s: NH_ENTRIES %0d, BUCKETS %0d, PATHS %0d", name, NH_ENTRIES, BUCKETS, PATHS);
    test.run();
    env.finish();
  end
endmodule
