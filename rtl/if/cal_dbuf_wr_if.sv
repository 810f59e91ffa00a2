// Ingress writes into the data buffer, one beat a cycle.
interface cal_dbuf_wr_if;
  import cal_pkg::*;

  logic                       valid;
  cal_dseg_t [SEGS-1:0]       seg;
  logic [DBUF_LEVEL_W-1:0]    free;    // beats free, counted after this cycle's read

  modport src(output valid, output seg, input free);
  modport snk(input valid, input seg, output free);
  modport mon(input valid, input seg, input free);
endinterface
