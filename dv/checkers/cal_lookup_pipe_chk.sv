// Bound checker for one lookup pipe: key FIFO bound, response order and credits.
module cal_lookup_pipe_chk
  import cal_pkg::*;
#(
    parameter bit PIPE = 1'b0
) (
    input logic                                           clk,
    input logic                                           rst,
    input logic                                           in_valid,
    input logic            [                   SEQ_W-1:0] in_seq,
    input logic            [$clog2(KEY_FIFO_DEPTH+1)-1:0] key_level,
    input logic                                           key_pop,
    input logic                                           key_release,
    input logic                                           req_valid,
    input logic                                           req_ready,
    input cal_lookup_req_t                                req,
    input logic                                           rsp_valid,
    input logic            [                   SEQ_W-1:0] rsp_seq,
    input logic                                           rsp_read,
    input logic                                           meta_empty,
    input cal_cause_e                                     meta_cause,
    input logic            [                   SEQ_W-1:0] rd_next
);

  localparam int unsigned KEY_LEVEL_W = $clog2(KEY_FIFO_DEPTH + 1);

  // KEYS
  key_fifo_bound :
  assert property (@(posedge clk) disable iff (rst) key_level <= KEY_LEVEL_W'(KEY_FIFO_DEPTH))
  else $error("pipe %0d key FIFO over depth", PIPE);

  logic [SEQ_W-1:0] key_next;  // number of the pipe's next key

  always_ff @(posedge clk) begin
    if (rst) begin
      key_next <= SEQ_W'(PIPE);
    end else if (in_valid) begin
      key_next <= in_seq + SEQ_W'(2);
    end
  end

  key_in_sequence :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> in_seq == key_next)
  else $error("pipe %0d key %0h out of sequence", PIPE, in_seq);

  key_release_follows_pop :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> key_release == $past(key_pop))
  else $error("pipe %0d key_release does not follow the key FIFO", PIPE);

  // REQUESTS
  req_held :
  assert property (@(posedge clk) disable iff (rst)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ))
  else $error("pipe %0d request changed while waiting", PIPE);

  token_not_held :
  assert property (@(posedge clk) disable iff (rst) req_valid && !req.read |-> req_ready)
  else $error("pipe %0d token waited for a write", PIPE);

  // RESPONSES
  logic [SEQ_W-1:0] req_count;
  logic [SEQ_W-1:0] rsp_count;
  logic [SEQ_W-1:0] last_rsp_seq;
  logic rsp_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      req_count <= '0;
      rsp_count <= '0;
      rsp_seen  <= 1'b0;
    end else begin
      req_count <= req_count + SEQ_W'(req_valid && req_ready);
      rsp_count <= rsp_count + SEQ_W'(rsp_valid);
      if (rsp_valid) begin
        rsp_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      last_rsp_seq <= rsp_seq;
    end
  end

  rsp_has_meta :
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> !meta_empty)
  else $error("pipe %0d response without a waiting key", PIPE);

  rsp_token_agrees :
  assert property (@(posedge clk) disable iff (rst)
      rsp_valid |-> rsp_read == (meta_cause == CAUSE_NONE))
  else $error("pipe %0d response and key disagree on the read", PIPE);

  rsp_in_order :
  assert property (@(posedge clk) disable iff (rst)
      rsp_valid && rsp_seen |-> rsp_seq == last_rsp_seq + SEQ_W'(2))
  else $error("pipe %0d response %0h out of order", PIPE, rsp_seq);

  rsp_not_early :
  assert property (@(posedge clk) disable iff (rst) rsp_count <= req_count)
  else $error("pipe %0d response without a request", PIPE);

  // PROGRESS
  rd_next_follows_pop :
  assert property (@(posedge clk) disable iff (rst)
    key_pop |=> rd_next == $past(req.seq) + SEQ_W'(2))
  else $error("pipe %0d rd_next is not the popped number plus two", PIPE);

  rd_next_holds :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && !$past(key_pop) |-> $stable(rd_next))
  else $error("pipe %0d rd_next moved without a pop", PIPE);

endmodule
