// Bound checker for the lookup scheduler: descriptor rules, result order and progress.
module cal_lookup_chk
  import cal_pkg::*;
(
    input logic                         clk,
    input logic                         rst,
    input logic        [1:0]            desc_valid,
    input cal_desc_t   [1:0]            desc,
    input logic        [1:0]            frame_release,
    input logic        [1:0]            result_valid,
    input cal_result_t [1:0]            result_res,
    input logic        [1:0]            result_pop,
    input logic        [1:0][SEQ_W-1:0] rd_next
);

  // DESCRIPTORS
  logic [SEQ_W-1:0] desc_next;  // number of the next descriptor

  always_ff @(posedge clk) begin
    if (rst) begin
      desc_next <= '0;
    end else begin
      desc_next <= desc_next + SEQ_W'(desc_valid[0]) + SEQ_W'(desc_valid[1]);
    end
  end

  desc_valid_order :
  assert property (@(posedge clk) disable iff (rst) desc_valid[1] |-> desc_valid[0])
  else $error("desc.valid[1] without desc.valid[0]");

  desc_numbered :
  assert property (@(posedge clk) disable iff (rst) desc_valid[0] |-> desc[0].seq == desc_next)
  else $error("descriptor %0h out of order, expected %0h", desc[0].seq, desc_next);

  desc_pair_consecutive :
  assert property (@(posedge clk) disable iff (rst)
      desc_valid[1] |-> desc[1].seq == desc[0].seq + 1'b1)
  else $error("descriptor pair not consecutive");

  // RESULTS
  logic [SEQ_W-1:0] result_next;  // number the editor takes next
  logic [1:0] taken;

  assign taken[0] = result_pop[0] && result_valid[0];
  assign taken[1] = result_pop[1] && result_valid[1];

  always_ff @(posedge clk) begin
    if (rst) begin
      result_next <= '0;
    end else begin
      result_next <= result_next + SEQ_W'(taken[0]) + SEQ_W'(taken[1]);
    end
  end

  result_valid_order :
  assert property (@(posedge clk) disable iff (rst) result_valid[1] |-> result_valid[0])
  else $error("result.valid[1] without result.valid[0]");

  result_pop_order :
  assert property (@(posedge clk) disable iff (rst) result_pop[1] |-> result_pop[0])
  else $error("result.pop[1] without result.pop[0]");

  result_pop_valid :
  assert property (@(posedge clk) disable iff (rst) (result_pop & ~result_valid) == '0)
  else $error("result popped while not valid");

  result_in_sequence :
  assert property (@(posedge clk) disable iff (rst)
      result_valid[0] |-> result_res[0].seq == result_next)
  else $error("result %0h shown, expected %0h", result_res[0].seq, result_next);

  result_pair_consecutive :
  assert property (@(posedge clk) disable iff (rst)
      result_valid[1] |-> result_res[1].seq == result_res[0].seq + 1'b1)
  else $error("result pair not consecutive");

  release_count :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> frame_release == $past(
      2'(taken[0]) + 2'(taken[1])
  ))
  else $error("frame_release disagrees with the results taken");

  // PROGRESS
  for (genvar p = 0; p < 2; p++) begin : g_pipe
    rd_next_parity :
    assert property (@(posedge clk) disable iff (rst) rd_next[p][0] == p[0])
    else $error("rd_next[%0d] has the wrong parity", p);

    rd_next_monotonic :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) |-> (rd_next[p] == $past(
        rd_next[p]
    )) || (rd_next[p] == $past(
        rd_next[p]
    ) + SEQ_W'(2)))
    else $error("rd_next[%0d] moved by other than one key", p);

    rd_next_behind_results :
    assert property (@(posedge clk) disable iff (rst)
        result_valid[0] && (result_res[0].seq[0] == p[0]) |->
        $signed(
        rd_next[p] - result_res[0].seq
    ) > 0)
    else $error("result %0h shown before its lookup passed", result_res[0].seq);
  end

endmodule
