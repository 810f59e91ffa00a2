// Header windows of the input frames, numbered as they complete and queued for the hash.
module cal_nhr_ingress_window
  import cal_pkg::*;
  import cal_nhr_pkg::*;
(
    input logic clk,
    input logic rst,

    // CHECKED BEAT
    input logic                           beat_valid,
    input cal_dseg_t [SEGS-1:0]           beat,
    input logic      [SEGS-1:0][NH_W-1:0] beat_nh,

    // BINDING
    input  logic             epoch_tag,
    output logic [SEQ_W-1:0] seq_next,

    // WINDOWS
    output logic        [1:0] window_valid,
    output nhr_window_t [1:0] window
);

  localparam int unsigned SLOTS = 3;  // windows completing in one beat
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned SRC_W = 3;
  localparam int unsigned LEN_W = NHR_WINDOW_LEN_W;

  // Source of one window segment
  localparam logic [SRC_W-1:0] SRC_NONE = 3'd0;
  localparam logic [SRC_W-1:0] SRC_HELD0 = 3'd1;
  localparam logic [SRC_W-1:0] SRC_HELD1 = 3'd2;
  localparam logic [SRC_W-1:0] SRC_BEAT = 3'd4;  // plus the segment index

  // OPEN WINDOW
  logic                                                       open_q;
  logic [                1:0]                                 held_count_q;
  logic [                1:0][          SEG_W-1:0]            held_q;
  logic [           NH_W-1:0]                                 held_nh_q;

  // SEGMENT WALK
  // Each window records where its segments come from, and the bytes are selected afterwards. A
  // beat completes at most three windows, the open one and two that start in it.
  logic                                                       open;
  logic [                1:0]                                 count;
  logic [NHR_WINDOW_SEGS-1:0][          SRC_W-1:0]            src;
  logic [           NH_W-1:0]                                 nh;
  logic [        COUNT_W-1:0]                                 done;
  logic [          SLOTS-1:0]                                 done_valid;
  logic [          SLOTS-1:0]                                 done_aborted;
  logic [          SLOTS-1:0][           NH_W-1:0]            done_nh;
  logic [          SLOTS-1:0][          LEN_W-1:0]            done_len;
  logic [          SLOTS-1:0][NHR_WINDOW_SEGS-1:0][SRC_W-1:0] done_src;

  always_comb begin
    open         = open_q;
    count        = held_count_q;
    src          = {SRC_NONE, SRC_HELD1, SRC_HELD0};
    nh           = held_nh_q;
    done         = '0;
    done_valid   = '0;
    done_aborted = '0;
    done_nh      = '0;
    done_len     = '0;
    done_src     = '0;

    if (beat_valid) begin
      for (int s = 0; s < SEGS; s++) begin
        // abort before this segment
        if (beat[s].abort != ABORT_NONE && open) begin
          if (done != COUNT_W'(SLOTS)) begin
            done_valid[done]   = 1'b1;
            done_aborted[done] = 1'b1;
            done_nh[done]      = nh;
            done_len[done]     = LEN_W'(count) * LEN_W'(SEG_BYTES);
            done_src[done]     = src;
            done               = done + 1'b1;
          end
          open = 1'b0;
        end

        if (beat[s].seg.valid && (beat[s].seg.start || open)) begin
          if (beat[s].seg.start) begin
            count = '0;
            src   = {SRC_NONE, SRC_NONE, SRC_NONE};
            nh    = beat_nh[s];
          end
          src[count] = SRC_BEAT + SRC_W'(s);
          count      = count + 1'b1;
          open       = 1'b1;

          // window complete at the end segment or the third segment
          if (beat[s].seg.eop || count == 2'(NHR_WINDOW_SEGS)) begin
            if (done != COUNT_W'(SLOTS)) begin
              done_valid[done] = 1'b1;
              done_nh[done] = nh;
              done_len[done]   = LEN_W'(count) * LEN_W'(SEG_BYTES) -
                  (beat[s].seg.eop ? LEN_W'(beat[s].seg.empty) : '0);
              done_src[done] = src;
              done = done + 1'b1;
            end
            open = 1'b0;
          end
        end
      end
    end
  end

  // WINDOW BYTES
  function automatic logic [SEG_W-1:0] pick(input logic [SRC_W-1:0] from,
                                            input logic [1:0][SEG_W-1:0] held,
                                            input cal_dseg_t [SEGS-1:0] segs);
    pick = '0;
    if (from == SRC_HELD0) begin
      pick = held[0];
    end else if (from == SRC_HELD1) begin
      pick = held[1];
    end else if (from[SRC_W-1]) begin
      pick = segs[from[1:0]].seg.data;
    end
  endfunction

  logic [SLOTS-1:0][NHR_WINDOW_W-1:0] done_bytes;
  logic [1:0][SEG_W-1:0] held_d;

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      for (int k = 0; k < NHR_WINDOW_SEGS; k++) begin
        done_bytes[j][k*SEG_W+:SEG_W] = pick(done_src[j][k], held_q, beat);
      end
    end
    for (int k = 0; k < 2; k++) begin
      held_d[k] = pick(src[k], held_q, beat);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open_q       <= 1'b0;
      held_count_q <= '0;
    end else begin
      open_q       <= open;
      held_count_q <= open ? count : '0;
    end
  end

  always_ff @(posedge clk) begin
    held_q    <= held_d;
    held_nh_q <= nh;
  end

  // NUMBERING
  // Windows that complete together take consecutive numbers and the epoch of this cycle, the cycle
  // in which the update engine reads seq_next as a boundary.
  logic        [SEQ_W-1:0] seq_q;
  nhr_window_t [SLOTS-1:0] bound;

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      bound[j].seq     = seq_q + SEQ_W'(j);
      bound[j].epoch   = epoch_tag;
      bound[j].nh      = done_nh[j];
      bound[j].aborted = done_aborted[j];
      bound[j].len     = done_len[j];
      bound[j].bytes   = done_bytes[j];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      seq_q <= '0;
    end else begin
      seq_q <= seq_q + SEQ_W'(done);
    end
  end

  assign seq_next = seq_q;

  // WINDOW QUEUE
  // The hash takes the two oldest every cycle. At most one stays behind, because a beat completes
  // three windows only when it closes a frame from an earlier beat.
  logic        [    COUNT_W-1:0] queue_count_q;
  nhr_window_t [QUEUE_DEPTH-1:0] queue_q;
  logic                          left;  // one window stays from this cycle
  logic                          queue_lost;  // never set, read by the bound checker

  assign left       = queue_count_q == COUNT_W'(QUEUE_DEPTH);
  assign queue_lost = left && done_valid[SLOTS-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= COUNT_W'(left) + done;
    end
  end

  always_ff @(posedge clk) begin
    queue_q[0] <= left ? queue_q[2] : bound[0];
    queue_q[1] <= left ? bound[0] : bound[1];
    queue_q[2] <= left ? bound[1] : bound[2];
  end

  assign window_valid = {queue_count_q >= COUNT_W'(2), queue_count_q != '0};
  assign window       = queue_q[1:0];

endmodule
