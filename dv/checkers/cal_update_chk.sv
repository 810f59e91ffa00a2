// Bound checker for the update engine: tags, commit order, replica pushes and the command FIFO.
module cal_update_chk
  import cal_pkg::*;
(
    input logic clk,
    input logic rst,

    // COMMAND FIFO
    input logic                       push,
    input cal_cmd_t                   push_cmd,
    input logic                       refused,
    input logic                       full,
    input logic     [CMD_LEVEL_W-1:0] level,
    input logic                       pop,
    input cal_cmd_t                   head_cmd,
    input logic                       head_poison,
    input logic                       poison_open,

    // TRANSACTIONS
    input logic                   tag,
    input logic                   open_tag,
    input logic [    LABEL_W-1:0] epoch_base,
    input logic                   flip,
    input logic                   retired,
    input logic                   stage_open,
    input logic                   stage_accept,
    input logic                   retire_start,
    input logic                   abort_start,
    input logic                   pass_busy,
    input logic                   rmw_idle,
    input logic                   log_write,
    input logic [TXN_COUNT_W-1:0] open_count,
    input logic                   commit_waiting,
    input logic [      SEQ_W-1:0] seq_next,
    input logic [      SEQ_W-1:0] last_boundary,
    input logic                   sweeping,

    // SHADOW ARBITRATION AND LOGS
    input logic stage_valid,
    input logic stage_ready,
    input logic pass_valid,
    input logic pass_ready,
    input logic log_write_sel,
    input logic log_read,
    input logic log_read_sel,
    input logic abort_pass,

    // REPLICA WRITES
    input logic        wr0_valid,
    input logic        wr1_valid,
    input cal_ilm_wr_t wr0_data,
    input cal_ilm_wr_t wr1_data,
    input logic        wr0_ready,
    input logic        wr1_ready,
    input logic        wr_idle,
    input logic        wr0_sweep,
    input logic        wr1_sweep
);

  localparam logic [CMD_LEVEL_W-1:0] FIFO_DEPTH = CMD_LEVEL_W'(CMD_FIFO_DEPTH);
  localparam logic [TXN_COUNT_W-1:0] LIMIT = TXN_COUNT_W'(TXN_MAX_ENTRIES);
  localparam int unsigned COMMIT_CYCLES = 64;

  // COMMAND FIFO
  no_push_when_full :
  assert property (@(posedge clk) disable iff (rst) push |-> !full)
  else $error("command pushed into a full FIFO");

  push_or_refusal :
  assert property (@(posedge clk) disable iff (rst) !(push && refused))
  else $error("one push both taken and refused");

  level_in_range :
  assert property (@(posedge clk) disable iff (rst) level <= FIFO_DEPTH)
  else $error("command FIFO level %0d over depth", level);

  full_at_depth :
  assert property (@(posedge clk) disable iff (rst) full == (level == FIFO_DEPTH))
  else $error("full flag does not match the level");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (rst) pop |-> level != '0)
  else $error("command popped from an empty FIFO");

  commands_wait_for_sweep :
  assert property (@(posedge clk) disable iff (rst) sweeping |-> !pop)
  else $error("command taken during the clear sweep");

  // COMMAND ORDER AND REFUSALS
  // Commands leave in push order. The transaction after a command is poisoned when a push was
  // refused while that command was the newest in the FIFO, and a refusal with none queued poisons
  // the open transaction at once.
  typedef struct packed {
    cal_cmd_t cmd;
    logic     marked;
  } queued_t;

  queued_t queued[$];
  logic order_ok;
  logic poison_ok;
  logic direct_ok;

  // The model edits its queue in order within the edge, so it uses blocking assignments.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    queued_t front;
    logic leaves_now;

    order_ok  <= 1'b1;
    poison_ok <= 1'b1;
    leaves_now = pop && (queued.size() == 1);
    direct_ok <= (poison_open == (refused && ((queued.size() == 0) || leaves_now)));
    if (rst) begin
      queued.delete();
    end else begin
      if (refused && (queued.size() != 0)) begin
        queued[$].marked = 1'b1;
      end
      if (pop && (queued.size() != 0)) begin
        front = queued.pop_front();
        order_ok  <= (head_cmd === front.cmd);
        poison_ok <= ((head_poison || poison_open) == front.marked);
      end
      if (push) begin
        queued.push_back('{cmd: push_cmd, marked: 1'b0});
      end
    end
  end
  // verilator lint_on BLKSEQ

  commands_in_order :
  assert property (@(posedge clk) disable iff (rst) order_ok)
  else $error("command left the FIFO out of push order");

  refusal_poisons_after_newest :
  assert property (@(posedge clk) disable iff (rst) poison_ok)
  else $error("poison after a command does not follow the pushes refused while it was newest");

  refusal_poisons_open :
  assert property (@(posedge clk) disable iff (rst) direct_ok)
  else $error("refusal with no command queued did not poison the open transaction alone");

  // TAGS AND BASE
  open_tag_complement :
  assert property (@(posedge clk) disable iff (rst) open_tag == !tag)
  else $error("open tag equals the committed tag");

  tag_flips_at_commit :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && $changed(tag) |-> $past(flip))
  else $error("committed tag changed without a commit");

  base_moves_at_commit :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && $changed(
      epoch_base
  ) |-> $past(
      flip
  ))
  else $error("block base changed without a commit");

  boundary_after_flip :
  assert property (@(posedge clk) disable iff (rst) flip |=> ##1 last_boundary == $past(seq_next))
  else $error("boundary not latched the cycle after the tag flip");

  // COMMIT AND STAGE ORDER
  commit_after_retire :
  assert property (@(posedge clk) disable iff (rst) flip |-> retired && rmw_idle && wr_idle && !pass_busy)
  else $error("commit before the last transaction retired and its writes landed");

  stage_after_boundary :
  assert property (@(posedge clk) disable iff (rst) stage_accept |-> stage_open)
  else $error("stage before the boundary of the last commit passed");

  abort_after_retire :
  assert property (@(posedge clk) disable iff (rst) abort_start |-> retired && !pass_busy)
  else $error("abort started while a retire pass is due");

  one_pass :
  assert property (@(posedge clk) disable iff (rst) (retire_start || abort_start) |-> !pass_busy)
  else $error("pass started while another runs");

  // SHADOW ARBITRATION
  grant_to_requester :
  assert property (@(posedge clk) disable iff (rst)
      (!stage_ready || stage_valid) && (!pass_ready || pass_valid))
  else $error("shadow port granted without a request");

  one_grant :
  assert property (@(posedge clk) disable iff (rst) !(stage_ready && pass_ready))
  else $error("stage and pass granted the shadow together");

  pass_request_held :
  assert property (@(posedge clk) disable iff (rst) pass_valid && !pass_ready |=> pass_valid)
  else $error("pass request dropped before it was granted");

  // A retire pass reads the committed log while staging writes the open one
  retire_reads_committed_log :
  assert property (@(posedge clk) disable iff (rst)
      log_read && !abort_pass |-> log_read_sel != log_write_sel)
  else $error("retire pass read the open log");

  logs_apart :
  assert property (@(posedge clk) disable iff (rst)
      log_write && log_read |-> log_write_sel != log_read_sel)
  else $error("a log read and written in the same cycle");

  log_within_limit :
  assert property (@(posedge clk) disable iff (rst) open_count <= LIMIT)
  else $error("open transaction holds %0d entries", open_count);

  no_log_past_limit :
  assert property (@(posedge clk) disable iff (rst) log_write |-> open_count < LIMIT)
  else $error("entry logged past the transaction limit");

  commit_within_bound :
  assert property (@(posedge clk) disable iff (rst)
      commit_waiting && retired && !pass_busy |-> ##[0:COMMIT_CYCLES-2] flip)
  else $error("commit not effective within %0d cycles", COMMIT_CYCLES);

  // REPLICA WRITES
  pushes_together :
  assert property (@(posedge clk) disable iff (rst) wr0_valid == wr1_valid)
  else $error("write pushed to one replica only");

  same_write :
  assert property (@(posedge clk) disable iff (rst) wr0_valid |-> wr0_data === wr1_data)
  else $error("replicas pushed different writes");

  push_when_ready :
  assert property (@(posedge clk) disable iff (rst) wr0_valid |-> wr0_ready && wr1_ready)
  else $error("write pushed while a queue is full");

  sweep_flags_match :
  assert property (@(posedge clk) disable iff (rst) wr0_sweep == sweeping && wr1_sweep == sweeping)
  else $error("sweep flag differs between the replicas");

  sweep_writes_clear :
  assert property (@(posedge clk) disable iff (rst)
      sweeping && wr0_valid |-> wr0_data.ctrl_we && !wr0_data.slot_we && wr0_data.ctrl == '0)
  else $error("sweep write that does not clear a control word");

  // COVERAGE
  cover_commit :
  cover property (@(posedge clk) disable iff (rst) flip);

  cover_full :
  cover property (@(posedge clk) disable iff (rst) full && refused);

  cover_limit :
  cover property (@(posedge clk) disable iff (rst) open_count == LIMIT);

  cover_overlap :
  cover property (@(posedge clk) disable iff (rst) stage_accept && pass_busy);

endmodule
