// Bound checker for the resolver lookup: request lanes, routing, result order and progress.
module cal_nhr_lookup_chk
  import cal_pkg::SEQ_W;
  import cal_pkg::PIPES;
  import cal_nhr_pkg::*;
(
    input logic                               clk,
    input logic                               rst,
    input logic        [PIPES-1:0]            req_valid,
    input nhr_req_t    [PIPES-1:0]            req,
    input logic        [PIPES-1:0]            pipe_valid,
    input nhr_req_t    [PIPES-1:0]            pipe_req,
    input logic        [PIPES-1:0]            result_valid,
    input nhr_result_t [PIPES-1:0]            result,
    input logic        [PIPES-1:0]            result_pop,
    input logic        [PIPES-1:0][SEQ_W-1:0] rd_next
);

  // REQUESTS
  logic [SEQ_W-1:0] req_next;  // number the next request must carry

  always_ff @(posedge clk) begin
    if (rst) begin
      req_next <= '0;
    end else begin
      req_next <= req_next + SEQ_W'(req_valid[0]) + SEQ_W'(req_valid[1]);
    end
  end

  req_lane_order :
  assert property (@(posedge clk) disable iff (rst) req_valid[1] |-> req_valid[0])
  else $error("request lane 1 without lane 0");

  req_in_sequence :
  assert property (@(posedge clk) disable iff (rst) req_valid[0] |-> req[0].seq == req_next)
  else $error("request %0h out of sequence, expected %0h", req[0].seq, req_next);

  req_lanes_consecutive :
  assert property (@(posedge clk) disable iff (rst) req_valid[1] |-> req[1].seq == req[0].seq + 1)
  else $error("request lanes do not carry consecutive numbers");

  // ROUTING
  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    routed_by_parity :
    assert property (@(posedge clk) disable iff (rst) pipe_valid[p] |-> pipe_req[p].seq[0] == p[0])
    else $error("request %0h sent to pipe %0d", pipe_req[p].seq, p);

    rd_next_parity :
    assert property (@(posedge clk) disable iff (rst) rd_next[p][0] == p[0])
    else $error("pipe %0d rd_next of the wrong parity", p);

    rd_next_steps :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) |-> (rd_next[p] == $past(
        rd_next[p]
    )) || (rd_next[p] == $past(
        rd_next[p]
    ) + SEQ_W'(2)))
    else $error("pipe %0d rd_next moved by more than one frame", p);
  end

  routing_complete :
  assert property (@(posedge clk) disable iff (rst) $countones(pipe_valid) == $countones(req_valid))
  else $error("a request was lost or duplicated in routing");

  // RESULTS
  logic [SEQ_W-1:0] result_next;

  always_ff @(posedge clk) begin
    if (rst) begin
      result_next <= '0;
    end else begin
      result_next <= result_next + SEQ_W'(result_pop[0]) + SEQ_W'(result_pop[1]);
    end
  end

  result_lane_order :
  assert property (@(posedge clk) disable iff (rst) result_valid[1] |-> result_valid[0])
  else $error("result lane 1 without lane 0");

  result_pop_valid :
  assert property (@(posedge clk) disable iff (rst) (result_pop & ~result_valid) == '0)
  else $error("result popped while not valid");

  result_pop_order :
  assert property (@(posedge clk) disable iff (rst) result_pop[1] |-> result_pop[0])
  else $error("result lane 1 popped without lane 0");

  result_in_order :
  assert property (@(posedge clk) disable iff (rst)
      result_valid[0] |-> result[0].seq == result_next)
  else $error("result %0h presented, expected %0h", result[0].seq, result_next);

  result_lanes_consecutive :
  assert property (@(posedge clk) disable iff (rst)
      result_valid[1] |-> result[1].seq == result[0].seq + 1)
  else $error("result lanes do not carry consecutive numbers");

  result_after_request :
  assert property (@(posedge clk) disable iff (rst) result_valid[0] |-> $signed(
      req_next - result[0].seq
  ) > 0)
  else $error("result %0h without a request", result[0].seq);

endmodule
