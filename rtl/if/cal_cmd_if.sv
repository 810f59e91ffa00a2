// Command pushes from the registers into the update engine, and transaction status back.
interface cal_cmd_if;
  import cal_pkg::*;

  // push side
  logic                             push;
  cal_cmd_t                         cmd;
  logic                             refused;  // a push was refused, poison after the tail
  logic           [CMD_LEVEL_W-1:0] level;
  logic                             full;

  // status
  logic           [   TXN_ID_W-1:0] open_id;
  logic           [TXN_COUNT_W-1:0] open_count;
  logic                             open_poisoned;
  logic                             open_block;
  logic           [   TXN_ID_W-1:0] last_id;
  logic           [      SEQ_W-1:0] last_boundary;
  cal_txn_state_e                   last_state;
  logic           [    LABEL_W-1:0] base;
  logic                             sweep_busy;
  logic           [ERR_FLAGS_W-1:0] err_set;  // pulses, sticky in the registers

  modport regs(
      output push,
      output cmd,
      output refused,
      input level,
      input full,
      input open_id,
      input open_count,
      input open_poisoned,
      input open_block,
      input last_id,
      input last_boundary,
      input last_state,
      input base,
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
      output open_block,
      output last_id,
      output last_boundary,
      output last_state,
      output base,
      output sweep_busy,
      output err_set
  );
endinterface
