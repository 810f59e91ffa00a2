// Command decode, staging checks and the open transaction.
module cal_update_seq
  import cal_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = ILM_ENTRIES_MAX,
    localparam int unsigned INDEX_W = $clog2(ILM_ENTRIES),
    localparam int unsigned ENTRY_W = $clog2(TXN_MAX_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // COMMAND FIFO HEAD
    input  logic     head_valid,
    input  cal_cmd_t head_cmd,
    input  logic     head_poison,
    input  logic     poison_open,
    input  logic     push_refused,
    output logic     pop,

    // ENGINE STATE
    input logic               sweeping,
    input logic [LABEL_W-1:0] epoch_base,
    input logic               stage_open,
    input logic               retired,
    input logic               rmw_idle,
    input logic               wr_idle,

    // STAGE OPERATION
    output logic                    stage_valid,
    output logic      [INDEX_W-1:0] stage_index,
    output cal_slot_t               stage_slot,
    output logic                    stage_at_limit,
    input  logic                    stage_ready,
    input  logic                    stage_done,
    input  logic                    stage_logged,
    input  logic                    stage_refused,

    // LOG WRITE
    output logic                 log_write,
    output logic                 log_sel,
    output logic [  ENTRY_W-1:0] log_entry,
    output logic [ILM_IDX_W-1:0] log_index,

    // COMMIT AND ABORT
    output logic               flip,
    output logic               flip_block,
    output logic [LABEL_W-1:0] flip_base,
    output logic               abort_start,
    input  logic               abort_done,
    output logic               abort_end,
    output logic               commit_wait,

    // STATUS
    output logic [TXN_COUNT_W-1:0] open_count,
    output logic                   open_poisoned,
    output logic                   open_block,
    output logic [ERR_FLAGS_W-1:0] err_set
);

  localparam logic [TXN_COUNT_W-1:0] LIMIT = TXN_COUNT_W'(TXN_MAX_ENTRIES);
  localparam logic [LABEL_W-1:0] FIRST_LABEL = LABEL_W'(RESERVED_LABELS);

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
  // verilator lint_off UNUSEDSIGNAL
  // The reserved bits of a command are ignored
  cal_cmd_t current;
  // verilator lint_on UNUSEDSIGNAL
  logic [LABEL_W-1:0] open_base;
  logic [LABEL_W-1:0] newest_base;
  logic [LABEL_W:0] difference;
  logic reserved;
  logic out_of_block;
  logic [ERR_FLAGS_W-1:0] err_next;
  logic poison_now;
  logic clear_open;
  logic commit_ready;

  // LABEL CONVERSION
  // The head command is copied first and the subtraction registered before
  // the checks, to keep the FIFO read mux and the adder in separate cycles.
  always_ff @(posedge clk) begin
    if (state == S_IDLE) begin
      current <= head_cmd;
    end
  end

  always_ff @(posedge clk) begin
    newest_base <= open_block ? open_base : epoch_base;
  end

  assign difference = {1'b0, current.label} - {1'b0, newest_base};

  always_ff @(posedge clk) begin
    if (state == S_DECODE) begin
      reserved     <= (current.label < FIRST_LABEL);
      out_of_block <= difference[LABEL_W] || (difference[LABEL_W-1:INDEX_W] != '0);
      stage_index  <= difference[INDEX_W-1:0];
    end
  end

  always_comb begin
    stage_slot.op          = current.op;
    stage_slot.swap_label  = current.swap_label;
    stage_slot.push_label1 = current.push_label1;
    stage_slot.push_label2 = current.push_label2;
    stage_slot.nh          = current.nh;
    stage_slot.ttl_pipe    = current.ttl_pipe;
    stage_slot.tc_set      = current.tc_set;
    stage_slot.tc          = current.tc;
  end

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
        case (current.opcode)
          CMD_NOP: begin
            pop = 1'b1;
          end
          CMD_BLOCK: begin
            pop = 1'b1;
            if (open_poisoned) begin
              err_next[ERR_REFUSED_POISONED] = 1'b1;
            end else if (open_count != '0) begin
              err_next[ERR_BLOCK_AFTER_STAGE] = 1'b1;
              poison_now = 1'b1;
            end
          end
          CMD_STAGE: begin
            if (open_poisoned) begin
              pop = 1'b1;
              err_next[ERR_REFUSED_POISONED] = 1'b1;
            end else if (reserved) begin
              pop = 1'b1;
              err_next[ERR_STAGE_RESERVED] = 1'b1;
              poison_now = 1'b1;
            end else if (out_of_block) begin
              pop = 1'b1;
              err_next[ERR_STAGE_OUT_OF_BLOCK] = 1'b1;
              poison_now = 1'b1;
            end else begin
              stage_valid = stage_open;
            end
          end
          CMD_COMMIT, CMD_ABORT: begin
          end
          default: begin
            pop = 1'b1;
            err_next[ERR_BAD_OPCODE] = 1'b1;
          end
        endcase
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
  assign flip_block  = open_block;
  assign flip_base   = open_base;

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
          end else if (current.opcode == CMD_ABORT || (current.opcode == CMD_COMMIT && open_poisoned)) begin
            state <= S_ABORT_WAIT;
          end else if (current.opcode == CMD_COMMIT) begin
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
      open_block    <= 1'b0;
      open_base     <= '0;
      log_sel       <= 1'b0;
    end else begin
      if (clear_open) begin
        open_count <= '0;
        open_block <= 1'b0;
      end else if (log_write) begin
        open_count <= open_count + 1'b1;
      end
      if (flip) begin
        log_sel <= !log_sel;
      end
      if (state == S_CHECK && current.opcode == CMD_BLOCK && !open_poisoned && open_count == '0) begin
        open_block <= 1'b1;
        open_base  <= current.label;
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
