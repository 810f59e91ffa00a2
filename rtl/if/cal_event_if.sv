// Frame and contract events into the exception unit.
interface cal_event_if;
  import cal_pkg::*;

  // editor, in frame order, up to three frame ends a cycle
  cal_event_t [   EVENTS-1:0] ev;

  // ingress, per cycle
  logic       [REFUSED_W-1:0] refused_contract;  // starts refused whole
  logic       [REFUSED_W-1:0] refused_overflow;  // starts refused at admission
  logic       [   RUNS_W-1:0] contract_events;  // discard runs outside a frame

  // ingress, earliest cause of the cycle in segment order
  logic                       input_valid;
  cal_cause_e                 input_cause;
  logic       [    SEQ_W-1:0] input_place;  // number the next frame admitted after the cause takes

  modport edt(output ev);
  modport ing(
      output refused_contract,
      output refused_overflow,
      output contract_events,
      output input_valid,
      output input_cause,
      output input_place
  );
  modport exc(
      input ev,
      input refused_contract,
      input refused_overflow,
      input contract_events,
      input input_valid,
      input input_cause,
      input input_place
  );
endinterface
