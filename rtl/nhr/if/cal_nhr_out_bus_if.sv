// Resolver output beat with beat-level ready and per-start resolution.
interface cal_nhr_out_bus_if;
  import cal_pkg::*;
  import cal_nhr_pkg::*;

  cal_seg_t  [SEGS-1:0] seg;
  nhr_meta_t [SEGS-1:0] meta;
  logic                 ready;

  // One port per line, which the formatter would pack
  // verilog_format: off
  modport src(
      output seg,
      output meta,
      input ready
  );
  modport snk(
      input seg,
      input meta,
      output ready
  );
  modport mon(
      input seg,
      input meta,
      input ready
  );
  // verilog_format: on
endinterface
