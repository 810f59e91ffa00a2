// Assertions on the ingress handshakes, credits and descriptor numbering.
module cal_ingress_chk
  import cal_pkg::*;
  import cal_ingress_pkg::*;
(
    input logic clk,
    input logic rst,

    // DATA BUFFER WRITE
    input logic                         wr_valid,
    input cal_dseg_t [        SEGS-1:0] wr_seg,
    input logic      [DBUF_LEVEL_W-1:0] free,

    // DESCRIPTORS AND CREDITS
    input logic      [       PIPES-1:0] desc_valid,
    input cal_desc_t [       PIPES-1:0] desc,
    input logic      [       PIPES-1:0] key_release,
    input logic      [PIPE_COUNT_W-1:0] frame_release,
    input logic                         epoch_tag,
    input logic      [       SEQ_W-1:0] seq_next,

    // EVENTS
    input logic       [REFUSED_W-1:0] refused_contract,
    input logic       [REFUSED_W-1:0] refused_overflow,
    input logic       [   RUNS_W-1:0] contract_events,
    input logic                       input_valid,
    input cal_cause_e                 input_cause,
    input logic       [    SEQ_W-1:0] input_place,

    // INTERNAL STATE
    input logic       [IN_FLIGHT_W-1:0] in_flight,
    input logic       [  KEY_CNT_W-1:0] keys0,
    input logic       [  KEY_CNT_W-1:0] keys1,
    input logic                         queue_stored,
    input logic                         queue_lost,
    input logic                         pend,
    input cal_track_e                   mode
);

  localparam int unsigned COUNT_W = 40;
  localparam int unsigned RESOLVE_LATENCY = 4;  // closing beat written to descriptor counted

  // WRITTEN FRAME STRUCTURE
  // Walk the segments of each written beat in order and flag a start inside an open frame, a
  // continuation or end outside one, and a marker without an open frame.
  logic       open_q;
  logic       open_d;
  logic       structure_bad;
  logic       overflow_misplaced;
  logic [2:0] starts_written;
  logic [2:0] closes_written;
  logic [1:0] admitted_pipe;
  logic       parity_q;

  always_comb begin
    open_d             = open_q;
    structure_bad      = 1'b0;
    overflow_misplaced = 1'b0;
    starts_written     = '0;
    closes_written     = '0;
    admitted_pipe      = '0;
    if (wr_valid) begin
      for (int s = 0; s < SEGS; s++) begin
        if (wr_seg[s].abort != ABORT_NONE) begin
          if (!open_d) structure_bad = 1'b1;
          open_d         = 1'b0;
          closes_written = closes_written + 1'b1;
        end
        if (wr_seg[s].abort == ABORT_OVERFLOW && (s != 0 || wr_seg[0].seg.valid ||
                                                    wr_seg[1].seg.valid || wr_seg[2].seg.valid ||
                                                    wr_seg[3].seg.valid)) begin
          overflow_misplaced = 1'b1;
        end
        if (!wr_seg[s].seg.valid) begin
          if (wr_seg[s].seg.start || wr_seg[s].seg.eop) structure_bad = 1'b1;
        end else begin
          if (wr_seg[s].seg.start) begin
            if (open_d) structure_bad = 1'b1;
            if (wr_seg[s].seg.eop) structure_bad = 1'b1;
            open_d = 1'b1;
            admitted_pipe[parity_q^starts_written[0]] = 1'b1;
            starts_written = starts_written + 1'b1;
          end else if (!open_d) begin
            structure_bad = 1'b1;
          end
          if (wr_seg[s].seg.eop) begin
            open_d         = 1'b0;
            closes_written = closes_written + 1'b1;
          end
        end
      end
    end
  end

  // COUNTS KEPT BY THE CHECKER
  logic [COUNT_W-1:0] admitted_q;
  logic [COUNT_W-1:0] closed_q;
  logic [COUNT_W-1:0] emitted_q;
  logic [COUNT_W-1:0] released_q;
  logic [COUNT_W-1:0] keys_q        [PIPES];
  logic [        1:0] emitted_now;
  logic [        2:0] since_reset_q;

  assign emitted_now = 2'(desc_valid[0]) + 2'(desc_valid[1]);

  always_ff @(posedge clk) begin
    if (rst) begin
      open_q        <= 1'b0;
      parity_q      <= 1'b0;
      admitted_q    <= '0;
      closed_q      <= '0;
      emitted_q     <= '0;
      released_q    <= '0;
      keys_q[0]     <= '0;
      keys_q[1]     <= '0;
      since_reset_q <= '0;
    end else begin
      if (since_reset_q < 3'(RESOLVE_LATENCY)) since_reset_q <= since_reset_q + 1'b1;
      open_q     <= open_d;
      parity_q   <= parity_q ^ starts_written[0];
      admitted_q <= admitted_q + COUNT_W'(starts_written);
      closed_q   <= closed_q + COUNT_W'(closes_written);
      emitted_q  <= emitted_q + COUNT_W'(emitted_now);
      released_q <= released_q + COUNT_W'(frame_release);
      for (int p = 0; p < PIPES; p++) begin
        keys_q[p] <= keys_q[p] + COUNT_W'(admitted_pipe[p]) - COUNT_W'(key_release[p]);
      end
    end
  end

  // DATA BUFFER
  a_write_has_room :
  assert property (@(posedge clk) disable iff (rst) wr_valid |-> free != '0);
  a_written_structure :
  assert property (@(posedge clk) disable iff (rst) !structure_bad);
  a_overflow_marker_alone :
  assert property (@(posedge clk) disable iff (rst) !overflow_misplaced);
  a_two_starts_written :
  assert property (@(posedge clk) disable iff (rst) starts_written <= 3'd2);

  // DESCRIPTORS
  a_desc_in_order :
  assert property (@(posedge clk) disable iff (rst) desc_valid[1] |-> desc_valid[0]);
  a_desc_number :
  assert property (@(posedge clk) disable iff (rst)
                   desc_valid[0] |-> desc[0].seq == SEQ_W'(emitted_q));
  a_desc_consecutive :
  assert property (@(posedge clk) disable iff (rst)
                   desc_valid[1] |-> desc[1].seq == desc[0].seq + 1'b1);
  a_seq_next :
  assert property (@(posedge clk) disable iff (rst) seq_next == SEQ_W'(emitted_q));
  a_desc_epoch :
  assert property (@(posedge clk) disable iff (rst)
                   desc_valid[0] |-> desc[0].epoch == epoch_tag && desc[1].epoch == epoch_tag);
  a_no_desc_without_frame :
  assert property (@(posedge clk) disable iff (rst)
                   emitted_q + COUNT_W'(emitted_now) <= admitted_q);
  a_desc_for_every_closed_frame :
  assert property (@(posedge clk) disable iff (rst) since_reset_q < 3'(RESOLVE_LATENCY) || $past(
      closed_q, RESOLVE_LATENCY
  ) <= emitted_q);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) !queue_lost);

  // CREDITS
  a_frame_release_count :
  assert property (@(posedge clk) disable iff (rst) frame_release != 2'd3);
  a_release_after_admission :
  assert property (@(posedge clk) disable iff (rst)
                   released_q + COUNT_W'(frame_release) <= emitted_q);
  a_in_flight_limit :
  assert property (@(posedge clk) disable iff (rst) in_flight <= IN_FLIGHT_W'(MAX_IN_FLIGHT));
  a_in_flight_outside :
  assert property (@(posedge clk) disable iff (rst)
                   admitted_q - released_q <= COUNT_W'(MAX_IN_FLIGHT));
  a_key_limit :
  assert property (@(posedge clk) disable iff (rst)
                   keys0 <= KEY_CNT_W'(KEY_FIFO_DEPTH) && keys1 <= KEY_CNT_W'(KEY_FIFO_DEPTH));
  a_key_outside :
  assert property (@(posedge clk) disable iff (rst)
                   keys_q[0] <= COUNT_W'(KEY_FIFO_DEPTH) && keys_q[1] <= COUNT_W'(KEY_FIFO_DEPTH));
  a_key_release_held :
  assert property (@(posedge clk) disable iff (rst)
                   (!key_release[0] || keys_q[0] != '0) && (!key_release[1] || keys_q[1] != '0));

  // INPUT CAUSES
  // The earliest input cause of a beat is placed before the next frame admitted after it, so its
  // number lies between the frames written before the beat and those written with it.
  logic [SEQ_W-1:0] last_place_q;
  logic [SEQ_W-1:0] place_step;
  logic [SEQ_W-1:0] place_into_beat;

  assign place_step      = input_place - last_place_q;
  assign place_into_beat = input_place - SEQ_W'(admitted_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      last_place_q <= '0;
    end else if (input_valid) begin
      last_place_q <= input_place;
    end
  end

  a_input_with_event :
  assert property (@(posedge clk) disable iff (rst)
                   input_valid == (refused_contract != '0 || refused_overflow != '0 ||
                                   contract_events != '0));
  a_input_cause :
  assert property (@(posedge clk) disable iff (rst)
                   input_valid |-> input_cause == CAUSE_CONTRACT ||
                   (input_cause == CAUSE_OVERFLOW && refused_overflow != '0));
  a_input_place_in_beat :
  assert property (@(posedge clk) disable iff (rst)
                   input_valid |-> place_into_beat <= SEQ_W'(starts_written));
  a_input_place_order :
  assert property (@(posedge clk) disable iff (rst) input_valid |-> !place_step[SEQ_W-1]);

  // EVENTS AND TRACKING
  a_event_counts :
  assert property (@(posedge clk) disable iff (rst)
                   refused_contract <= 3'd4 && refused_overflow <= 3'd2 && contract_events <= 2'd2);
  a_pend_only_open :
  assert property (@(posedge clk) disable iff (rst) pend |-> mode == TRACK_OPEN);

  // COVER
  c_three_resolved :
  cover property (@(posedge clk) disable iff (rst) queue_stored);
  c_input_after_admission :
  cover property (@(posedge clk) disable iff (rst) input_valid && place_into_beat != '0);
  c_two_desc :
  cover property (@(posedge clk) disable iff (rst) desc_valid == 2'b11);
  c_overflow_marker :
  cover property (@(posedge clk) disable iff (rst) wr_valid && wr_seg[0].abort == ABORT_OVERFLOW);
  c_contract_marker_alone :
  cover property (@(posedge clk) disable iff (rst)
                  wr_valid && wr_seg[0].abort == ABORT_CONTRACT && !wr_seg[0].seg.valid);

endmodule
