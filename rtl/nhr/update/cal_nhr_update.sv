// Resolver update engine: NH transactions on the engine's core, plain writes, protection commands.
module cal_nhr_update
  import cal_pkg::*;
  import cal_nhr_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 16384,
    parameter int unsigned BUCKETS = 16384,
    parameter int unsigned PATHS = 4096
) (
    input logic               clk,
    input logic               rst,
          cal_nhr_cmd_if.eng  cmd,
          cal_nhr_wr_if.eng   wr0,
          cal_nhr_wr_if.eng   wr1,
          cal_epoch_if.eng    epoch,
          cal_nhr_prot_if.eng prot
);

  localparam int unsigned INDEX_W = $clog2(NH_ENTRIES);
  // Commands that left the FIFO with writes not yet known to have landed
  localparam logic [CMD_LEVEL_W-1:0] IN_FLIGHT_MAX = CMD_LEVEL_W'((1 << CMD_LEVEL_W) - 1 -
                                                                  CMD_FIFO_DEPTH);

  // TRANSACTION CORE
  logic [CMD_LEVEL_W-1:0] fifo_level;
  logic sweeping;
  logic rmw_sweeping;
  logic port_sweeping;
  logic wr_ready;
  logic wr_idle;
  logic [INDEX_W-1:0] stage_index;
  nhr_slot_t stage_slot;
  logic stage_done;
  logic stage_refused;
  // verilator lint_off UNUSEDSIGNAL
  // The resolver keeps no transaction state of its own outside the sequencer
  logic clear_open;
  // verilator lint_on UNUSEDSIGNAL
  logic hold;

  nhr_cmd_t current;
  logic decode;
  logic is_nop;
  logic is_stage;
  logic is_commit;
  logic is_abort;
  logic is_local;
  logic [NHR_ERR_FLAGS_W-1:0] stage_errors;
  logic local_valid;
  logic local_done;
  logic [NHR_ERR_FLAGS_W-1:0] local_errors;
  logic local_wrote;
  logic write_refused;
  // verilator lint_off UNUSEDSIGNAL
  // The resolver has no block base
  logic [LABEL_W-1:0] epoch_base;
  logic [LABEL_W-1:0] committed_base;
  // verilator lint_on UNUSEDSIGNAL

  logic nh_valid;
  logic [ILM_IDX_W-1:0] nh_index;
  logic nh_ctrl_we;
  cal_ctrl_word_t nh_ctrl;
  logic nh_slot_we;
  logic nh_slot_num;
  nhr_slot_t nh_slot;

  assign wr_ready = wr0.ready && wr1.ready;
  assign wr_idle  = wr0.idle && wr1.idle;
  assign sweeping = rmw_sweeping || port_sweeping;

  cal_txn_core #(
      .CMD_T  (nhr_cmd_t),
      .SLOT_T (nhr_slot_t),
      .ENTRIES(NH_ENTRIES),
      .ERR_W  (NHR_ERR_FLAGS_W)
  ) u_core (
      .clk            (clk),
      .rst            (rst),
      .push           (cmd.push),
      .push_cmd       (cmd.cmd),
      .refused        (cmd.refused),
      .full           (cmd.full),
      .level          (fifo_level),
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
      .stage_hold     (hold),
      .stage_done     (stage_done),
      .stage_refused  (stage_refused),
      .clear_open     (clear_open),
      .local_valid    (local_valid),
      .local_done     (local_done),
      .local_errors   (local_errors),
      .local_poison   (1'b0),
      .flip_block     (1'b0),
      .flip_base      ('0),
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
      .base           (committed_base),
      .wr_valid       (nh_valid),
      .wr_index       (nh_index),
      .wr_ctrl_we     (nh_ctrl_we),
      .wr_ctrl        (nh_ctrl),
      .wr_slot_we     (nh_slot_we),
      .wr_slot_num    (nh_slot_num),
      .wr_slot        (nh_slot),
      .wr_ready       (wr_ready),
      .wr_idle        (wr_idle),
      .sweeping       (sweeping),
      .shadow_sweeping(rmw_sweeping)
  );

  assign epoch.base = '0;

  // DECODE
  cal_nhr_update_decode #(
      .NH_ENTRIES(NH_ENTRIES),
      .BUCKETS   (BUCKETS),
      .PATHS     (PATHS)
  ) u_decode (
      .clk          (clk),
      .rst          (rst),
      .current      (current),
      .decode       (decode),
      .is_nop       (is_nop),
      .is_stage     (is_stage),
      .is_commit    (is_commit),
      .is_abort     (is_abort),
      .is_local     (is_local),
      .stage_errors (stage_errors),
      .stage_index  (stage_index),
      .stage_slot   (stage_slot),
      .write_refused(write_refused)
  );

  // PLAIN WRITES AND PROTECTION
  logic plain_valid;
  nhr_wr_t plain_data;
  logic plain_ready;

  cal_nhr_update_plain u_plain (
      .clk          (clk),
      .rst          (rst),
      .current      (current),
      .local_valid  (local_valid),
      .write_refused(write_refused),
      .hold         (hold),
      .local_done   (local_done),
      .local_errors (local_errors),
      .local_wrote  (local_wrote),
      .wr_valid     (plain_valid),
      .wr_data      (plain_data),
      .wr_ready     (plain_ready),
      .wr_idle      (wr_idle),
      .prot_valid   (prot.cmd_valid),
      .prot_up      (prot.cmd_up),
      .prot_group   (prot.cmd_group),
      .prot_refused (prot.cmd_refused)
  );

  // SWEEP AND REPLICA WRITES
  // Both replicas take every write in the same cycle.
  logic wr_valid;
  nhr_wr_t wr_data;

  cal_nhr_update_port #(
      .NH_ENTRIES(NH_ENTRIES),
      .BUCKETS   (BUCKETS),
      .PATHS     (PATHS)
  ) u_port (
      .clk        (clk),
      .rst        (rst),
      .nh_valid   (nh_valid),
      .nh_index   (nh_index),
      .nh_ctrl_we (nh_ctrl_we),
      .nh_ctrl    (nh_ctrl),
      .nh_slot_we (nh_slot_we),
      .nh_slot_num(nh_slot_num),
      .nh_slot    (nh_slot),
      .plain_valid(plain_valid),
      .plain_data (plain_data),
      .plain_ready(plain_ready),
      .wr_ready   (wr_ready),
      .wr_idle    (wr_idle),
      .wr_valid   (wr_valid),
      .wr_data    (wr_data),
      .sweeping   (port_sweeping)
  );

  assign wr0.valid = wr_valid;
  assign wr1.valid = wr_valid;
  assign wr0.wr = wr_data;
  assign wr1.wr = wr_data;
  assign wr0.sweep = sweeping;
  assign wr1.sweep = sweeping;
  assign cmd.sweep_busy = sweeping;

  // LEVEL
  // A write command counts until both replicas have been seen idle after it,
  // because the queues report landing only as a whole.
  logic wrote;
  logic [CMD_LEVEL_W-1:0] in_flight;

  assign wrote = (stage_done && !stage_refused) || (local_done && local_wrote);
  assign hold  = (in_flight == IN_FLIGHT_MAX);

  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight <= '0;
    end else begin
      in_flight <= (wr_idle ? '0 : in_flight) + CMD_LEVEL_W'(wrote);
    end
  end

  assign cmd.level = fifo_level + in_flight;

endmodule
