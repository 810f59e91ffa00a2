// Bound checker for the resolver's update engine: FIFO, write port, sweep, protection and RETIRED.
module cal_nhr_update_chk
  import cal_pkg::*;
  import cal_nhr_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 16384,
    parameter int unsigned BUCKETS = 16384,
    parameter int unsigned PATHS = 4096,
    localparam int unsigned CTRL_WORDS = NH_ENTRIES / CTRL_PER_WORD,
    localparam int unsigned TABLE_WORDS = (BUCKETS > PATHS) ? BUCKETS : PATHS,
    localparam int unsigned SWEEP_WORDS = (TABLE_WORDS > CTRL_WORDS) ? TABLE_WORDS : CTRL_WORDS
) (
    input logic clk,
    input logic rst,

    // COMMAND FIFO
    input logic                   push,
    input logic                   refused,
    input logic                   full,
    input logic [CMD_LEVEL_W-1:0] fifo_level,
    input logic [CMD_LEVEL_W-1:0] level,
    input logic [CMD_LEVEL_W-1:0] in_flight,
    input logic                   pop,
    input logic                   head_valid,

    // SEQUENCER AND BLOCK COMMANDS
    input logic                       local_valid,
    input logic                       local_done,
    input logic                       local_wrote,
    input logic                       stage_valid,
    input logic                       stage_ready,
    input logic [NHR_ERR_FLAGS_W-1:0] err_set,
    input logic [    TXN_COUNT_W-1:0] open_count,
    input logic                       open_poisoned,

    // TRANSACTIONS
    input logic                                    tag,
    input logic                                    flip,
    input logic                                    abort_start,
    input logic                                    pass_valid,
    input logic                                    retired,
    input logic                                    rmw_idle,
    input cal_txn_state_e                          last_state,
    input logic           [  SEQ_W-1:0]            last_boundary,
    input logic           [  PIPES-1:0][SEQ_W-1:0] rd_next,
    input logic           [LABEL_W-1:0]            epoch_base,

    // WRITE SOURCES
    input logic stage_wrote,
    input logic [$clog2(CTRL_WORDS)-1:0] rmw_sweep_word,
    input logic [$clog2(SWEEP_WORDS)-1:0] sweep_word,
    input logic nh_valid,
    input logic plain_valid,
    input logic plain_ready,
    input logic sweep_run,
    input logic sweeping,

    // REPLICA WRITES
    input logic    wr0_valid,
    input logic    wr1_valid,
    input nhr_wr_t wr0_data,
    input nhr_wr_t wr1_data,
    input logic    wr0_ready,
    input logic    wr1_ready,
    input logic    wr0_idle,
    input logic    wr1_idle,
    input logic    wr0_sweep,
    input logic    wr1_sweep,

    // PROTECTION
    input logic prot_valid,
    input logic prot_up,
    input logic prot_refused
);

  localparam logic [CMD_LEVEL_W-1:0] FIFO_DEPTH = CMD_LEVEL_W'(CMD_FIFO_DEPTH);
  localparam logic [CMD_LEVEL_W-1:0] IN_FLIGHT_MAX = CMD_LEVEL_W'((1 << CMD_LEVEL_W) - 1 -
                                                                  CMD_FIFO_DEPTH);
  localparam logic [TXN_COUNT_W-1:0] LIMIT = TXN_COUNT_W'(TXN_MAX_ENTRIES);

  logic wr_ready;
  logic wr_idle;
  logic [SEQ_W-1:0] distance[PIPES];

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      distance[p] = rd_next[p] - last_boundary;
    end
  end

  assign wr_ready = wr0_ready && wr1_ready;
  assign wr_idle  = wr0_idle && wr1_idle;

  // COMMAND FIFO
  no_push_when_full :
  assert property (@(posedge clk) disable iff (rst) push |-> !full)
  else $error("command pushed into a full FIFO");

  push_or_refusal :
  assert property (@(posedge clk) disable iff (rst) !(push && refused))
  else $error("one push both taken and refused");

  fifo_level_in_range :
  assert property (@(posedge clk) disable iff (rst) fifo_level <= FIFO_DEPTH)
  else $error("command FIFO level %0d over depth", fifo_level);

  full_at_depth :
  assert property (@(posedge clk) disable iff (rst) full == (fifo_level == FIFO_DEPTH))
  else $error("full flag does not match the level");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (rst) pop |-> head_valid)
  else $error("command popped from an empty FIFO");

  commands_wait_for_sweep :
  assert property (@(posedge clk) disable iff (rst) sweeping |-> !pop && !local_valid)
  else $error("command taken during the clear sweep");

  // LEVEL
  in_flight_bounded :
  assert property (@(posedge clk) disable iff (rst) in_flight <= IN_FLIGHT_MAX)
  else $error("%0d write commands in flight", in_flight);

  level_sum :
  assert property (@(posedge clk) disable iff (rst) level == fifo_level + in_flight)
  else $error("level is not the FIFO level plus the commands in flight");

  level_zero_when_landed :
  assert property (@(posedge clk) disable iff (rst) $past(
      wr_idle
  ) && !$past(
      local_done && local_wrote
  ) && !$past(
      stage_wrote
  ) |-> in_flight == '0)
  else $error("commands counted in flight after both replicas were idle");

  // SEQUENCER
  one_owner :
  assert property (@(posedge clk) disable iff (rst) !(local_valid && stage_valid))
  else $error("block command and stage at once");

  done_with_command :
  assert property (@(posedge clk) disable iff (rst) local_done && local_valid |-> pop)
  else $error("block command finished without leaving the FIFO");

  open_count_bounded :
  assert property (@(posedge clk) disable iff (rst) open_count <= LIMIT)
  else $error("open transaction holds %0d entries", open_count);

  poisoned_no_stage :
  assert property (@(posedge clk) disable iff (rst) stage_valid && stage_ready |-> !open_poisoned)
  else $error("stage accepted in a poisoned transaction");

  // One refusal flag a cycle, beside the push refusal
  one_error :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      err_set & ~(NHR_ERR_FLAGS_W'(1) << NERR_PUSH_FULL)
  ))
  else $error("several error flags at once: %b", err_set);

  // TRANSACTIONS
  flip_when_landed :
  assert property (@(posedge clk) disable iff (rst) flip |-> wr_idle && rmw_idle && retired)
  else $error("commit with writes still in flight or the previous transaction not retired");

  tag_flips_at_commit :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && tag != $past(tag) |-> $past(flip))
  else $error("tag flipped without a commit");

  // RETIRED only when both pipes have read past the boundary, empty commits included
  retired_after_drain :
  assert property (@(posedge clk) disable iff (rst) last_state == TXN_RETIRED && $past(
      last_state
  ) == TXN_COMMITTED |-> !distance[0][SEQ_W-1] && !distance[1][SEQ_W-1])
  else $error("RETIRED before the boundary %0d passed both pipes", last_boundary);

  // The pass drains in the cycle before it reports, and plain writes may follow at once
  logic just_retired;
  cal_txn_state_e state_before;

  always_ff @(posedge clk) begin
    state_before <= last_state;
  end

  assign just_retired = (last_state == TXN_RETIRED) && (state_before == TXN_COMMITTED);

  retired_when_landed :
  assert property (@(posedge clk) disable iff (rst) just_retired |-> $past(wr_idle, 2))
  else $error("RETIRED with retire writes still queued");

  no_block_base :
  assert property (@(posedge clk) disable iff (rst) epoch_base == '0)
  else $error("resolver epoch carries a base");

  // WRITE PORT
  same_writes :
  assert property (@(posedge clk) disable iff (rst)
      wr0_valid == wr1_valid && (!wr0_valid || wr0_data == wr1_data))
  else $error("replicas given different writes");

  write_when_ready :
  assert property (@(posedge clk) disable iff (rst) wr0_valid |-> wr_ready)
  else $error("write pushed into a full queue");

  one_source :
  assert property (@(posedge clk) disable iff (rst) !(nh_valid && plain_valid) &&
      !(sweep_run && plain_valid))
  else $error("two write sources at once");

  plain_when_ready :
  assert property (@(posedge clk) disable iff (rst) plain_valid |-> plain_ready)
  else $error("plain write without the port");

  plain_in_range :
  assert property (@(posedge clk) disable iff (rst) wr0_valid && !sweep_run |->
      (!wr0_data.bucket_we || 32'(wr0_data.bucket_index) < BUCKETS) &&
      (!wr0_data.path_we || 32'(wr0_data.path_index) < PATHS) &&
      (!(wr0_data.ctrl_we || wr0_data.slot_we) || 32'(wr0_data.nh_index) < NH_ENTRIES))
  else $error("write outside its table");

  single_table_kind :
  assert property (@(posedge clk) disable iff (rst) wr0_valid && !sweep_run |-> $onehot(
      {wr0_data.ctrl_we, wr0_data.bucket_we, wr0_data.path_we}
  ))
  else $error("one write both to the NH table and to a plain table");

  // SWEEP
  // The read-modify-write clears the control words in step with the port's sweep.
  logic ctrl_sweep;

  assign ctrl_sweep = sweep_run && (32'(sweep_word) < CTRL_WORDS);

  sweep_in_step :
  assert property (@(posedge clk) disable iff (rst) ctrl_sweep |->
      nh_valid == wr_ready && 32'(rmw_sweep_word) == 32'(sweep_word))
  else $error("control-word sweep out of step with the table sweep");

  no_ctrl_after_sweep :
  assert property (@(posedge clk) disable iff (rst) sweep_run && !ctrl_sweep |-> !nh_valid)
  else $error("control-word write past the end of the NH table during the sweep");

  sweep_flag :
  assert property (@(posedge clk) disable iff (rst) wr0_sweep == sweeping && wr1_sweep == sweeping)
  else $error("replicas not told of the sweep");

  int unsigned sweep_writes;
  int unsigned ctrl_writes;

  always_ff @(posedge clk) begin
    if (rst) begin
      sweep_writes <= 0;
      ctrl_writes  <= 0;
    end else if (sweep_run && wr0_valid) begin
      sweep_writes <= sweep_writes + 1;
      ctrl_writes  <= ctrl_writes + int'(wr0_data.ctrl_we);
    end
  end

  sweep_words_written :
  assert property (@(posedge clk) disable iff (rst) $fell(
      sweep_run
  ) |-> sweep_writes == SWEEP_WORDS && ctrl_writes == CTRL_WORDS)
  else $error("sweep wrote %0d words and %0d control words", sweep_writes, ctrl_writes);

  sweep_clears :
  assert property (@(posedge clk) disable iff (rst) sweep_run && wr0_valid |->
      wr0_data.ctrl == '0 && wr0_data.bucket == '0 && wr0_data.path == '0 && !wr0_data.slot_we)
  else $error("sweep write is not a clear");

  sweep_word_in_step :
  assert property (@(posedge clk) disable iff (rst) ctrl_sweep && wr0_valid |->
      wr0_data.ctrl_we && wr0_data.nh_index == ILM_IDX_W'({rmw_sweep_word, 3'b000}) &&
      (!wr0_data.bucket_we || wr0_data.bucket_index == BUCKET_IDX_W'(rmw_sweep_word)))
  else $error("sweep write mixes two words");

  // PROTECTION
  prot_after_writes :
  assert property (@(posedge clk) disable iff (rst) prot_valid |-> wr_idle && local_valid &&
      local_done)
  else $error("protection command ahead of earlier writes");

  refusal_only_up :
  assert property (@(posedge clk) disable iff (rst)
      prot_valid && prot_refused && prot_up |=> err_set[NERR_UP_REFUSED])
  else $error("refused UP without its flag");

  prot_once :
  assert property (@(posedge clk) disable iff (rst) prot_valid |=> !prot_valid)
  else $error("protection command issued twice");

  // COVER
  c_push_full :
  cover property (@(posedge clk) disable iff (rst) full && refused);

  c_limit :
  cover property (@(posedge clk) disable iff (rst)
      open_count == LIMIT && $past(open_count) != LIMIT);

  c_limit_refused :
  cover property (@(posedge clk) disable iff (rst) err_set[NERR_STAGE_LIMIT]);

  c_empty_commit :
  cover property (@(posedge clk) disable iff (rst) flip && open_count == '0);

  c_abort_pass :
  cover property (@(posedge clk) disable iff (rst) abort_start && open_count != '0);

  c_stage_in_pass :
  cover property (@(posedge clk) disable iff (rst) stage_valid && stage_ready && pass_valid);

  c_up_refused :
  cover property (@(posedge clk) disable iff (rst) prot_valid && prot_up && prot_refused);

endmodule
