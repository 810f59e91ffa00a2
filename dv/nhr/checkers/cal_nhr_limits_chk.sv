// Assertions on the frames and segments the resolver holds, inside and between its ports.
module cal_nhr_limits_chk
  import cal_pkg::*;
  import cal_nhr_pkg::*;
#(
    parameter int BUF_DEPTH = 12  // the output's element buffer
) (
    input logic clk,
    input logic rst,

    // PORTS
    input logic [SEGS-1:0] in_valid,
    input logic [SEGS-1:0] in_start,
    input logic            in_ready,
    input logic [SEGS-1:0] out_valid,
    input logic [SEGS-1:0] out_start,
    input logic            out_ready,

    // INGRESS
    input logic                                      wr_valid,
    input cal_dseg_t [                     SEGS-1:0] wr_seg,
    input logic      [$clog2(NHR_DFIFO_BEATS+1)-1:0] fifo_level,
    input logic      [                REFUSED_W-1:0] refused_contract,

    // OUTPUT
    input logic                          [NHR_RELEASE_W-1:0] frame_release,
    input nhr_dseg_t [    BUF_DEPTH-1:0]                     buf_seg,
    input logic                          [              2:0] consumed,
    input logic                                              made,
    input cal_seg_t  [         SEGS-1:0]                     made_seg,
    input logic                                              out_reg_valid,
    input cal_seg_t  [         SEGS-1:0]                     out_reg_seg,
    input logic                                              skid_valid,
    input cal_seg_t  [         SEGS-1:0]                     skid_seg
);

  localparam int BEAT_STARTS = 2;
  localparam int FRAMES_HELD_MAX = NHR_FRAMES_MAX + 2 * BEAT_STARTS;  // 124
  localparam int SEGMENTS_HELD_MAX = SEGS * NHR_DFIFO_BEATS + BUF_DEPTH + 2 * SEGS;  // 276

  // PER CYCLE
  int taken_starts;
  int extra_starts;  // third and later starts of a beat, refused two cycles on
  int taken_segments;
  int kept_segments;
  int sent_starts;
  int sent_segments;
  int made_starts;
  int made_segments;
  int walk_segments;
  int register_starts;

  always_comb begin
    taken_starts = in_ready ? $countones(in_valid & in_start) : 0;
    extra_starts = taken_starts > BEAT_STARTS ? taken_starts - BEAT_STARTS : 0;
    taken_segments = in_ready ? $countones(in_valid) : 0;
    sent_starts = out_ready ? $countones(out_valid & out_start) : 0;
    sent_segments = out_ready ? $countones(out_valid) : 0;

    kept_segments = 0;
    made_starts = 0;
    made_segments = 0;
    register_starts = 0;
    for (int s = 0; s < SEGS; s++) begin
      kept_segments += int'(wr_valid && wr_seg[s].seg.valid);
      made_starts += int'(made && made_seg[s].valid && made_seg[s].start);
      made_segments += int'(made && made_seg[s].valid);
      register_starts += int'(out_reg_valid && out_reg_seg[s].valid && out_reg_seg[s].start);
      register_starts += int'(skid_valid && skid_seg[s].valid && skid_seg[s].start);
    end

    walk_segments = 0;
    for (int e = 0; e < BUF_DEPTH; e++) begin
      walk_segments += int'(e < int'(consumed) && buf_seg[e].dseg.seg.valid);
    end
  end

  // HELD BETWEEN THE PORTS
  // Counted after each edge, as at the ports. Frames leave the count when their start is sent,
  // refused by the contract checker or dropped by the output, and segments when they are sent or
  // discarded on either side. A third start of a beat stays counted until its refusal two cycles
  // on, so the bounds take it off.
  int extra_q1;
  int extra_q2;
  int taken_segments_q1;
  int taken_segments_q2;
  int frames_held;
  int segments_held;
  int beats_in;  // beats with data in the checker's stages and the data FIFO
  int frames_port;

  always_ff @(posedge clk) begin
    if (rst) begin
      extra_q1          <= 0;
      extra_q2          <= 0;
      taken_segments_q1 <= 0;
      taken_segments_q2 <= 0;
      frames_held       <= 0;
      segments_held     <= 0;
    end else begin
      extra_q1          <= extra_starts;
      extra_q2          <= extra_q1;
      taken_segments_q1 <= taken_segments;
      taken_segments_q2 <= taken_segments_q1;
      frames_held <= frames_held + taken_starts - int'(refused_contract) - sent_starts -
          (int'(frame_release) - made_starts);
      segments_held <= segments_held + taken_segments - (taken_segments_q2 - kept_segments) -
          sent_segments - (walk_segments - made_segments);
    end
  end

  logic any_stage1_q;
  logic any_taken;

  assign any_taken = in_ready && in_valid != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      any_stage1_q <= 1'b0;
    end else begin
      any_stage1_q <= any_taken;
    end
  end

  assign frames_port = frames_held - extra_q1 - extra_q2;
  assign beats_in = int'(fifo_level) + int'(wr_valid) + int'(any_stage1_q) + int'(any_taken);

  // INTERNAL LIMITS
  frames_in_front :
  assert property (@(posedge clk) disable iff (rst)
      frames_port - register_starts <= NHR_FRAMES_MAX)
  else $error("%0d frames held in front of the output registers", frames_port - register_starts);

  beats_in_front :
  assert property (@(posedge clk) disable iff (rst) beats_in <= NHR_DFIFO_BEATS)
  else $error("%0d beats held in the checker's stages and the data FIFO", beats_in);

  // PORT LIMITS
  frames_between_ports :
  assert property (@(posedge clk) disable iff (rst) frames_port <= FRAMES_HELD_MAX)
  else $error("%0d frames held between the ports", frames_port);

  segments_between_ports :
  assert property (@(posedge clk) disable iff (rst) segments_held <= SEGMENTS_HELD_MAX)
  else $error("%0d segments held between the ports", segments_held);

  // COUNT CONSISTENCY
  refusals_aligned :
  assert property (@(posedge clk) disable iff (rst) int'(refused_contract) >= extra_q2)
  else $error("a third start of a beat was not refused");

  drops_from_release :
  assert property (@(posedge clk) disable iff (rst) int'(frame_release) >= made_starts)
  else $error("a start sent without its release");

  counts_not_negative :
  assert property (@(posedge clk) disable iff (rst)
      frames_held >= register_starts && segments_held >= 0)
  else $error("held counts %0d frames and %0d segments", frames_held, segments_held);

  // COVER
  c_frames_full :
  cover property (@(posedge clk) disable iff (rst) frames_port == FRAMES_HELD_MAX);

  c_segments_full :
  cover property (@(posedge clk) disable iff (rst) segments_held == SEGMENTS_HELD_MAX);

endmodule
