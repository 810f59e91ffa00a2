// Moves the bytes of each forwarded lane by its frame's length change.
module cal_editor_shift
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst,
    input  logic                      advance,
    input  cal_lane_t    [ LANES-1:0] lanes,
    input  cal_frame_t   [FRAMES-1:0] frames,
    output cal_shifted_t [ LANES-1:0] shifted,
    output cal_overlay_t [FRAMES-1:0] overlays
);

  localparam int unsigned GROW4_BYTES = 4;
  localparam int unsigned GROW8_BYTES = 8;
  localparam int unsigned SHRINK_BYTES = 4;
  localparam int unsigned SHORT_EMPTY = SEG_BYTES - SHRINK_BYTES;
  localparam int unsigned TAG_BYTES = 4;

  // Bits of one stack byte that a rewrite replaces
  function automatic logic [7:0] stack_mask(input cal_rewrite_e rewrite, input int unsigned b);
    case (rewrite)
      REWRITE_SWAP:       return (b >= 2 && b < 6) ? 8'hFF : 8'h00;
      REWRITE_PUSH1:      return (b >= 2 && b < 10) ? 8'hFF : 8'h00;
      REWRITE_PUSH2:      return (b >= 2 && b < 14) ? 8'hFF : 8'h00;
      REWRITE_POP_TC:     return (b == 4) ? 8'h0E : 8'h00;
      REWRITE_POP_TC_TTL: return (b == 4) ? 8'h0E : ((b == 5) ? 8'hFF : 8'h00);
      REWRITE_POP_BOTTOM: return (b < 2) ? 8'hFF : 8'h00;
      default:            return 8'h00;
    endcase
  endfunction

  // BYTE SHIFT
  cal_shifted_t [LANES-1:0] shifted_next;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      // The records also carry the punt flag and the event fields, which other stages use
      // verilator lint_off UNUSEDSIGNAL
      cal_lane_t   lane;
      cal_frame_t  frame;
      // verilator lint_on UNUSEDSIGNAL
      int unsigned raw_bytes;

      lane      = lanes[p];
      frame     = pick_frame(frames, lane.frame);
      raw_bytes = ETH_BYTES + TAG_BYTES * 32'(frame.ntags);

      // Bytes below the top label of a first segment stay in place
      for (int k = 0; k < SEG_BYTES; k++) begin
        logic [7:0] same;
        logic [7:0] grow4;
        logic [7:0] grow8;
        logic [7:0] shrink;
        cal_shift_e mode;

        same = lane.data[8*k+:8];
        grow4  = (k < GROW4_BYTES) ? lane.carry[8*(k+CARRY_BYTES-GROW4_BYTES)+:8] :
            lane.data[8*(k-GROW4_BYTES)+:8];
        grow8 = (k < GROW8_BYTES) ? lane.carry[8*k+:8] : lane.data[8*(k-GROW8_BYTES)+:8];
        shrink = (k < SEG_BYTES - SHRINK_BYTES) ? lane.data[8*(k+SHRINK_BYTES)+:8] :
            lane.ahead[8*(k-SEG_BYTES+SHRINK_BYTES)+:8];
        mode = (lane.index == INDEX_FIRST && k < raw_bytes) ? SHIFT_NONE : frame.shift;

        case (mode)
          SHIFT_GROW4:   shifted_next[p].data[8*k+:8] = grow4;
          SHIFT_GROW8:   shifted_next[p].data[8*k+:8] = grow8;
          SHIFT_SHRINK4: shifted_next[p].data[8*k+:8] = shrink;
          default:       shifted_next[p].data[8*k+:8] = same;
        endcase
      end

      shifted_next[p].valid       = lane.main;
      shifted_next[p].start       = lane.start;
      shifted_next[p].last        = lane.last;
      shifted_next[p].empty       = lane.empty;
      shifted_next[p].error       = lane.error;
      shifted_next[p].port        = lane.port;
      shifted_next[p].index       = lane.index;
      shifted_next[p].frame       = lane.frame;
      shifted_next[p].extra_valid = 1'b0;
      shifted_next[p].extra_empty = '0;
      shifted_next[p].extra_error = 1'b0;
      shifted_next[p].extra_data  = lane.data[SEG_W-1-:CARRY_W];

      // END OF FRAME
      case (frame.shift)
        SHIFT_GROW4, SHIFT_GROW8: begin
          logic [EMPTY_W-1:0] grow;
          grow = (frame.shift == SHIFT_GROW4) ? EMPTY_W'(GROW4_BYTES) : EMPTY_W'(GROW8_BYTES);
          if (frame.shift == SHIFT_GROW4) begin
            shifted_next[p].extra_data = {
              {(CARRY_W - 8 * GROW4_BYTES) {1'b0}}, lane.data[SEG_W-1-:8*GROW4_BYTES]
            };
          end
          if (lane.last) begin
            if (lane.empty < grow) begin
              // The frame gains a segment. Its empty count is empty + 32 - grow, which the
              // five-bit subtraction gives by wrapping.
              shifted_next[p].last        = 1'b0;
              shifted_next[p].empty       = '0;
              shifted_next[p].error       = 1'b0;
              shifted_next[p].extra_valid = lane.main;
              shifted_next[p].extra_empty = lane.empty - grow;
              shifted_next[p].extra_error = lane.error;
            end else begin
              shifted_next[p].empty = lane.empty - grow;
            end
          end
        end
        SHIFT_SHRINK4: begin
          if (lane.last) begin
            if (lane.empty >= EMPTY_W'(SHORT_EMPTY)) begin
              // Every byte of this segment moved into the previous one
              shifted_next[p].valid = 1'b0;
            end else begin
              shifted_next[p].empty = lane.empty + EMPTY_W'(SHRINK_BYTES);
            end
          end else if (lane.ahead_short) begin
            shifted_next[p].last  = 1'b1;
            shifted_next[p].empty = lane.ahead_empty - EMPTY_W'(SHORT_EMPTY);
            shifted_next[p].error = lane.ahead_error;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // HEADER OVERLAYS
  cal_overlay_t [FRAMES-1:0] overlay_next;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      overlay_next[f]           = '0;
      overlay_next[f].nh        = frames[f].nh;
      overlay_next[f].ttl       = frames[f].ttl;
      overlay_next[f].ttl_valid = frames[f].ttl_valid;
      for (int w = 0; w < WINDOW_BYTES; w++) begin
        for (int t = 0; t <= MAX_TAGS; t++) begin
          int b;
          b = w - TAG_BYTES * t;
          if (frames[f].ntags == 2'(t) && b >= 0 && b < STACK_BYTES) begin
            overlay_next[f].bits[8*w+:8] = frames[f].new_bytes[8*b+:8];
            overlay_next[f].mask[8*w+:8] = stack_mask(frames[f].rewrite, b);
          end
        end
      end
    end
  end

  // SHIFTED BEAT REGISTER
  cal_shifted_t [LANES-1:0] shifted_q;
  logic         [LANES-1:0] valid_q;
  logic         [LANES-1:0] extra_valid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q       <= '0;
      extra_valid_q <= '0;
    end else if (advance) begin
      for (int p = 0; p < LANES; p++) begin
        valid_q[p]       <= shifted_next[p].valid;
        extra_valid_q[p] <= shifted_next[p].extra_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      shifted_q <= shifted_next;
      overlays  <= overlay_next;
    end
  end

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      shifted[p]             = shifted_q[p];
      shifted[p].valid       = valid_q[p];
      shifted[p].extra_valid = extra_valid_q[p];
    end
  end

endmodule
