// AXI4-Lite slave port, 32-bit data and a 4 KB space.
interface cal_axil_if;
  import cal_pkg::*;

  logic                  awvalid;
  logic                  awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_PROT_W-1:0] awprot;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  bvalid;
  logic                  bready;
  logic [AXI_RESP_W-1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_PROT_W-1:0] arprot;
  logic                  rvalid;
  logic                  rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [AXI_RESP_W-1:0] rresp;

  modport mst(
      output awvalid,
      input awready,
      output awaddr,
      output awprot,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      input bvalid,
      output bready,
      input bresp,
      output arvalid,
      input arready,
      output araddr,
      output arprot,
      input rvalid,
      output rready,
      input rdata,
      input rresp
  );
  modport slv(
      input awvalid,
      output awready,
      input awaddr,
      input awprot,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      output bvalid,
      input bready,
      output bresp,
      input arvalid,
      output arready,
      input araddr,
      input arprot,
      output rvalid,
      input rready,
      output rdata,
      output rresp
  );
endinterface
