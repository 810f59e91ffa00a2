// Bound checker for the update engine's internal state: sequencer, read-modify-write, logs and passes.
module cal_update_state_chk
  import cal_pkg::*;
  import cal_update_states_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = ILM_ENTRIES_MAX,
    localparam int unsigned INDEX_W = $clog2(ILM_ENTRIES),
    localparam int unsigned ENTRY_W = $clog2(TXN_MAX_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // COMMAND FIFO HEAD AND SEQUENCER
    input logic                       head_valid,
    input cal_cmd_t                   head_cmd,
    input logic     [            2:0] seq_state,
    input cal_cmd_t                   current,
    input logic                       open_poisoned,
    input logic     [    LABEL_W-1:0] newest_base,
    input logic                       open_block,
    input logic     [    LABEL_W-1:0] open_base,
    input logic                       reserved,
    input logic                       out_of_block,
    input logic     [    INDEX_W-1:0] stage_index,
    input logic                       commit_ready,
    input logic                       log_sel,
    input logic     [TXN_COUNT_W-1:0] open_count,
    input logic                       flip,
    input logic                       abort_end,

    // COMMIT
    input logic                   tag,
    input logic [    LABEL_W-1:0] epoch_base,
    input logic [            1:0] commit_state,
    input logic                   retire_log,
    input logic [TXN_COUNT_W-1:0] retire_count,
    input logic                   retire_done,

    // READ-MODIFY-WRITE
    input logic           [        2:0] rmw_state,
    input logic           [        1:0] rmw_op,
    input logic           [INDEX_W-1:0] rmw_index,
    input logic                         rmw_at_limit,
    input cal_ctrl_word_t               shadow_rdata,

    // LOGS AND PASS
    input logic                   log_write,
    input logic                   log_write_sel,
    input logic [    ENTRY_W-1:0] log_write_entry,
    input logic [  ILM_IDX_W-1:0] log_write_index,
    input logic [  ILM_IDX_W-1:0] log_read_index,
    input logic [            2:0] pass_state,
    input logic                   pass_abort,
    input logic                   pass_log,
    input logic [TXN_COUNT_W-1:0] pass_count,
    input logic [TXN_COUNT_W-1:0] pass_issued,

    // REPLICA WRITES
    input logic        wr_valid,
    input cal_ilm_wr_t wr,
    input logic        sweeping
);

  localparam int unsigned NIBBLE_W = $clog2(CTRL_PER_WORD);
  localparam int unsigned CTRL_WORDS = ILM_ENTRIES / CTRL_PER_WORD;
  localparam logic [TXN_COUNT_W-1:0] LIMIT = TXN_COUNT_W'(TXN_MAX_ENTRIES);

  logic rmw_busy;
  logic open_tag;

  assign rmw_busy = (rmw_state == RMW_MODIFY) || (rmw_state == RMW_WRITE);
  assign open_tag = !tag;

  // IMAGE AND LOGS
  // Control words as the replicas hold them after every write handed over, entries pending with
  // each tag, and both transaction logs with the place each entry was last logged at.
  cal_ctrl_word_t image[CTRL_WORDS];
  logic [TXN_COUNT_W:0] pending[2];
  logic [ILM_IDX_W-1:0] logged[2][TXN_MAX_ENTRIES];
  logic [ENTRY_W-1:0] position[2][ILM_ENTRIES];
  logic [INDEX_W-1:0] written;
  logic written_valid;

  // The image is rebuilt within the edge, so it uses blocking assignments.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    cal_ctrl_word_t old_word;
    if (rst) begin
      pending[0] = '0;
      pending[1] = '0;
      written_valid <= 1'b0;
    end else begin
      written_valid <= 1'b0;
      if (wr_valid && wr.ctrl_we) begin
        old_word = image[wr.index[INDEX_W-1:NIBBLE_W]];
        for (int n = 0; n < CTRL_PER_WORD; n++) begin
          if (!sweeping && old_word[n].pend) begin
            pending[old_word[n].tag] = pending[old_word[n].tag] - 1'b1;
          end
          if (wr.ctrl[n].pend) begin
            pending[wr.ctrl[n].tag] = pending[wr.ctrl[n].tag] + 1'b1;
          end
        end
        image[wr.index[INDEX_W-1:NIBBLE_W]] = wr.ctrl;
        written <= wr.index[INDEX_W-1:0];
        written_valid <= !sweeping;
      end
      if (log_write) begin
        logged[log_write_sel][log_write_entry] = log_write_index;
        position[log_write_sel][log_write_index[INDEX_W-1:0]] = log_write_entry;
      end
    end
  end
  // verilator lint_on BLKSEQ

  cal_ctrl_t written_ctrl;
  logic [ENTRY_W-1:0] written_position;

  assign written_ctrl = image[written[INDEX_W-1:NIBBLE_W]][written[NIBBLE_W-1:0]];
  assign written_position = position[log_sel][written];

  // SEQUENCER
  // The label checks of a STAGE are registered a cycle after the base they use, which holds until
  // the command leaves.
  logic [LABEL_W-1:0] newest;
  logic [  LABEL_W:0] difference;

  assign newest = open_block ? open_base : epoch_base;
  assign difference = {1'b0, current.label} - {1'b0, newest};

  newest_held :
  assert property (@(posedge clk) disable iff (rst)
      seq_state inside {SEQ_DECODE, SEQ_CHECK, SEQ_STAGE} |-> newest_base == newest)
  else $error("base for the label check changed under a command");

  checks_held :
  assert property (@(posedge clk) disable iff (rst) seq_state inside {SEQ_CHECK, SEQ_STAGE} |->
      reserved == (current.label < LABEL_W'(RESERVED_LABELS)) &&
      out_of_block == (difference[LABEL_W] || (difference[LABEL_W-1:INDEX_W] != '0)) &&
      stage_index == difference[INDEX_W-1:0])
  else $error("label checks do not match the command under decode");

  current_is_head :
  assert property (@(posedge clk) disable iff (rst)
      seq_state != SEQ_SWEEP && seq_state != SEQ_IDLE |-> head_valid && current == head_cmd)
  else $error("command under decode is not the FIFO head");

  stage_with_rmw :
  assert property (@(posedge clk) disable iff (rst)
      (seq_state == SEQ_STAGE) == (rmw_busy && rmw_op == RMW_OP_STAGE))
  else $error("sequencer and read-modify-write disagree on a stage");

  stage_held :
  assert property (@(posedge clk) disable iff (rst) seq_state == SEQ_STAGE |->
      current.opcode == CMD_STAGE && !open_poisoned && rmw_index == stage_index &&
      rmw_at_limit == (open_count == LIMIT))
  else $error("stage in flight does not match its command");

  commit_held :
  assert property (@(posedge clk) disable iff (rst)
      seq_state == SEQ_COMMIT |-> current.opcode == CMD_COMMIT && !open_poisoned)
  else $error("commit wait without a COMMIT of a clean transaction");

  abort_held :
  assert property (@(posedge clk) disable iff (rst)
      seq_state == SEQ_ABORT_WAIT || seq_state == SEQ_ABORT |->
      current.opcode == CMD_ABORT || (current.opcode == CMD_COMMIT && open_poisoned))
  else $error("abort without an ABORT or a poisoned COMMIT");

  commit_ready_quiet :
  assert property (@(posedge clk) disable iff (rst) commit_ready |->
      seq_state == SEQ_COMMIT && rmw_state == RMW_IDLE && commit_state == COMMIT_IDLE &&
      pass_state == PASS_IDLE)
  else $error("commit ready while the engine is busy");

  log_follows_tag :
  assert property (@(posedge clk) disable iff (rst) log_sel == tag)
  else $error("open log does not follow the committed tag");

  // COMMIT AND PASSES
  retire_other_log :
  assert property (@(posedge clk) disable iff (rst)
      commit_state != COMMIT_IDLE |-> retire_log == !log_sel)
  else $error("transaction being retired shares the open log");

  commit_quiet :
  assert property (@(posedge clk) disable iff (rst)
      commit_state == COMMIT_LATCH || commit_state == COMMIT_WAIT |->
      rmw_state == RMW_IDLE && pass_state == PASS_IDLE)
  else $error("engine busy before the boundary passed");

  retire_pass :
  assert property (@(posedge clk) disable iff (rst) commit_state == COMMIT_RETIRE |->
      pass_state != PASS_IDLE && !pass_abort && pass_log == retire_log &&
      pass_count == retire_count)
  else $error("retire state without its pass");

  abort_pass :
  assert property (@(posedge clk) disable iff (rst) seq_state == SEQ_ABORT |->
      pass_state != PASS_IDLE && pass_abort && pass_log == log_sel && pass_count == open_count &&
      commit_state == COMMIT_IDLE)
  else $error("abort state without its pass");

  pass_owner :
  assert property (@(posedge clk) disable iff (rst) pass_state != PASS_IDLE |->
      (pass_abort ? (seq_state == SEQ_ABORT) : (commit_state == COMMIT_RETIRE)) &&
      pass_issued <= pass_count)
  else $error("pass runs without its owner");

  pass_fetch :
  assert property (@(posedge clk) disable iff (rst)
      pass_state == PASS_FETCH |-> pass_issued == '0 && pass_count != '0)
  else $error("pass fetch past the start");

  pass_request :
  assert property (@(posedge clk) disable iff (rst) pass_state == PASS_REQUEST |->
      pass_issued < pass_count && log_read_index == logged[pass_log][pass_issued[ENTRY_W-1:0]])
  else $error("pass requests an entry other than the next one of its log");

  pass_with_rmw :
  assert property (@(posedge clk) disable iff (rst)
      (pass_state == PASS_WAIT) == (rmw_busy && rmw_op != RMW_OP_STAGE))
  else $error("pass and read-modify-write disagree on a pass operation");

  pass_wait :
  assert property (@(posedge clk) disable iff (rst) pass_state == PASS_WAIT |->
      pass_issued != '0 && rmw_op == (pass_abort ? RMW_OP_ABORT : RMW_OP_RETIRE) &&
      ILM_IDX_W'(rmw_index) == logged[pass_log][ENTRY_W'(pass_issued - 1'b1)])
  else $error("pass operation on an entry other than the one it read");

  pass_finished :
  assert property (@(posedge clk) disable iff (rst)
      pass_state == PASS_DRAIN || pass_state == PASS_DONE |-> pass_issued == pass_count)
  else $error("pass drains before it issued every entry");

  rmw_before_commit :
  assert property (@(posedge clk) disable iff (rst) rmw_busy |-> !commit_ready)
  else $error("commit ready while a read-modify-write runs");

  // SHADOW AGAINST THE IMAGE
  shadow_read :
  assert property (@(posedge clk) disable iff (rst)
      !sweeping && rmw_busy |-> shadow_rdata == image[rmw_index[INDEX_W-1:NIBBLE_W]])
  else $error("shadow control word differs from the replica image");

  // ENTRIES PENDING AGAINST THE LOGS
  // The open log holds every entry pending with the open tag. No entry is pending with the
  // committed tag once its retire pass has run, so none is left when the tag flips again.
  open_count_pending :
  assert property (@(posedge clk) disable iff (rst)
      !sweeping && seq_state != SEQ_ABORT |-> pending[open_tag] == (TXN_COUNT_W + 1)'(open_count))
  else $error("open count %0d differs from %0d entries pending", open_count, pending[open_tag]);

  flip_retired :
  assert property (@(posedge clk) disable iff (rst) flip |-> pending[tag] == '0)
  else $error("tag flips with entries still pending in the committed transaction");

  abort_cleared :
  assert property (@(posedge clk) disable iff (rst) abort_end |-> pending[open_tag] == '0)
  else $error("abort ends with entries still pending");

  retire_cleared :
  assert property (@(posedge clk) disable iff (rst) retire_done |-> pending[tag] == '0)
  else $error("retire ends with entries still pending");

  open_logged :
  assert property (@(posedge clk) disable iff (rst)
      written_valid && written_ctrl.pend && written_ctrl.tag == open_tag |->
      TXN_COUNT_W'(written_position) < open_count &&
      logged[log_sel][written_position] == ILM_IDX_W'(written))
  else $error("entry pending in the open transaction is missing from its log");

endmodule
