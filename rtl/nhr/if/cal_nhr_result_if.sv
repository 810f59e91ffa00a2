// The next two results in number order, from the merge to the output.
interface cal_nhr_result_if;
  import cal_nhr_pkg::*;

  logic        [1:0] valid;  // lane 1 only with lane 0
  nhr_result_t [1:0] result;  // lane 0 is the oldest
  logic        [1:0] pop;  // lane 1 only with lane 0

  // One port per line, which the formatter would pack
  // verilog_format: off
  modport src(
      output valid,
      output result,
      input pop
  );
  modport snk(
      input valid,
      input result,
      output pop
  );
  modport mon(
      input valid,
      input result,
      input pop
  );
  // verilog_format: on
endinterface
