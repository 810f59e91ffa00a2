// Command pushes from the registers into the resolver's update engine, and status back.
interface cal_nhr_cmd_if;
  import cal_pkg::SEQ_W;
  import cal_pkg::CMD_LEVEL_W;
  import cal_pkg::TXN_ID_W;
  import cal_pkg::TXN_COUNT_W;
  import cal_pkg::cal_txn_state_e;
  import cal_nhr_pkg::*;

  // push side
  logic                       push;
  nhr_cmd_t                   cmd;
  logic                       refused;  // a push was refused, poison after the tail
  logic [CMD_LEVEL_W-1:0]     level;
  logic                       full;

  // status
  logic [TXN_ID_W-1:0]        open_id;
  logic [TXN_COUNT_W-1:0]     open_count;
  logic                       open_poisoned;
  logic [TXN_ID_W-1:0]        last_id;
  logic [SEQ_W-1:0]           last_boundary;
  cal_txn_state_e             last_state;
  logic                       sweep_busy;
  logic [NHR_ERR_FLAGS_W-1:0] err_set;  // pulses, sticky in the registers

  modport regs(
      output push,
      output cmd,
      output refused,
      input level,
      input full,
      input open_id,
      input open_count,
      input open_poisoned,
      input last_id,
      input last_boundary,
      input last_state,
      input sweep_busy,
      input err_set
  );
  modport eng(
      input push,
      input cmd,
      input refused,
      output level,
      output full,
      output open_id,
      output open_count,
      output open_poisoned,
      output last_id,
      output last_boundary,
      output last_state,
      output sweep_busy,
      output err_set
  );
endinterface
