// Update engine: command FIFO, staging, commit boundary, retire and abort passes.
module cal_update_engine
  import cal_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = ILM_ENTRIES_MAX
) (
    input logic             clk,
    input logic             rst,
          cal_cmd_if.eng    cmd,
          cal_ilm_wr_if.eng wr0,
          cal_ilm_wr_if.eng wr1,
          cal_epoch_if.eng  epoch
);

  localparam int unsigned INDEX_W = $clog2(ILM_ENTRIES);
  localparam int unsigned ENTRY_W = $clog2(TXN_MAX_ENTRIES);

  // COMMAND FIFO
  logic head_valid;
  cal_cmd_t head_cmd;
  logic head_poison;
  logic poison_open;
  logic pop;

  cal_update_cmd_fifo u_fifo (
      .clk        (clk),
      .rst        (rst),
      .push       (cmd.push),
      .push_cmd   (cmd.cmd),
      .refused    (cmd.refused),
      .full       (cmd.full),
      .level      (cmd.level),
      .head_valid (head_valid),
      .head_cmd   (head_cmd),
      .head_poison(head_poison),
      .pop        (pop),
      .poison_open(poison_open)
  );

  // SEQUENCER
  logic sweeping;
  logic stage_open;
  logic retired;
  logic rmw_idle;
  logic wr_ready;
  logic wr_idle;
  logic stage_valid;
  logic [INDEX_W-1:0] stage_index;
  cal_slot_t stage_slot;
  logic stage_at_limit;
  logic stage_ready;
  logic stage_done;
  logic stage_logged;
  logic stage_refused;
  logic log_write;
  logic log_write_sel;
  logic [ENTRY_W-1:0] log_write_entry;
  logic [ILM_IDX_W-1:0] log_write_index;
  logic flip;
  logic flip_block;
  logic [LABEL_W-1:0] flip_base;
  logic abort_start;
  logic abort_done;
  logic abort_end;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic commit_wait;
  // verilator lint_on UNUSEDSIGNAL
  logic pass_draining;
  logic abort_pass;
  logic [LABEL_W-1:0] epoch_base;

  assign wr_ready = wr0.ready && wr1.ready;
  assign wr_idle  = wr0.idle && wr1.idle;

  cal_update_seq #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_seq (
      .clk           (clk),
      .rst           (rst),
      .head_valid    (head_valid),
      .head_cmd      (head_cmd),
      .head_poison   (head_poison),
      .poison_open   (poison_open),
      .push_refused  (cmd.refused),
      .pop           (pop),
      .sweeping      (sweeping),
      .epoch_base    (epoch_base),
      .stage_open    (stage_open && !pass_draining),
      .retired       (retired),
      .rmw_idle      (rmw_idle),
      .wr_idle       (wr_idle),
      .stage_valid   (stage_valid),
      .stage_index   (stage_index),
      .stage_slot    (stage_slot),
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
      .flip_block    (flip_block),
      .flip_base     (flip_base),
      .abort_start   (abort_start),
      .abort_done    (abort_done),
      .abort_end     (abort_end),
      .commit_wait   (commit_wait),
      .open_count    (cmd.open_count),
      .open_poisoned (cmd.open_poisoned),
      .open_block    (cmd.open_block),
      .err_set       (cmd.err_set)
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
      .flip_count   (cmd.open_count),
      .abort_end    (abort_end),
      .tag          (epoch.tag),
      .epoch_base   (epoch_base),
      .seq_next     (epoch.seq_next),
      .rd_next      (epoch.rd_next),
      .retire_start (retire_start),
      .retire_log   (retire_log),
      .retire_count (retire_count),
      .retire_done  (pass_done && !abort_pass),
      .stage_open   (stage_open),
      .retired      (retired),
      .open_id      (cmd.open_id),
      .last_id      (cmd.last_id),
      .last_boundary(cmd.last_boundary),
      .last_state   (cmd.last_state),
      .base         (cmd.base)
  );

  assign epoch.base = epoch_base;

  // RETIRE AND ABORT PASS
  logic log_read;
  logic log_read_sel;
  logic [ENTRY_W-1:0] log_read_entry;
  logic [ILM_IDX_W-1:0] log_read_index;
  logic pass_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Logged indices are below ILM_ENTRIES, so the upper bits stay zero
  logic [ILM_IDX_W-1:0] pass_index;
  // verilator lint_on UNUSEDSIGNAL
  logic pass_ready;
  logic pass_op_done;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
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
      .start_count(abort_start ? cmd.open_count : retire_count),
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

  // SHADOW AND REPLICA WRITES
  logic wr_valid;
  cal_ilm_wr_t wr_data;

  cal_update_rmw #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_rmw (
      .clk           (clk),
      .rst           (rst),
      .committed_tag (epoch.tag),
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
      .wr_data       (wr_data),
      .wr_ready      (wr_ready),
      .wr_idle       (wr_idle),
      .sweeping      (sweeping),
      .idle          (rmw_idle)
  );

  // Both replicas take every write in the same cycle.
  assign wr0.valid = wr_valid;
  assign wr1.valid = wr_valid;
  assign wr0.wr = wr_data;
  assign wr1.wr = wr_data;
  assign wr0.sweep = sweeping;
  assign wr1.sweep = sweeping;
  assign cmd.sweep_busy = sweeping;

endmodule
