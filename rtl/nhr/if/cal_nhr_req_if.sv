// Lookup requests from the hash to the scheduler, oldest in lane 0.
interface cal_nhr_req_if;
  import cal_nhr_pkg::*;

  logic     [1:0] valid;  // lane 1 only with lane 0
  nhr_req_t [1:0] req;

  // One port per line, which the formatter would pack
  // verilog_format: off
  modport src(
      output valid,
      output req
  );
  modport snk(
      input valid,
      input req
  );
  modport mon(
      input valid,
      input req
  );
  // verilog_format: on
endinterface
