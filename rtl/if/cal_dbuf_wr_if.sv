// Ingress writes into the data buffer, one beat a cycle.
interface cal_dbuf_wr_if;
  import cal_pkg::*;

  logic                         valid;
  cal_dseg_t [        SEGS-1:0] seg;
  logic      [DBUF_LEVEL_W-1:0] free;  // beats free, registered, this cycle's pop not counted

  modport src(output valid, output seg, input free);
  modport snk(input valid, input seg, output free);
  modport mon(input valid, input seg, input free);
endinterface
