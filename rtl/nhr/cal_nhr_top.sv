// Next-hop resolver with flat ports.
module cal_nhr_top
  import cal_pkg::*;
  import cal_nhr_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 16384,
    parameter int unsigned BUCKETS    = 16384,
    parameter int unsigned PATHS      = 4096
) (
    input logic clk,
    input logic rst,

    // INPUT BUS
    input  logic [        SEGS-1:0] in_valid,
    input  logic [        SEGS-1:0] in_start,
    input  logic [        SEGS-1:0] in_end,
    input  logic [SEGS*EMPTY_W-1:0] in_empty,
    input  logic [        SEGS-1:0] in_error,
    input  logic [ SEGS*PORT_W-1:0] in_port,
    input  logic [       BUS_W-1:0] in_data,
    input  logic [   SEGS*NH_W-1:0] in_nh,
    input  logic [  SEGS*TTL_W-1:0] in_ttl,
    input  logic [        SEGS-1:0] in_ttl_valid,
    output logic                    in_ready,

    // OUTPUT BUS
    output logic [        SEGS-1:0] out_valid,
    output logic [        SEGS-1:0] out_start,
    output logic [        SEGS-1:0] out_end,
    output logic [SEGS*EMPTY_W-1:0] out_empty,
    output logic [        SEGS-1:0] out_error,
    output logic [ SEGS*PORT_W-1:0] out_port,
    output logic [       BUS_W-1:0] out_data,
    output logic [ SEGS*DEST_W-1:0] out_dest,
    output logic [  SEGS*ADJ_W-1:0] out_adj,
    output logic [        SEGS-1:0] out_backup,
    output logic [  SEGS*TTL_W-1:0] out_ttl,
    output logic [        SEGS-1:0] out_ttl_valid,
    input  logic                    out_ready,

    // PROTECTION EVENTS
    input logic [         PROT_LANES-1:0] prot_valid,
    input logic [PROT_LANES*GROUP_W-1:0] prot_group,

    // AXI4-LITE
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [AXI_PROT_W-1:0] s_axi_awprot,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [AXI_RESP_W-1:0] s_axi_bresp,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [AXI_PROT_W-1:0] s_axi_arprot,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [AXI_RESP_W-1:0] s_axi_rresp,

    output logic irq
);

  cal_seg_bus_if in_bus ();
  cal_nhr_out_bus_if out_bus ();
  cal_nhr_data_if data ();
  cal_nhr_window_if windows ();
  cal_nhr_req_if requests ();
  cal_nhr_result_if results ();
  cal_nhr_wr_if wr0 ();
  cal_nhr_wr_if wr1 ();
  cal_epoch_if epoch ();
  cal_nhr_prot_if prot ();
  cal_nhr_cmd_if commands ();
  cal_nhr_cfg_if cfg ();
  cal_nhr_event_if events ();
  cal_axil_if axi ();

  // FLAT PORTS TO INTERFACES
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      in_bus.seg[s].valid     = in_valid[s];
      in_bus.seg[s].start     = in_start[s];
      in_bus.seg[s].eop       = in_end[s];
      in_bus.seg[s].empty     = in_empty[s*EMPTY_W+:EMPTY_W];
      in_bus.seg[s].error     = in_error[s];
      in_bus.seg[s].port      = in_port[s*PORT_W+:PORT_W];
      in_bus.seg[s].data      = in_data[s*SEG_W+:SEG_W];
      in_bus.meta[s].nh       = in_nh[s*NH_W+:NH_W];
      in_bus.meta[s].ttl      = in_ttl[s*TTL_W+:TTL_W];
      in_bus.meta[s].ttl_valid = in_ttl_valid[s];
      in_bus.meta[s].cause    = CAUSE_NONE;
    end
  end

  assign in_ready = in_bus.ready;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      out_valid[s]                  = out_bus.seg[s].valid;
      out_start[s]                  = out_bus.seg[s].start;
      out_end[s]                    = out_bus.seg[s].eop;
      out_empty[s*EMPTY_W+:EMPTY_W] = out_bus.seg[s].empty;
      out_error[s]                  = out_bus.seg[s].error;
      out_port[s*PORT_W+:PORT_W]    = out_bus.seg[s].port;
      out_data[s*SEG_W+:SEG_W]      = out_bus.seg[s].data;
      out_dest[s*DEST_W+:DEST_W]    = out_bus.meta[s].dest;
      out_adj[s*ADJ_W+:ADJ_W]       = out_bus.meta[s].adj;
      out_backup[s]                 = out_bus.meta[s].backup;
      out_ttl[s*TTL_W+:TTL_W]       = out_bus.meta[s].ttl;
      out_ttl_valid[s]              = out_bus.meta[s].ttl_valid;
    end
  end

  assign out_bus.ready = out_ready;

  assign axi.awvalid = s_axi_awvalid;
  assign axi.awaddr = s_axi_awaddr;
  assign axi.awprot = s_axi_awprot;
  assign axi.wvalid = s_axi_wvalid;
  assign axi.wdata = s_axi_wdata;
  assign axi.wstrb = s_axi_wstrb;
  assign axi.bready = s_axi_bready;
  assign axi.arvalid = s_axi_arvalid;
  assign axi.araddr = s_axi_araddr;
  assign axi.arprot = s_axi_arprot;
  assign axi.rready = s_axi_rready;
  assign s_axi_awready = axi.awready;
  assign s_axi_wready = axi.wready;
  assign s_axi_bvalid = axi.bvalid;
  assign s_axi_bresp = axi.bresp;
  assign s_axi_arready = axi.arready;
  assign s_axi_rvalid = axi.rvalid;
  assign s_axi_rdata = axi.rdata;
  assign s_axi_rresp = axi.rresp;

  // UNITS
  cal_nhr_ingress u_ingress (
      .clk    (clk),
      .rst    (rst),
      .in_bus (in_bus.snk),
      .data   (data.wr),
      .windows(windows.src),
      .epoch  (epoch.ing),
      .events (events.ing)
  );

  cal_nhr_hash u_hash (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg.use_cfg),
      .window(windows.snk),
      .req   (requests.src)
  );

  cal_nhr_lookup #(
      .NH_ENTRIES(NH_ENTRIES),
      .BUCKETS   (BUCKETS),
      .PATHS     (PATHS)
  ) u_lookup (
      .clk   (clk),
      .rst   (rst),
      .req   (requests.snk),
      .result(results.src),
      .epoch (epoch.sched),
      .wr0   (wr0.ram),
      .wr1   (wr1.ram),
      .prot  (prot.pipe)
  );

  cal_nhr_prot u_prot (
      .clk       (clk),
      .rst       (rst),
      .prot_valid(prot_valid),
      .prot_group(prot_group),
      .prot      (prot.prot)
  );

  cal_nhr_update #(
      .NH_ENTRIES(NH_ENTRIES),
      .BUCKETS   (BUCKETS),
      .PATHS     (PATHS)
  ) u_update (
      .clk  (clk),
      .rst  (rst),
      .cmd  (commands.eng),
      .wr0  (wr0.eng),
      .wr1  (wr1.eng),
      .epoch(epoch.eng),
      .prot (prot.eng)
  );

  cal_nhr_output u_output (
      .clk    (clk),
      .rst    (rst),
      .data   (data.rd),
      .result (results.snk),
      .out_bus(out_bus.src),
      .events (events.out)
  );

  cal_nhr_regs #(
      .NH_ENTRIES(NH_ENTRIES),
      .BUCKETS   (BUCKETS),
      .PATHS     (PATHS)
  ) u_regs (
      .clk     (clk),
      .rst     (rst),
      .axi     (axi.slv),
      .cmd     (commands.regs),
      .cfg     (cfg.regs),
      .prot    (prot.regs),
      .events  (events.cnt),
      .seq_next(epoch.seq_next),
      .irq     (irq)
  );

endmodule
