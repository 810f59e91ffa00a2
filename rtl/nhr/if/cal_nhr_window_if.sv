// Completed header windows from the ingress to the hash, oldest in lane 0.
interface cal_nhr_window_if;
  import cal_nhr_pkg::*;

  logic        [1:0] valid;  // lane 1 only with lane 0
  nhr_window_t [1:0] window;

  // One port per line, which the formatter would pack
  // verilog_format: off
  modport src(
      output valid,
      output window
  );
  modport snk(
      input valid,
      input window
  );
  modport mon(
      input valid,
      input window
  );
  // verilog_format: on
endinterface
