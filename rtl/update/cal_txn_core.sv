// Transaction core of an update engine: command FIFO, sequencer, commit, passes, log and shadow.
module cal_txn_core
  import cal_pkg::*;
#(
    parameter type CMD_T = cal_cmd_t,
    parameter type SLOT_T = cal_slot_t,
    parameter int unsigned ENTRIES = ILM_ENTRIES_MAX,
    parameter int unsigned DEPTH = CMD_FIFO_DEPTH,
    parameter int unsigned ERR_W = ERR_FLAGS_W,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst,

    // COMMANDS
    input  logic                   push,
    input  CMD_T                   push_cmd,
    input  logic                   refused,
    output logic                   full,
    output logic [CMD_LEVEL_W-1:0] level,

    // DECODE BY THE BLOCK
    output CMD_T                current,
    output logic                decode,
    input  logic                is_nop,
    input  logic                is_stage,
    input  logic                is_commit,
    input  logic                is_abort,
    input  logic                is_local,
    input  logic  [  ERR_W-1:0] stage_errors,
    input  logic  [INDEX_W-1:0] stage_index,
    input  SLOT_T               stage_slot,
    input  logic                stage_hold,     // block holds back stage operations
    output logic                stage_done,
    output logic                stage_refused,
    output logic                clear_open,

    // BLOCK COMMANDS
    output logic             local_valid,
    input  logic             local_done,
    input  logic [ERR_W-1:0] local_errors,
    input  logic             local_poison,

    // EPOCH
    input  logic                          flip_block,
    input  logic [LABEL_W-1:0]            flip_base,
    output logic                          tag,
    output logic [LABEL_W-1:0]            epoch_base,
    input  logic [  SEQ_W-1:0]            seq_next,
    input  logic [  PIPES-1:0][SEQ_W-1:0] rd_next,

    // STATUS
    output logic           [TXN_COUNT_W-1:0] open_count,
    output logic                             open_poisoned,
    output logic           [      ERR_W-1:0] err_set,
    output logic           [   TXN_ID_W-1:0] open_id,
    output logic           [   TXN_ID_W-1:0] last_id,
    output logic           [      SEQ_W-1:0] last_boundary,
    output cal_txn_state_e                   last_state,
    output logic           [    LABEL_W-1:0] base,

    // REPLICA WRITES
    output logic                           wr_valid,
    output logic           [ILM_IDX_W-1:0] wr_index,
    output logic                           wr_ctrl_we,
    output cal_ctrl_word_t                 wr_ctrl,
    output logic                           wr_slot_we,
    output logic                           wr_slot_num,
    output SLOT_T                          wr_slot,
    input  logic                           wr_ready,
    input  logic                           wr_idle,
    input  logic                           sweeping,        // any sweep of the block
    output logic                           shadow_sweeping
);

  localparam int unsigned ENTRY_W = $clog2(TXN_MAX_ENTRIES);

  // COMMAND FIFO
  logic head_valid;
  CMD_T head_cmd;
  logic head_poison;
  logic poison_open;
  logic pop;

  cal_update_cmd_fifo #(
      .DEPTH(DEPTH),
      .CMD_T(CMD_T)
  ) u_fifo (
      .clk        (clk),
      .rst        (rst),
      .push       (push),
      .push_cmd   (push_cmd),
      .refused    (refused),
      .full       (full),
      .level      (level),
      .head_valid (head_valid),
      .head_cmd   (head_cmd),
      .head_poison(head_poison),
      .pop        (pop),
      .poison_open(poison_open)
  );

  // SEQUENCER
  logic stage_open;
  logic retired;
  logic rmw_idle;
  logic stage_valid;
  logic stage_at_limit;
  logic stage_ready;
  logic stage_logged;
  logic log_write;
  logic log_write_sel;
  logic [ENTRY_W-1:0] log_write_entry;
  logic [ILM_IDX_W-1:0] log_write_index;
  logic flip;
  logic abort_start;
  logic abort_done;
  logic abort_end;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checkers
  logic commit_wait;
  // verilator lint_on UNUSEDSIGNAL
  logic pass_draining;
  logic abort_pass;

  cal_update_seq #(
      .CMD_T  (CMD_T),
      .ENTRIES(ENTRIES),
      .ERR_W  (ERR_W)
  ) u_seq (
      .clk           (clk),
      .rst           (rst),
      .head_valid    (head_valid),
      .head_cmd      (head_cmd),
      .head_poison   (head_poison),
      .poison_open   (poison_open),
      .push_refused  (refused),
      .pop           (pop),
      .sweeping      (sweeping),
      .stage_open    (stage_open && !pass_draining && !stage_hold),
      .retired       (retired),
      .rmw_idle      (rmw_idle),
      .wr_idle       (wr_idle),
      .current       (current),
      .decode        (decode),
      .is_nop        (is_nop),
      .is_stage      (is_stage),
      .is_commit     (is_commit),
      .is_abort      (is_abort),
      .is_local      (is_local),
      .stage_errors  (stage_errors),
      .stage_index   (stage_index),
      .local_valid   (local_valid),
      .local_done    (local_done),
      .local_errors  (local_errors),
      .local_poison  (local_poison),
      .stage_valid   (stage_valid),
      .stage_at_limit(stage_at_limit),
      .stage_ready   (stage_ready),
      .stage_done    (stage_done),
      .stage_logged  (stage_logged),
      .stage_refused (stage_refused),
      .log_write     (log_write),
      .log_sel       (log_write_sel),
      .log_entry     (log_write_entry),
      .log_index     (log_write_index),
      .flip          (flip),
      .abort_start   (abort_start),
      .abort_done    (abort_done),
      .abort_end     (abort_end),
      .commit_wait   (commit_wait),
      .clear_open    (clear_open),
      .open_count    (open_count),
      .open_poisoned (open_poisoned),
      .err_set       (err_set)
  );

  // COMMIT AND BOUNDARY
  logic retire_start;
  logic retire_log;
  logic [TXN_COUNT_W-1:0] retire_count;
  logic pass_done;

  cal_update_commit u_commit (
      .clk          (clk),
      .rst          (rst),
      .flip         (flip),
      .flip_block   (flip_block),
      .flip_base    (flip_base),
      .flip_log     (log_write_sel),
      .flip_count   (open_count),
      .abort_end    (abort_end),
      .tag          (tag),
      .epoch_base   (epoch_base),
      .seq_next     (seq_next),
      .rd_next      (rd_next),
      .retire_start (retire_start),
      .retire_log   (retire_log),
      .retire_count (retire_count),
      .retire_done  (pass_done && !abort_pass),
      .stage_open   (stage_open),
      .retired      (retired),
      .open_id      (open_id),
      .last_id      (last_id),
      .last_boundary(last_boundary),
      .last_state   (last_state),
      .base         (base)
  );

  // RETIRE AND ABORT PASS
  logic log_read;
  logic log_read_sel;
  logic [ENTRY_W-1:0] log_read_entry;
  logic [ILM_IDX_W-1:0] log_read_index;
  logic pass_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Logged indices are below ENTRIES, so the upper bits stay zero
  logic [ILM_IDX_W-1:0] pass_index;
  // verilator lint_on UNUSEDSIGNAL
  logic pass_ready;
  logic pass_op_done;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checkers
  logic pass_busy;
  // verilator lint_on UNUSEDSIGNAL

  // Aborts start only with no commit waiting for its retire pass, so the two
  // pass requests never meet.
  cal_update_pass u_pass (
      .clk        (clk),
      .rst        (rst),
      .start      (retire_start || abort_start),
      .start_abort(abort_start),
      .start_log  (abort_start ? log_write_sel : retire_log),
      .start_count(abort_start ? open_count : retire_count),
      .log_read   (log_read),
      .log_sel    (log_read_sel),
      .log_entry  (log_read_entry),
      .log_index  (log_read_index),
      .op_valid   (pass_valid),
      .op_abort   (abort_pass),
      .op_index   (pass_index),
      .op_ready   (pass_ready),
      .op_done    (pass_op_done),
      .wr_idle    (wr_idle),
      .busy       (pass_busy),
      .draining   (pass_draining),
      .done       (pass_done)
  );

  assign abort_done = pass_done && abort_pass;

  cal_update_log u_log (
      .clk        (clk),
      .write      (log_write),
      .write_log  (log_write_sel),
      .write_entry(log_write_entry),
      .write_index(log_write_index),
      .read       (log_read),
      .read_log   (log_read_sel),
      .read_entry (log_read_entry),
      .read_index (log_read_index)
  );

  // SHADOW
  cal_update_rmw #(
      .ENTRIES(ENTRIES),
      .SLOT_T (SLOT_T)
  ) u_rmw (
      .clk           (clk),
      .rst           (rst),
      .committed_tag (tag),
      .stage_valid   (stage_valid),
      .stage_index   (stage_index),
      .stage_slot    (stage_slot),
      .stage_at_limit(stage_at_limit),
      .stage_ready   (stage_ready),
      .stage_done    (stage_done),
      .stage_logged  (stage_logged),
      .stage_refused (stage_refused),
      .pass_valid    (pass_valid),
      .pass_abort    (abort_pass),
      .pass_index    (pass_index[INDEX_W-1:0]),
      .pass_ready    (pass_ready),
      .pass_done     (pass_op_done),
      .wr_valid      (wr_valid),
      .wr_index      (wr_index),
      .wr_ctrl_we    (wr_ctrl_we),
      .wr_ctrl       (wr_ctrl),
      .wr_slot_we    (wr_slot_we),
      .wr_slot_num   (wr_slot_num),
      .wr_slot       (wr_slot),
      .wr_ready      (wr_ready),
      .wr_idle       (wr_idle),
      .sweeping      (shadow_sweeping),
      .idle          (rmw_idle)
  );

endmodule
