// Update engine: the transaction core with the label decode and the two replica write ports.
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

  // TRANSACTION CORE
  logic sweeping;
  logic wr_ready;
  logic wr_idle;
  logic [INDEX_W-1:0] stage_index;
  cal_slot_t stage_slot;
  logic clear_open;
  logic [LABEL_W-1:0] epoch_base;
  // verilator lint_off UNUSEDSIGNAL
  // The engine's level counts the command FIFO alone
  logic stage_done;
  logic stage_refused;
  // verilator lint_on UNUSEDSIGNAL

  cal_cmd_t current;
  logic decode;
  logic is_nop;
  logic is_stage;
  logic is_commit;
  logic is_abort;
  logic is_local;
  logic [ERR_FLAGS_W-1:0] stage_errors;
  logic local_valid;
  logic local_done;
  logic [ERR_FLAGS_W-1:0] local_errors;
  logic local_poison;
  logic open_block;
  logic [LABEL_W-1:0] open_base;

  logic wr_valid;
  cal_ilm_wr_t wr_data;

  assign wr_ready = wr0.ready && wr1.ready;
  assign wr_idle  = wr0.idle && wr1.idle;

  cal_txn_core #(
      .CMD_T  (cal_cmd_t),
      .SLOT_T (cal_slot_t),
      .ENTRIES(ILM_ENTRIES)
  ) u_core (
      .clk            (clk),
      .rst            (rst),
      .push           (cmd.push),
      .push_cmd       (cmd.cmd),
      .refused        (cmd.refused),
      .full           (cmd.full),
      .level          (cmd.level),
      .current        (current),
      .decode         (decode),
      .is_nop         (is_nop),
      .is_stage       (is_stage),
      .is_commit      (is_commit),
      .is_abort       (is_abort),
      .is_local       (is_local),
      .stage_errors   (stage_errors),
      .stage_index    (stage_index),
      .stage_slot     (stage_slot),
      .stage_hold     (1'b0),
      .stage_done     (stage_done),
      .stage_refused  (stage_refused),
      .clear_open     (clear_open),
      .local_valid    (local_valid),
      .local_done     (local_done),
      .local_errors   (local_errors),
      .local_poison   (local_poison),
      .flip_block     (open_block),
      .flip_base      (open_base),
      .tag            (epoch.tag),
      .epoch_base     (epoch_base),
      .seq_next       (epoch.seq_next),
      .rd_next        (epoch.rd_next),
      .open_count     (cmd.open_count),
      .open_poisoned  (cmd.open_poisoned),
      .err_set        (cmd.err_set),
      .open_id        (cmd.open_id),
      .last_id        (cmd.last_id),
      .last_boundary  (cmd.last_boundary),
      .last_state     (cmd.last_state),
      .base           (cmd.base),
      .wr_valid       (wr_valid),
      .wr_index       (wr_data.index),
      .wr_ctrl_we     (wr_data.ctrl_we),
      .wr_ctrl        (wr_data.ctrl),
      .wr_slot_we     (wr_data.slot_we),
      .wr_slot_num    (wr_data.slot_num),
      .wr_slot        (wr_data.slot),
      .wr_ready       (wr_ready),
      .wr_idle        (wr_idle),
      .sweeping       (sweeping),
      .shadow_sweeping(sweeping)
  );

  // LABELS AND BLOCK
  cal_update_decode #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_decode (
      .clk          (clk),
      .rst          (rst),
      .current      (current),
      .decode       (decode),
      .open_poisoned(cmd.open_poisoned),
      .open_count   (cmd.open_count),
      .clear_open   (clear_open),
      .is_nop       (is_nop),
      .is_stage     (is_stage),
      .is_commit    (is_commit),
      .is_abort     (is_abort),
      .is_local     (is_local),
      .stage_errors (stage_errors),
      .stage_index  (stage_index),
      .stage_slot   (stage_slot),
      .local_valid  (local_valid),
      .local_done   (local_done),
      .local_errors (local_errors),
      .local_poison (local_poison),
      .epoch_base   (epoch_base),
      .open_block   (open_block),
      .open_base    (open_base)
  );

  assign cmd.open_block = open_block;
  assign epoch.base = epoch_base;

  // REPLICA WRITES
  // Both replicas take every write in the same cycle.
  assign wr0.valid = wr_valid;
  assign wr1.valid = wr_valid;
  assign wr0.wr = wr_data;
  assign wr1.wr = wr_data;
  assign wr0.sweep = sweeping;
  assign wr1.sweep = sweeping;
  assign cmd.sweep_busy = sweeping;

endmodule
