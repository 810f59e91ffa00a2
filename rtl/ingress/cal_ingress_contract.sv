// Bus contract checker and frame tracker in front of the data buffer.
module cal_ingress_contract
  import cal_pkg::*;
  import cal_ingress_pkg::*;
#(
    parameter bit ONE_SEGMENT_FRAMES = 1'b0  // admit a frame that ends in its start segment
) (
    input logic clk,
    input logic rst,

    // INPUT BEAT
    input cal_seg_t [SEGS-1:0] in_seg,

    // ADMISSION
    input  logic               admit_first_ok,
    input  logic               admit_second_ok,
    input  logic               room_ge1,
    input  logic               room_ge2,
    output logic [ADMIT_W-1:0] admit_count,

    // DATA BUFFER WRITE
    output logic                 wr_valid,
    output cal_dseg_t [SEGS-1:0] wr_seg,

    // HEADER JOBS
    output cal_hdr_job_t [ NUM_JOBS-1:0] job,
    output logic                         capture_valid,
    output logic         [SEG_IDX_W-1:0] capture_idx,

    // EVENTS
    output logic       [REFUSED_W-1:0] refused_contract,
    output logic       [REFUSED_W-1:0] refused_overflow,
    output logic       [   RUNS_W-1:0] contract_events,
    output logic                       input_valid,
    output cal_cause_e                 input_cause,
    output logic       [    SEQ_W-1:0] input_place
);

  // INPUT REGISTER
  logic [SEGS-1:0]              valid_q;
  logic [SEGS-1:0]              start_q;
  logic [SEGS-1:0]              eop_q;
  logic [SEGS-1:0]              bad_q;  // nonzero empty without end
  logic [SEGS-1:0]              error_q;
  logic [SEGS-1:0][EMPTY_W-1:0] empty_q;
  logic [SEGS-1:0][ PORT_W-1:0] port_q;
  logic [SEGS-1:0][  SEG_W-1:0] data_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
      start_q <= '0;
      eop_q   <= '0;
      bad_q   <= '0;
      error_q <= '0;
    end else begin
      for (int s = 0; s < SEGS; s++) begin
        valid_q[s] <= in_seg[s].valid;
        start_q[s] <= in_seg[s].start;
        eop_q[s]   <= in_seg[s].eop;
        bad_q[s]   <= (in_seg[s].empty != '0) && !in_seg[s].eop;
        error_q[s] <= in_seg[s].error;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SEGS; s++) begin
      empty_q[s] <= in_seg[s].empty;
      port_q[s]  <= in_seg[s].port;
      data_q[s]  <= in_seg[s].data;
    end
  end

  // TRACKING STATE
  cal_track_e mode_q;
  logic       pend_q;  // open frame has one segment of its header window

  // BEAT SUMMARY
  logic       first_found;
  logic       first_cont;
  logic       closes;
  logic       cut;

  always_comb begin
    first_found = 1'b0;
    first_cont  = 1'b0;
    closes      = 1'b0;
    for (int s = 0; s < SEGS; s++) begin
      if (valid_q[s] && !first_found) begin
        first_found = 1'b1;
        first_cont  = !start_q[s] && !bad_q[s];
      end
      if (valid_q[s] && (start_q[s] || eop_q[s] || bad_q[s])) begin
        closes = 1'b1;
      end
    end
  end

  // The open frame may use the reserve beat only for a beat that closes it. Otherwise its rest is
  // cut and the reserve takes the overflow marker.
  assign cut = (mode_q == TRACK_OPEN) && first_cont && !(room_ge2 || (room_ge1 && closes));

  // SEGMENT WALK
  cal_track_e                     mode;
  logic                           pend;
  logic         [  JOB_IDX_W-1:0] pend_job;
  logic         [START_CNT_W-1:0] starts;
  logic         [    ADMIT_W-1:0] admitted;
  logic         [       SEGS-1:0] keep;
  cal_abort_e   [       SEGS-1:0] marker;
  cal_hdr_job_t [   NUM_JOBS-1:0] job_d;
  logic         [  REFUSED_W-1:0] contract_d;
  logic         [  REFUSED_W-1:0] overflow_d;
  logic         [     RUNS_W-1:0] events_d;

  // Refusal or discard run placed at each segment, and the frames admitted ahead of it in the beat
  cal_cause_e   [       SEGS-1:0] seg_cause;
  logic         [    ADMIT_W-1:0] seg_admitted[SEGS];

  always_comb begin
    mode       = cut ? TRACK_DROP : mode_q;
    pend       = pend_q;
    pend_job   = JOB_P;
    starts     = '0;
    admitted   = '0;
    keep       = '0;
    marker     = {SEGS{ABORT_NONE}};
    job_d      = '0;
    contract_d = '0;
    overflow_d = '0;
    events_d   = '0;

    if (cut) begin
      marker[0]          = ABORT_OVERFLOW;
      job_d[JOB_P].valid = pend_q;
      pend               = 1'b0;
    end

    for (int s = 0; s < SEGS; s++) begin
      seg_cause[s]    = CAUSE_NONE;
      seg_admitted[s] = admitted;
      if (valid_q[s] && start_q[s]) begin
        // start closes any open frame
        if (mode == TRACK_OPEN) begin
          marker[s] = ABORT_CONTRACT;
          if (pend) begin
            job_d[pend_job].valid = 1'b1;
          end
          pend = 1'b0;
        end
        starts = starts + 1'b1;

        if (starts > START_CNT_W'(MAX_STARTS) || (eop_q[s] && !ONE_SEGMENT_FRAMES) ||
            bad_q[s]) begin
          contract_d   = contract_d + 1'b1;
          seg_cause[s] = CAUSE_CONTRACT;
          mode         = eop_q[s] ? TRACK_IDLE : TRACK_DROP;
        end else if ((admitted == '0) ? admit_first_ok : admit_second_ok) begin
          keep[s]               = 1'b1;
          admitted              = admitted + 1'b1;
          pend                  = !eop_q[s];
          pend_job              = (admitted == ADMIT_W'(1)) ? JOB_A : JOB_B;
          job_d[pend_job].first = SEG_IDX_W'(s);
          mode                  = eop_q[s] ? TRACK_IDLE : TRACK_OPEN;
        end else begin
          overflow_d   = overflow_d + 1'b1;
          seg_cause[s] = CAUSE_OVERFLOW;
          mode         = TRACK_DROP;
        end

      end else if (valid_q[s]) begin
        unique case (mode)
          TRACK_OPEN: begin
            if (bad_q[s]) begin
              marker[s] = ABORT_CONTRACT;
              if (pend) begin
                job_d[pend_job].valid = 1'b1;
              end
              pend         = 1'b0;
              events_d     = events_d + 1'b1;
              seg_cause[s] = CAUSE_CONTRACT;
              mode         = TRACK_HUNT;
            end else begin
              keep[s] = 1'b1;
              if (pend) begin
                job_d[pend_job].valid  = 1'b1;
                job_d[pend_job].second = SEG_IDX_W'(s);
                job_d[pend_job].tail   = tail_bytes(eop_q[s], empty_q[s]);
              end
              pend = 1'b0;
              if (eop_q[s]) begin
                mode = TRACK_IDLE;
              end
            end
          end
          TRACK_DROP: begin
            if (bad_q[s]) begin
              events_d     = events_d + 1'b1;
              seg_cause[s] = CAUSE_CONTRACT;
              mode         = TRACK_HUNT;
            end else if (eop_q[s]) begin
              mode = TRACK_IDLE;
            end
          end
          TRACK_IDLE: begin
            events_d     = events_d + 1'b1;
            seg_cause[s] = CAUSE_CONTRACT;
            mode         = TRACK_HUNT;
          end
          TRACK_HUNT: begin
          end
        endcase
      end
    end
  end

  assign admit_count = admitted;

  // INPUT PLACES
  // A refusal or discard run is placed before the next frame admitted after it, so it carries that
  // frame's number: the frames admitted before its beat plus those ahead of it in the beat. The
  // walk gives only the small counts, and the sums are formed after the register.
  logic       [  SEQ_W-1:0] place_q;  // frames admitted before the beat of the events out
  logic       [ADMIT_W-1:0] admitted_q;
  logic                     input_valid_d;
  cal_cause_e               input_cause_d;
  logic       [ADMIT_W-1:0] input_ahead_d;
  logic       [ADMIT_W-1:0] input_ahead_q;

  always_comb begin
    input_valid_d = 1'b0;
    input_cause_d = CAUSE_NONE;
    input_ahead_d = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (!input_valid_d && seg_cause[s] != CAUSE_NONE) begin
        input_valid_d = 1'b1;
        input_cause_d = seg_cause[s];
        input_ahead_d = seg_admitted[s];
      end
    end
  end

  assign input_place = place_q + SEQ_W'(input_ahead_q);

  // Bytes of a second segment inside the frame, capped at what the parser reads
  function automatic logic [TAIL_W-1:0] tail_bytes(input logic eop,
                                                   input logic [EMPTY_W-1:0] empty);
    logic [EMPTY_W:0] bytes;
    bytes = (EMPTY_W + 1)'(SEG_BYTES) - (EMPTY_W + 1)'(empty);
    tail_bytes = (eop && bytes < (EMPTY_W + 1)'(TAIL_BYTES)) ? TAIL_W'(bytes) : TAIL_W'(TAIL_BYTES);
  endfunction

  // STATE UPDATE
  always_ff @(posedge clk) begin
    if (rst) begin
      mode_q     <= TRACK_IDLE;
      pend_q     <= 1'b0;
      admitted_q <= '0;
      place_q    <= '0;
    end else begin
      mode_q     <= mode;
      pend_q     <= (mode == TRACK_OPEN) && pend;
      admitted_q <= admitted;
      place_q    <= place_q + SEQ_W'(admitted_q);
    end
  end

  // DATA BUFFER BEAT
  logic       [SEGS-1:0]              wr_keep_q;
  logic       [SEGS-1:0]              wr_start_q;
  logic       [SEGS-1:0]              wr_eop_q;
  logic       [SEGS-1:0]              wr_error_q;
  cal_abort_e [SEGS-1:0]              wr_abort_q;
  logic       [SEGS-1:0][EMPTY_W-1:0] wr_empty_q;
  logic       [SEGS-1:0][ PORT_W-1:0] wr_port_q;
  logic       [SEGS-1:0][  SEG_W-1:0] wr_data_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_valid   <= 1'b0;
      wr_keep_q  <= '0;
      wr_start_q <= '0;
      wr_eop_q   <= '0;
      wr_error_q <= '0;
      wr_abort_q <= {SEGS{ABORT_NONE}};
    end else begin
      wr_valid   <= (keep != '0) || (marker != {SEGS{ABORT_NONE}});
      wr_keep_q  <= keep;
      wr_start_q <= keep & start_q;
      wr_eop_q   <= keep & eop_q;
      wr_error_q <= keep & error_q;
      wr_abort_q <= marker;
    end
  end

  always_ff @(posedge clk) begin
    wr_empty_q <= empty_q;
    wr_port_q  <= port_q;
    wr_data_q  <= data_q;
  end

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      wr_seg[s].abort     = wr_abort_q[s];
      wr_seg[s].seg.valid = wr_keep_q[s];
      wr_seg[s].seg.start = wr_start_q[s];
      wr_seg[s].seg.eop   = wr_eop_q[s];
      wr_seg[s].seg.empty = wr_empty_q[s];
      wr_seg[s].seg.error = wr_error_q[s];
      wr_seg[s].seg.port  = wr_port_q[s];
      wr_seg[s].seg.data  = wr_data_q[s];
    end
  end

  // JOBS AND EVENTS
  always_ff @(posedge clk) begin
    if (rst) begin
      job              <= '0;
      capture_valid    <= 1'b0;
      capture_idx      <= '0;
      refused_contract <= '0;
      refused_overflow <= '0;
      contract_events  <= '0;
      input_valid      <= 1'b0;
      input_cause      <= CAUSE_NONE;
      input_ahead_q    <= '0;
    end else begin
      job              <= job_d;
      capture_valid    <= (mode == TRACK_OPEN) && pend && (pend_job != JOB_P);
      capture_idx      <= (pend_job == JOB_B) ? job_d[JOB_B].first : job_d[JOB_A].first;
      refused_contract <= contract_d;
      refused_overflow <= overflow_d;
      contract_events  <= events_d;
      input_valid      <= input_valid_d;
      input_cause      <= input_cause_d;
      input_ahead_q    <= input_ahead_d;
    end
  end

endmodule
