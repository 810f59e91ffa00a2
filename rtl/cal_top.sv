// MPLS label-switching engine with flat ports.
module cal_top
  import cal_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = 65536
) (
    input logic clk,
    input logic rst,

    // INPUT BUS
    input logic [        SEGS-1:0] in_valid,
    input logic [        SEGS-1:0] in_start,
    input logic [        SEGS-1:0] in_end,
    input logic [SEGS*EMPTY_W-1:0] in_empty,
    input logic [        SEGS-1:0] in_error,
    input logic [ SEGS*PORT_W-1:0] in_port,
    input logic [       BUS_W-1:0] in_data,

    // MAIN OUTPUT
    output logic [        SEGS-1:0] out_valid,
    output logic [        SEGS-1:0] out_start,
    output logic [        SEGS-1:0] out_end,
    output logic [SEGS*EMPTY_W-1:0] out_empty,
    output logic [        SEGS-1:0] out_error,
    output logic [ SEGS*PORT_W-1:0] out_port,
    output logic [       BUS_W-1:0] out_data,
    output logic [   SEGS*NH_W-1:0] out_nh,
    output logic [  SEGS*TTL_W-1:0] out_ttl,
    output logic [        SEGS-1:0] out_ttl_valid,
    input  logic                    out_ready,

    // PUNT OUTPUT
    output logic [        SEGS-1:0] punt_valid,
    output logic [        SEGS-1:0] punt_start,
    output logic [        SEGS-1:0] punt_end,
    output logic [SEGS*EMPTY_W-1:0] punt_empty,
    output logic [        SEGS-1:0] punt_error,
    output logic [ SEGS*PORT_W-1:0] punt_port,
    output logic [       BUS_W-1:0] punt_data,
    output logic [SEGS*CAUSE_W-1:0] punt_cause,
    input  logic                    punt_ready,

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
  cal_seg_bus_if out_bus ();
  cal_seg_bus_if punt_lanes ();
  cal_seg_bus_if punt_bus ();
  cal_dbuf_wr_if dbuf_wr ();
  cal_dbuf_rd_if dbuf_rd ();
  cal_desc_if descriptors ();
  cal_lookup_if lookup0 ();
  cal_lookup_if lookup1 ();
  cal_result_if result ();
  cal_ilm_wr_if ilm_wr0 ();
  cal_ilm_wr_if ilm_wr1 ();
  cal_epoch_if epoch ();
  cal_cmd_if commands ();
  cal_cfg_if cfg ();
  cal_event_if events ();
  cal_stat_if stat ();
  cal_axil_if axi ();

  // FLAT PORTS TO INTERFACES
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      in_bus.seg[s].valid = in_valid[s];
      in_bus.seg[s].start = in_start[s];
      in_bus.seg[s].eop   = in_end[s];
      in_bus.seg[s].empty = in_empty[s*EMPTY_W+:EMPTY_W];
      in_bus.seg[s].error = in_error[s];
      in_bus.seg[s].port  = in_port[s*PORT_W+:PORT_W];
      in_bus.seg[s].data  = in_data[s*SEG_W+:SEG_W];
      in_bus.meta[s]      = '0;
    end
    in_bus.ready = 1'b1;
  end

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      out_valid[s]                   = out_bus.seg[s].valid;
      out_start[s]                   = out_bus.seg[s].start;
      out_end[s]                     = out_bus.seg[s].eop;
      out_empty[s*EMPTY_W+:EMPTY_W]  = out_bus.seg[s].empty;
      out_error[s]                   = out_bus.seg[s].error;
      out_port[s*PORT_W+:PORT_W]     = out_bus.seg[s].port;
      out_data[s*SEG_W+:SEG_W]       = out_bus.seg[s].data;
      out_nh[s*NH_W+:NH_W]           = out_bus.meta[s].nh;
      out_ttl[s*TTL_W+:TTL_W]        = out_bus.meta[s].ttl;
      out_ttl_valid[s]               = out_bus.meta[s].ttl_valid;

      punt_valid[s]                  = punt_bus.seg[s].valid;
      punt_start[s]                  = punt_bus.seg[s].start;
      punt_end[s]                    = punt_bus.seg[s].eop;
      punt_empty[s*EMPTY_W+:EMPTY_W] = punt_bus.seg[s].empty;
      punt_error[s]                  = punt_bus.seg[s].error;
      punt_port[s*PORT_W+:PORT_W]    = punt_bus.seg[s].port;
      punt_data[s*SEG_W+:SEG_W]      = punt_bus.seg[s].data;
      punt_cause[s*CAUSE_W+:CAUSE_W] = punt_bus.meta[s].cause;
    end
    out_bus.ready = out_ready;
    punt_bus.ready = punt_ready;
    punt_lanes.ready = 1'b1;
  end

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
  cal_ingress u_ingress (
      .clk    (clk),
      .rst    (rst),
      .in_bus (in_bus.mon),
      .cfg    (cfg.user),
      .dbuf_wr(dbuf_wr.src),
      .desc   (descriptors.src),
      .epoch  (epoch.ing),
      .events (events.ing)
  );

  cal_dbuf u_dbuf (
      .clk(clk),
      .rst(rst),
      .wr (dbuf_wr.snk),
      .rd (dbuf_rd.src)
  );

  cal_lookup_sched #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_sched (
      .clk    (clk),
      .rst    (rst),
      .desc   (descriptors.snk),
      .lookup0(lookup0.pipe),
      .lookup1(lookup1.pipe),
      .result (result.src),
      .epoch  (epoch.sched)
  );

  cal_ilm_replica #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_ilm0 (
      .clk   (clk),
      .rst   (rst),
      .lookup(lookup0.ram),
      .wr    (ilm_wr0.ram)
  );

  cal_ilm_replica #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_ilm1 (
      .clk   (clk),
      .rst   (rst),
      .lookup(lookup1.ram),
      .wr    (ilm_wr1.ram)
  );

  cal_update_engine #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_engine (
      .clk  (clk),
      .rst  (rst),
      .cmd  (commands.eng),
      .wr0  (ilm_wr0.eng),
      .wr1  (ilm_wr1.eng),
      .epoch(epoch.eng)
  );

  cal_editor u_editor (
      .clk       (clk),
      .rst       (rst),
      .dbuf_rd   (dbuf_rd.snk),
      .result    (result.snk),
      .cfg       (cfg.user),
      .out_bus   (out_bus.src),
      .punt_lanes(punt_lanes.src),
      .events    (events.edt)
  );

  cal_exception u_exception (
      .clk       (clk),
      .rst       (rst),
      .punt_lanes(punt_lanes.mon),
      .punt_bus  (punt_bus.src),
      .events    (events.exc),
      .stat      (stat.exc)
  );

  cal_regs #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_regs (
      .clk     (clk),
      .rst     (rst),
      .axi     (axi.slv),
      .cfg     (cfg.regs),
      .cmd     (commands.regs),
      .stat    (stat.regs),
      .seq_next(epoch.seq_next),
      .irq     (irq)
  );

endmodule
