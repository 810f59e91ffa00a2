// Frame ends, contract events and input causes into the counters and STICKY.
interface cal_nhr_event_if;
  import cal_pkg::SEQ_W;
  import cal_pkg::REFUSED_W;
  import cal_pkg::RUNS_W;
  import cal_nhr_pkg::*;

  // output, in frame order, up to three frame ends a cycle
  nhr_end_t [ NHR_ENDS-1:0] ends;

  // ingress, per cycle
  logic     [REFUSED_W-1:0] refused_contract;  // starts refused whole, never numbered
  logic     [   RUNS_W-1:0] contract_events;  // discard runs outside a frame

  // ingress, earliest refusal or run of the cycle in segment order
  logic                     input_valid;
  logic     [    SEQ_W-1:0] input_place;  // count of starts taken before it

  // One port per line, which the formatter would pack
  // verilog_format: off
  modport out(output ends);
  modport ing(
      output refused_contract,
      output contract_events,
      output input_valid,
      output input_place
  );
  modport cnt(
      input ends,
      input refused_contract,
      input contract_events,
      input input_valid,
      input input_place
  );
  // verilog_format: on
endinterface
