// State encodings of the update engine's private state machines, for checkers and proofs.
package cal_update_states_pkg;

  // These mirror the encodings of the enums declared inside the engine's modules, which the
  // invariants read directly. They must follow any change of those encodings.

  // SEQUENCER
  localparam logic [2:0] SEQ_SWEEP = 3'd0;
  localparam logic [2:0] SEQ_IDLE = 3'd1;
  localparam logic [2:0] SEQ_DECODE = 3'd2;
  localparam logic [2:0] SEQ_CHECK = 3'd3;
  localparam logic [2:0] SEQ_STAGE = 3'd4;
  localparam logic [2:0] SEQ_COMMIT = 3'd5;
  localparam logic [2:0] SEQ_ABORT_WAIT = 3'd6;
  localparam logic [2:0] SEQ_ABORT = 3'd7;

  // READ-MODIFY-WRITE
  localparam logic [2:0] RMW_SWEEP = 3'd0;
  localparam logic [2:0] RMW_DRAIN = 3'd1;
  localparam logic [2:0] RMW_IDLE = 3'd2;
  localparam logic [2:0] RMW_MODIFY = 3'd3;
  localparam logic [2:0] RMW_WRITE = 3'd4;
  localparam logic [1:0] RMW_OP_STAGE = 2'd0;
  localparam logic [1:0] RMW_OP_RETIRE = 2'd1;
  localparam logic [1:0] RMW_OP_ABORT = 2'd2;

  // PASSES
  localparam logic [2:0] PASS_IDLE = 3'd0;
  localparam logic [2:0] PASS_FETCH = 3'd1;
  localparam logic [2:0] PASS_REQUEST = 3'd2;
  localparam logic [2:0] PASS_WAIT = 3'd3;
  localparam logic [2:0] PASS_DRAIN = 3'd4;
  localparam logic [2:0] PASS_DONE = 3'd5;

  // COMMIT
  localparam logic [1:0] COMMIT_IDLE = 2'd0;
  localparam logic [1:0] COMMIT_LATCH = 2'd1;
  localparam logic [1:0] COMMIT_WAIT = 2'd2;
  localparam logic [1:0] COMMIT_RETIRE = 2'd3;

endpackage
