// Frame and contract events into the exception unit.
interface cal_event_if;
  import cal_pkg::*;

  // editor, in frame order, up to three frame ends a cycle
  cal_event_t [2:0] ev;

  // ingress, per cycle
  logic [2:0] refused_contract;  // starts refused whole
  logic [2:0] refused_overflow;  // starts refused at admission
  logic [1:0] contract_events;  // discard runs outside a frame

  modport edt(output ev);
  modport ing(output refused_contract, output refused_overflow, output contract_events);
  modport exc(input ev, input refused_contract, input refused_overflow, input contract_events);
endinterface
