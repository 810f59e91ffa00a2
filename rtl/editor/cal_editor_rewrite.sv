// Writes the new label stack into the first two output segments of each forwarded frame.
module cal_editor_rewrite
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst,
    input  logic                                      advance,
    input  cal_shifted_t [     LANES-1:0]             shifted,
    input  cal_overlay_t [    FRAMES-1:0]             overlays,
    output cal_out_seg_t [MAIN_SLOTS-1:0]             slots,
    output logic         [MAIN_SLOTS-1:0][RANK_W-1:0] ranks,
    output logic         [   COUNT_W-1:0]             count
);

  localparam int unsigned SPILL_BYTES = WINDOW_BYTES - WINDOW_SEG0;  // window bytes in segment 1

  function automatic logic [7:0] merge(input logic [7:0] data, input logic [7:0] bits,
                                       input logic [7:0] mask);
    return (data & ~mask) | (bits & mask);
  endfunction

  // REWRITE
  cal_out_seg_t [MAIN_SLOTS-1:0] slot_next;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      cal_shifted_t lane;
      cal_overlay_t overlay;
      cal_out_seg_t main_seg;
      cal_out_seg_t extra_seg;

      lane               = shifted[p];
      overlay            = pick_overlay(overlays, lane.frame);

      main_seg           = '0;
      main_seg.seg.valid = lane.valid;
      main_seg.seg.start = lane.start;
      main_seg.seg.eop   = lane.last;
      main_seg.seg.empty = lane.empty;
      main_seg.seg.error = lane.error;
      main_seg.seg.port  = lane.port;
      main_seg.seg.data  = lane.data;
      if (lane.start) begin
        main_seg.meta.nh        = overlay.nh;
        main_seg.meta.ttl       = overlay.ttl;
        main_seg.meta.ttl_valid = overlay.ttl_valid;
      end

      extra_seg                       = '0;
      extra_seg.seg.valid             = lane.extra_valid;
      extra_seg.seg.eop               = 1'b1;
      extra_seg.seg.empty             = lane.extra_empty;
      extra_seg.seg.error             = lane.extra_error;
      extra_seg.seg.data[CARRY_W-1:0] = lane.extra_data;

      if (lane.index == INDEX_FIRST) begin
        for (int w = 0; w < WINDOW_SEG0; w++) begin
          main_seg.seg.data[8*(WINDOW_FIRST+w)+:8] =
              merge(lane.data[8*(WINDOW_FIRST+w)+:8], overlay.bits[8*w+:8], overlay.mask[8*w+:8]);
        end
      end

      // The top of a two-label push reaches the second output segment, which is either the
      // frame's second lane or the segment its first lane gained.
      for (int k = 0; k < SPILL_BYTES; k++) begin
        if (lane.index == INDEX_SECOND) begin
          main_seg.seg.data[8*k+:8] = merge(
            lane.data[8*k+:8],
            overlay.bits[8*(WINDOW_SEG0+k)+:8],
            overlay.mask[8*(WINDOW_SEG0+k)+:8]
          );
        end
        if (lane.index == INDEX_FIRST) begin
          extra_seg.seg.data[8*k+:8] = merge(
            lane.extra_data[8*k+:8],
            overlay.bits[8*(WINDOW_SEG0+k)+:8],
            overlay.mask[8*(WINDOW_SEG0+k)+:8]
          );
        end
      end

      slot_next[2*p]   = main_seg;
      slot_next[2*p+1] = extra_seg;
    end
  end

  // PACKING ORDER
  logic [MAIN_SLOTS-1:0][RANK_W-1:0] rank_next;
  logic [   COUNT_W-1:0]             count_next;

  always_comb begin
    count_next = '0;
    for (int c = 0; c < MAIN_SLOTS; c++) begin
      rank_next[c] = RANK_W'(count_next);
      count_next   = count_next + COUNT_W'(slot_next[c].seg.valid);
    end
  end

  // REWRITTEN BEAT REGISTER
  cal_out_seg_t [MAIN_SLOTS-1:0] slot_q;
  logic         [MAIN_SLOTS-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
      count   <= '0;
    end else if (advance) begin
      for (int c = 0; c < MAIN_SLOTS; c++) begin
        valid_q[c] <= slot_next[c].seg.valid;
      end
      count <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      slot_q <= slot_next;
      ranks  <= rank_next;
    end
  end

  always_comb begin
    for (int c = 0; c < MAIN_SLOTS; c++) begin
      slots[c]           = slot_q[c];
      slots[c].seg.valid = valid_q[c];
    end
  end

endmodule
