// Show-ahead read side of the data buffer.
interface cal_dbuf_rd_if;
  import cal_pkg::*;

  logic                 valid;
  cal_dseg_t [SEGS-1:0] seg;
  logic                 pop;

  modport src(output valid, output seg, input pop);
  modport snk(input valid, input seg, output pop);
  modport mon(input valid, input seg, input pop);
endinterface
