// Assertions on the resolver output: bus rules, result order, frame ends and credits.
module cal_nhr_output_chk
  import cal_pkg::*;
  import cal_nhr_pkg::*;
(
    input logic clk,
    input logic rst,

    // DATA FIFO AND CREDITS
    input logic                     rd_valid,
    input logic                     rd_pop,
    input logic [NHR_RELEASE_W-1:0] frame_release,
    input logic [              3:0] buf_count,

    // RESULTS
    input logic        [1:0] res_valid,
    input nhr_result_t [1:0] res,
    input logic        [1:0] res_pop,

    // OUTPUT BUS
    input cal_seg_t  [SEGS-1:0] out_seg,
    input nhr_meta_t [SEGS-1:0] out_meta,
    input logic                 out_ready,

    // FRAME ENDS
    input nhr_end_t [NHR_ENDS-1:0] ends
);

  localparam int unsigned BUF_DEPTH = 12;

  // DATA FIFO AND CREDITS
  pop_only_valid :
  assert property (@(posedge clk) disable iff (rst) rd_pop |-> rd_valid)
  else $error("data FIFO popped while empty");

  buffer_bounded :
  assert property (@(posedge clk) disable iff (rst) 32'(buf_count) <= BUF_DEPTH)
  else $error("element buffer holds %0d", buf_count);

  release_matches_results :
  assert property (@(posedge clk) disable iff (rst)
      32'(frame_release) == 32'(res_pop[0]) + 32'(res_pop[1]))
  else $error("credits released differ from results used");

  // RESULTS
  logic [SEQ_W-1:0] res_seq_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      res_seq_q <= '0;
    end else begin
      res_seq_q <= res_seq_q + SEQ_W'(res_pop[0]) + SEQ_W'(res_pop[1]);
    end
  end

  result_pop_valid :
  assert property (@(posedge clk) disable iff (rst)
      (!res_pop[0] || res_valid[0]) && (!res_pop[1] || (res_valid[1] && res_pop[0])))
  else $error("result popped out of order or while not valid");

  results_in_order :
  assert property (@(posedge clk) disable iff (rst)
      (!res_pop[0] || res[0].seq == res_seq_q) &&
      (!res_pop[1] || res[1].seq == res_seq_q + 1'b1))
  else $error("result number out of order");

  // OUTPUT BUS
  logic       out_any;
  logic [2:0] out_starts;
  logic       rules_ok;

  always_comb begin
    out_any    = 1'b0;
    out_starts = '0;
    rules_ok   = 1'b1;
    for (int s = 0; s < SEGS; s++) begin
      out_any    = out_any || out_seg[s].valid;
      out_starts = out_starts + 3'(out_seg[s].valid && out_seg[s].start);
      if (!out_seg[s].valid && (out_seg[s].start || out_seg[s].eop)) rules_ok = 1'b0;
      if (out_seg[s].error && !out_seg[s].eop) rules_ok = 1'b0;
      if (out_seg[s].empty != '0 && !out_seg[s].eop) rules_ok = 1'b0;
      if (out_meta[s] != '0 && !(out_seg[s].valid && out_seg[s].start)) rules_ok = 1'b0;
    end
  end

  beat_held :
  assert property (@(posedge clk) disable iff (rst) out_any && !out_ready |=> $stable(
      out_seg
  ) && $stable(
      out_meta
  ))
  else $error("output beat changed while out_ready was low");

  two_starts :
  assert property (@(posedge clk) disable iff (rst) out_starts <= 3'd2)
  else $error("%0d starts in an output beat", out_starts);

  segment_rules :
  assert property (@(posedge clk) disable iff (rst) rules_ok)
  else $error("error, empty or metadata outside its segment");

  // Frames leave whole: a start only outside a frame, anything else only inside one
  logic open_q;
  logic open_d;
  logic structure_ok;

  always_comb begin
    open_d       = open_q;
    structure_ok = 1'b1;
    for (int s = 0; s < SEGS; s++) begin
      if (out_seg[s].valid) begin
        if (out_seg[s].start == open_d) structure_ok = 1'b0;
        open_d = !out_seg[s].eop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open_q <= 1'b0;
    end else if (out_ready) begin
      open_q <= open_d;
    end
  end

  frame_structure :
  assert property (@(posedge clk) disable iff (rst) out_ready |-> structure_ok)
  else $error("output frame without start or end");

  // FRAME ENDS
  logic [SEQ_W-1:0] end_seq_q;
  logic [SEQ_W-1:0] end_seq_d;
  logic             ends_ok;

  always_comb begin
    end_seq_d = end_seq_q;
    ends_ok   = 1'b1;
    for (int l = 0; l < NHR_ENDS; l++) begin
      if (ends[l].valid) begin
        if (ends[l].seq != end_seq_d) ends_ok = 1'b0;
        if (l > 0 && !ends[l-1].valid) ends_ok = 1'b0;
        if (ends[l].cause != NCAUSE_NONE && ends[l].backup) ends_ok = 1'b0;
        end_seq_d = end_seq_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      end_seq_q <= '0;
    end else begin
      end_seq_q <= end_seq_d;
    end
  end

  ends_in_order :
  assert property (@(posedge clk) disable iff (rst) ends_ok)
  else $error("frame ends out of order, not packed or with backup on a drop");

  ends_follow_results :
  assert property (@(posedge clk) disable iff (rst) $signed(end_seq_d - res_seq_q) <= 0)
  else $error("a frame ended before its result was used");

  controls_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {rd_pop, res_pop, out_any, ends[0].valid, ends[1].valid, ends[2].valid}
  ))
  else $error("unknown output control");

endmodule
