// Assertions on the resolver ingress: input ready, data FIFO room, frame credits and windows.
module cal_nhr_ingress_chk
  import cal_pkg::*;
  import cal_nhr_pkg::*;
(
    input logic clk,
    input logic rst,

    // INPUT AND DATA FIFO
    input logic                                 in_ready,
    input logic                                 wr_valid,
    input logic [$clog2(NHR_DFIFO_BEATS+1)-1:0] fifo_level,
    input logic                                 rd_valid,
    input logic                                 rd_pop,
    input logic [            NHR_RELEASE_W-1:0] frame_release,
    input logic [             NHR_FRAMES_W-1:0] frames,

    // WINDOWS
    input logic        [      1:0] window_valid,
    input nhr_window_t [      1:0] window,
    input logic        [SEQ_W-1:0] seq_next,
    input logic                    queue_lost,
    input logic                    window_late  // the open window completes in this beat
);

  // INPUT READY
  ready_low_in_reset :
  assert property (@(posedge clk) rst |=> !in_ready)
  else $error("in_ready high in the cycle after reset");

  fifo_room :
  assert property (@(posedge clk) disable iff (rst) in_ready |-> 32'(fifo_level) < NHR_DFIFO_BEATS)
  else $error("in_ready high with the data FIFO at %0d beats", fifo_level);

  no_write_when_full :
  assert property (@(posedge clk) disable iff (rst) wr_valid |-> 32'(fifo_level) < NHR_DFIFO_BEATS)
  else $error("data FIFO written while full");

  pop_only_valid :
  assert property (@(posedge clk) disable iff (rst) rd_pop |-> rd_valid)
  else $error("data FIFO popped while empty");

  frames_bounded :
  assert property (@(posedge clk) disable iff (rst) 32'(frames) <= NHR_FRAMES_MAX)
  else $error("%0d frames in flight", frames);

  release_bounded :
  assert property (@(posedge clk) disable iff (rst) frame_release <= 2'd2)
  else $error("more than two frame starts released");

  // WINDOWS
  logic [SEQ_W-1:0] window_seq_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      window_seq_q <= '0;
    end else begin
      window_seq_q <= window_seq_q + SEQ_W'(window_valid[0]) + SEQ_W'(window_valid[1]);
    end
  end

  lane_order :
  assert property (@(posedge clk) disable iff (rst) window_valid[1] |-> window_valid[0])
  else $error("window lane 1 without lane 0");

  numbers_in_order :
  assert property (@(posedge clk) disable iff (rst)
      window_valid[0] |-> window[0].seq == window_seq_q &&
      (!window_valid[1] || window[1].seq == window_seq_q + 1'b1))
  else $error("window numbered out of order");

  numbers_bound :
  assert property (@(posedge clk) disable iff (rst) window_valid[0] |-> $signed(
      window[0].seq - seq_next
  ) < 0)
  else $error("window shown with a number not yet bound");

  window_length :
  assert property (@(posedge clk) disable iff (rst)
      window_valid[0] |-> window[0].len != '0 && window[0].len <= NHR_WINDOW_BYTES &&
      (!window[0].aborted || window[0].len[4:0] == '0))
  else $error("window length %0d", window[0].len);

  no_window_lost :
  assert property (@(posedge clk) disable iff (rst) !queue_lost)
  else $error("window queue overflow");

  controls_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {in_ready, wr_valid, rd_valid, window_valid}
  ))
  else $error("unknown ingress control");

  // COVER
  logic one_segment;

  always_comb begin
    one_segment = 1'b0;
    for (int l = 0; l < 2; l++) begin
      one_segment |= window_valid[l] && !window[l].aborted && 32'(window[l].len) <= SEG_BYTES;
    end
  end

  c_one_segment :
  cover property (@(posedge clk) disable iff (rst) one_segment);

  c_window_late :
  cover property (@(posedge clk) disable iff (rst) window_late);

  c_window_aborted :
  cover property (@(posedge clk) disable iff (rst)
      window_valid[0] && window[0].aborted || window_valid[1] && window[1].aborted);

  c_ready_low :
  cover property (@(posedge clk) disable iff (rst) !in_ready && $past(in_ready));

endmodule
