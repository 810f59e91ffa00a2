// Moves the bytes of each forwarded lane by its frame's length change.
module cal_editor_shift
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst,
    input  logic                                   advance,
    input  cal_lane_t    [ LANES-1:0]              lanes,
    input  logic         [ LANES-1:0][CARRY_W-1:0] carries,
    input  cal_ahead_t   [ LANES-1:0]              aheads,
    input  logic         [ LANES-1:0]              lane_main,
    input  cal_frame_t   [FRAMES-1:0]              frames,
    output cal_shifted_t [ LANES-1:0]              shifted,
    output logic         [ LANES-1:0]              shifted_valid,
    output cal_extra_t   [ LANES-1:0]              extras,
    output logic         [ LANES-1:0]              extra_valid,
    output cal_edit_t    [FRAMES-1:0]              edits
);

  localparam int unsigned GROW4_BYTES = 4;
  localparam int unsigned GROW8_BYTES = 8;
  localparam int unsigned SHRINK_BYTES = 4;
  localparam int unsigned SHORT_EMPTY = SEG_BYTES - SHRINK_BYTES;
  localparam int unsigned TAG_BYTES = 4;

  // BYTE SHIFT
  cal_shifted_t [LANES-1:0] shifted_next;
  logic         [LANES-1:0] valid_next;
  cal_extra_t   [LANES-1:0] extra_next;
  logic         [LANES-1:0] extra_valid_next;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      cal_lane_t   lane;
      cal_shift_e  shift;
      int unsigned header_bytes;

      lane         = lanes[p];
      shift        = pick_frame(frames, lane.frame).shift;
      header_bytes = ETH_BYTES + TAG_BYTES * 32'(pick_frame(frames, lane.frame).edit.ntags);

      // Bytes below the top label of a first segment stay in place
      for (int k = 0; k < SEG_BYTES; k++) begin
        logic [7:0] same;
        logic [7:0] grow4;
        logic [7:0] grow8;
        logic [7:0] shrink;
        cal_shift_e mode;

        same = lane.data[8*k+:8];
        grow4  = (k < GROW4_BYTES) ? carries[p][8*(k+CARRY_BYTES-GROW4_BYTES)+:8] :
            lane.data[8*(k-GROW4_BYTES)+:8];
        grow8 = (k < GROW8_BYTES) ? carries[p][8*k+:8] : lane.data[8*(k-GROW8_BYTES)+:8];
        shrink = (k < SEG_BYTES - SHRINK_BYTES) ? lane.data[8*(k+SHRINK_BYTES)+:8] :
            aheads[p].data[8*(k-SEG_BYTES+SHRINK_BYTES)+:8];
        mode = (lane.index == INDEX_FIRST && k < header_bytes) ? SHIFT_NONE : shift;

        case (mode)
          SHIFT_GROW4:   shifted_next[p].data[8*k+:8] = grow4;
          SHIFT_GROW8:   shifted_next[p].data[8*k+:8] = grow8;
          SHIFT_SHRINK4: shifted_next[p].data[8*k+:8] = shrink;
          default:       shifted_next[p].data[8*k+:8] = same;
        endcase
      end

      valid_next[p]         = lane_main[p];
      shifted_next[p].start = lane.start;
      shifted_next[p].last  = lane.last;
      shifted_next[p].empty = lane.empty;
      shifted_next[p].error = lane.error;
      shifted_next[p].port  = lane.port;
      shifted_next[p].index = lane.index;
      shifted_next[p].frame = lane.frame;
      extra_valid_next[p]   = 1'b0;
      extra_next[p].empty   = '0;
      extra_next[p].error   = 1'b0;
      extra_next[p].data    = lane.data[SEG_W-1-:CARRY_W];

      // END OF FRAME
      case (shift)
        SHIFT_GROW4, SHIFT_GROW8: begin
          logic [EMPTY_W-1:0] grow;
          grow = (shift == SHIFT_GROW4) ? EMPTY_W'(GROW4_BYTES) : EMPTY_W'(GROW8_BYTES);
          if (shift == SHIFT_GROW4) begin
            extra_next[p].data = {
              {(CARRY_W - 8 * GROW4_BYTES) {1'b0}}, lane.data[SEG_W-1-:8*GROW4_BYTES]
            };
          end
          if (lane.last) begin
            if (lane.empty < grow) begin
              // The frame gains a segment. Its empty count is empty + 32 - grow, which the
              // five-bit subtraction gives by wrapping.
              shifted_next[p].last  = 1'b0;
              shifted_next[p].empty = '0;
              shifted_next[p].error = 1'b0;
              extra_valid_next[p]   = lane_main[p];
              extra_next[p].empty   = lane.empty - grow;
              extra_next[p].error   = lane.error;
            end else begin
              shifted_next[p].empty = lane.empty - grow;
            end
          end
        end
        SHIFT_SHRINK4: begin
          if (lane.last) begin
            if (lane.empty >= EMPTY_W'(SHORT_EMPTY)) begin
              // Every byte of this segment moved into the previous one
              valid_next[p] = 1'b0;
            end else begin
              shifted_next[p].empty = lane.empty + EMPTY_W'(SHRINK_BYTES);
            end
          end else if (aheads[p].short_end) begin
            shifted_next[p].last  = 1'b1;
            shifted_next[p].empty = aheads[p].empty - EMPTY_W'(SHORT_EMPTY);
            shifted_next[p].error = aheads[p].error;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // SHIFTED BEAT REGISTER
  always_ff @(posedge clk) begin
    if (rst) begin
      shifted_valid <= '0;
      extra_valid   <= '0;
    end else if (advance) begin
      shifted_valid <= valid_next;
      extra_valid   <= extra_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      shifted <= shifted_next;
      extras  <= extra_next;
      for (int f = 0; f < FRAMES; f++) begin
        edits[f] <= frames[f].edit;
      end
    end
  end

endmodule
