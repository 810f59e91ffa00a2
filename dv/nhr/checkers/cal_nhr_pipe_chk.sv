// Bound checker for one resolver pipe: FIFO bounds, fixed latency, order and progress.
module cal_nhr_pipe_chk
  import cal_pkg::SEQ_W;
  import cal_nhr_pkg::*;
#(
    parameter bit PIPE = 1'b0
) (
    input logic             clk,
    input logic             rst,
    input logic             req_valid,
    input logic [SEQ_W-1:0] req_seq,
    input logic             key_full,
    input logic             key_empty,
    input logic             key_pop,
    input logic [SEQ_W-1:0] key_seq,
    input logic             read_ready,
    input logic             path_done,
    input logic [SEQ_W-1:0] path_done_seq,
    input logic             select_valid,
    input logic [SEQ_W-1:0] select_seq,
    input logic             done_valid,
    input logic [SEQ_W-1:0] done_seq,
    input logic             result_full,
    input logic             result_empty,
    input logic             res_pop,
    input logic [SEQ_W-1:0] rd_next
);

  // Cycles from the key pop to the select stage and to the push into the result FIFO
  localparam int unsigned POP_TO_SELECT = 10;
  localparam int unsigned POP_TO_PUSH = 11;

  // KEY FIFO
  key_no_overflow :
  assert property (@(posedge clk) disable iff (rst) req_valid |-> !key_full)
  else $error("pipe %0d key FIFO overflow", PIPE);

  logic [SEQ_W-1:0] key_next;

  always_ff @(posedge clk) begin
    if (rst) begin
      key_next <= SEQ_W'(PIPE);
    end else if (req_valid) begin
      key_next <= req_seq + SEQ_W'(2);
    end
  end

  key_in_sequence :
  assert property (@(posedge clk) disable iff (rst) req_valid |-> req_seq == key_next)
  else $error("pipe %0d key %0h out of sequence", PIPE, req_seq);

  slot_stalls_one_cycle :
  assert property (@(posedge clk) disable iff (rst) !key_empty && !read_ready |=> key_pop)
  else $error("pipe %0d input stalled for more than one cycle", PIPE);

  pop_when_ready :
  assert property (@(posedge clk) disable iff (rst) !key_empty && read_ready |-> key_pop)
  else $error("pipe %0d key waited with the replica ready", PIPE);

  // FIXED LATENCY
  select_latency :
  assert property (@(posedge clk) disable iff (rst)
      key_pop |-> ##POP_TO_SELECT select_valid && select_seq == $past(
      key_seq, POP_TO_SELECT
  ))
  else $error("pipe %0d frame missed its select stage", PIPE);

  push_latency :
  assert property (@(posedge clk) disable iff (rst) key_pop |-> ##POP_TO_PUSH done_valid)
  else $error("pipe %0d frame missed its result push", PIPE);

  no_push_without_pop :
  assert property (@(posedge clk) disable iff (rst) done_valid && !$past(
      rst, POP_TO_PUSH
  ) |-> $past(
      key_pop, POP_TO_PUSH
  ))
  else $error("pipe %0d result without a frame", PIPE);

  logic [SEQ_W-1:0] done_next;

  always_ff @(posedge clk) begin
    if (rst) begin
      done_next <= SEQ_W'(PIPE);
    end else if (done_valid) begin
      done_next <= done_seq + SEQ_W'(2);
    end
  end

  done_in_order :
  assert property (@(posedge clk) disable iff (rst) done_valid |-> done_seq == done_next)
  else $error("pipe %0d result %0h out of order", PIPE, done_seq);

  // RESULT FIFO
  result_no_overflow :
  assert property (@(posedge clk) disable iff (rst) done_valid |-> !result_full)
  else $error("pipe %0d result FIFO overflow", PIPE);

  result_no_underflow :
  assert property (@(posedge clk) disable iff (rst) res_pop |-> !result_empty)
  else $error("pipe %0d result FIFO underflow", PIPE);

  // PROGRESS
  // rd_next names the next frame to complete its path read, so every frame below it has.
  rd_next_is_next_frame :
  assert property (@(posedge clk) disable iff (rst) path_done |-> path_done_seq == rd_next)
  else
    $error(
        "pipe %0d frame %0h completed its path read with rd_next %0h", PIPE, path_done_seq, rd_next
    );

  rd_next_after_read :
  assert property (@(posedge clk) disable iff (rst) path_done |=> rd_next == $past(
      path_done_seq
  ) + SEQ_W'(2))
  else $error("pipe %0d rd_next did not pass the frame", PIPE);

  rd_next_holds :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && !$past(
      path_done
  ) |-> $stable(
      rd_next
  ))
  else $error("pipe %0d rd_next moved without a path read", PIPE);

endmodule
