// Update engine writes into one resolver replica's write queue.
interface cal_nhr_wr_if;
  import cal_pkg::*;
  import cal_nhr_pkg::*;

  logic    valid;
  nhr_wr_t wr;
  logic    ready;  // the queue has a free place
  logic    idle;  // queue empty and every accepted write landed
  logic    sweep;  // clear sweep running, lookups miss without a read

  // One port per line, which the formatter would pack
  // verilog_format: off
  modport eng(
      output valid,
      output wr,
      output sweep,
      input ready,
      input idle
  );
  modport ram(
      input valid,
      input wr,
      input sweep,
      output ready,
      output idle
  );
  modport mon(
      input valid,
      input wr,
      input sweep,
      input ready,
      input idle
  );
  // verilog_format: on
endinterface
