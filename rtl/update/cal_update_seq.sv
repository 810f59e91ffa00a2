// Transaction sequencer: command order, the open transaction, commit and abort.
module cal_update_seq
  import cal_pkg::*;
#(
    parameter type CMD_T = cal_cmd_t,
    parameter int unsigned ENTRIES = ILM_ENTRIES_MAX,
    parameter int unsigned ERR_W = ERR_FLAGS_W,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned ENTRY_W = $clog2(TXN_MAX_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // COMMAND FIFO HEAD
    input  logic head_valid,
    input  CMD_T head_cmd,
    input  logic head_poison,
    input  logic poison_open,
    input  logic push_refused,
    output logic pop,

    // ENGINE STATE
    input logic sweeping,
    input logic stage_open,
    input logic retired,
    input logic rmw_idle,
    input logic wr_idle,

    // DECODE BY THE BLOCK
    output CMD_T               current,
    output logic               decode,        // checks of current register this cycle
    input  logic               is_nop,
    input  logic               is_stage,
    input  logic               is_commit,
    input  logic               is_abort,
    input  logic               is_local,      // handled by the block itself
    input  logic [  ERR_W-1:0] stage_errors,  // refusal flags of the block's checks
    input  logic [INDEX_W-1:0] stage_index,

    // BLOCK COMMANDS
    output logic             local_valid,
    input  logic             local_done,
    input  logic [ERR_W-1:0] local_errors,
    input  logic             local_poison,

    // STAGE OPERATION
    output logic stage_valid,
    output logic stage_at_limit,
    input  logic stage_ready,
    input  logic stage_done,
    input  logic stage_logged,
    input  logic stage_refused,

    // LOG WRITE
    output logic                 log_write,
    output logic                 log_sel,
    output logic [  ENTRY_W-1:0] log_entry,
    output logic [ILM_IDX_W-1:0] log_index,

    // COMMIT AND ABORT
    output logic flip,
    output logic abort_start,
    input  logic abort_done,
    output logic abort_end,
    output logic commit_wait,
    output logic clear_open,

    // STATUS
    output logic [TXN_COUNT_W-1:0] open_count,
    output logic                   open_poisoned,
    output logic [      ERR_W-1:0] err_set
);

  localparam logic [TXN_COUNT_W-1:0] LIMIT = TXN_COUNT_W'(TXN_MAX_ENTRIES);

  typedef enum logic [2:0] {
    S_SWEEP,
    S_IDLE,
    S_DECODE,
    S_CHECK,
    S_STAGE,
    S_COMMIT,
    S_ABORT_WAIT,
    S_ABORT
  } seq_state_e;

  seq_state_e state;
  logic [ERR_W-1:0] err_next;
  logic poison_now;
  logic commit_ready;

  // HEAD COPY
  // The head command is copied first and checked a cycle later, to keep the
  // FIFO read mux and the block's checks in separate cycles.
  always_ff @(posedge clk) begin
    if (state == S_IDLE) begin
      current <= head_cmd;
    end
  end

  assign decode = (state == S_DECODE);
  assign local_valid = (state == S_CHECK) && is_local;
  assign stage_at_limit = (open_count == LIMIT);

  // DECISIONS
  always_comb begin
    pop                     = 1'b0;
    stage_valid             = 1'b0;
    flip                    = 1'b0;
    abort_start             = 1'b0;
    abort_end               = 1'b0;
    poison_now              = 1'b0;
    clear_open              = 1'b0;
    err_next                = '0;
    err_next[ERR_PUSH_FULL] = push_refused;
    unique case (state)
      S_CHECK: begin
        if (is_nop) begin
          pop = 1'b1;
        end else if (is_local) begin
          if (local_done) begin
            pop        = 1'b1;
            err_next   = err_next | local_errors;
            poison_now = local_poison;
          end
        end else if (is_stage) begin
          if (open_poisoned) begin
            pop = 1'b1;
            err_next[ERR_REFUSED_POISONED] = 1'b1;
          end else if (stage_errors != '0) begin
            pop        = 1'b1;
            err_next   = err_next | stage_errors;
            poison_now = 1'b1;
          end else begin
            stage_valid = stage_open;
          end
        end else if (!is_commit && !is_abort) begin
          pop = 1'b1;
          err_next[ERR_BAD_OPCODE] = 1'b1;
        end
      end
      S_STAGE: begin
        if (stage_done) begin
          pop = 1'b1;
          if (stage_refused) begin
            err_next[ERR_STAGE_LIMIT] = 1'b1;
            poison_now = 1'b1;
          end
        end
      end
      S_COMMIT: begin
        if (commit_ready) begin
          flip       = 1'b1;
          pop        = 1'b1;
          clear_open = 1'b1;
        end
      end
      S_ABORT_WAIT: begin
        abort_start = retired && rmw_idle;
      end
      S_ABORT: begin
        if (abort_done) begin
          abort_end  = 1'b1;
          pop        = 1'b1;
          clear_open = 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  assign commit_wait = (state == S_COMMIT);

  // LOG WRITE
  assign log_write   = (state == S_STAGE) && stage_done && stage_logged;
  assign log_entry   = open_count[ENTRY_W-1:0];
  assign log_index   = ILM_IDX_W'(stage_index);

  // STATE
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= S_SWEEP;
    end else begin
      unique case (state)
        S_SWEEP: begin
          if (!sweeping) begin
            state <= S_IDLE;
          end
        end
        S_IDLE: begin
          if (head_valid) begin
            state <= S_DECODE;
          end
        end
        S_DECODE: begin
          state <= S_CHECK;
        end
        S_CHECK: begin
          if (pop) begin
            state <= S_IDLE;
          end else if (stage_valid && stage_ready) begin
            state <= S_STAGE;
          end else if (is_abort || (is_commit && open_poisoned)) begin
            state <= S_ABORT_WAIT;
          end else if (is_commit) begin
            state <= S_COMMIT;
          end
        end
        S_STAGE, S_COMMIT, S_ABORT: begin
          if (pop) begin
            state <= S_IDLE;
          end
        end
        S_ABORT_WAIT: begin
          if (abort_start) begin
            state <= S_ABORT;
          end
        end
      endcase
    end
  end

  // OPEN TRANSACTION
  // A poison flag on the popped command applies after the command itself, so
  // a COMMIT or ABORT carrying it poisons the transaction that follows.
  always_ff @(posedge clk) begin
    if (rst) begin
      open_count    <= '0;
      open_poisoned <= 1'b0;
      log_sel       <= 1'b0;
    end else begin
      if (clear_open) begin
        open_count <= '0;
      end else if (log_write) begin
        open_count <= open_count + 1'b1;
      end
      if (flip) begin
        log_sel <= !log_sel;
      end
      if ((pop && head_poison) || poison_open || poison_now) begin
        open_poisoned <= 1'b1;
      end else if (clear_open) begin
        open_poisoned <= 1'b0;
      end
    end
  end

  // COMMIT READY
  // Nothing can issue a write while a COMMIT waits at the head, so the
  // condition holds once met and is registered to keep the idle inputs off
  // the tag and identifier registers.
  always_ff @(posedge clk) begin
    if (rst) begin
      commit_ready <= 1'b0;
    end else begin
      commit_ready <= (state == S_COMMIT) && !commit_ready && retired && rmw_idle && wr_idle;
    end
  end

  // ERRORS
  always_ff @(posedge clk) begin
    if (rst) begin
      err_set <= '0;
    end else begin
      err_set <= err_next;
    end
  end

endmodule
