// Writes the new label stack into the first two output segments of each forwarded frame.
module cal_editor_rewrite
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst,
    input  logic                                       advance,
    input  cal_shifted_t  [     LANES-1:0]             shifted,
    input  logic          [     LANES-1:0]             shifted_valid,
    input  cal_extra_t    [     LANES-1:0]             extras,
    input  logic          [     LANES-1:0]             extra_valid,
    input  cal_edit_t     [    FRAMES-1:0]             edits,
    output cal_main_seg_t [     LANES-1:0]             mains,
    output logic          [     LANES-1:0]             main_valid,
    output cal_extra_t    [     LANES-1:0]             gained,
    output logic          [     LANES-1:0]             gained_valid,
    output logic          [MAIN_SLOTS-1:0][RANK_W-1:0] ranks,
    output logic          [   COUNT_W-1:0]             count
);

  localparam int unsigned SPILL_BYTES = WINDOW_BYTES - WINDOW_SEG0;  // window bytes in segment 1
  localparam int unsigned STACK_BYTES = 2 + NEW_BYTES;  // EtherType and three labels
  localparam int unsigned TAG_BYTES = 4;
  localparam int unsigned WINDOW_W = WINDOW_BYTES * 8;

  // Header bytes 12 to 33 of a forwarded frame, placed for its tag count
  typedef struct packed {
    logic [WINDOW_W-1:0] bits;
    logic [WINDOW_W-1:0] mask;
  } overlay_t;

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

  function automatic logic [7:0] merge(input logic [7:0] data, input logic [7:0] bits,
                                       input logic [7:0] mask);
    return (data & ~mask) | (bits & mask);
  endfunction

  // OVERLAYS
  overlay_t [FRAMES-1:0] overlays;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      logic [ETYPE_W-1:0] etype;
      logic [STACK_BYTES*8-1:0] stack;

      etype = edits[f].ipv6 ? ETYPE_IPV6 : ETYPE_IPV4;
      stack = {edits[f].labels, etype[7:0], etype[15:8]};
      overlays[f] = '0;
      for (int w = 0; w < WINDOW_BYTES; w++) begin
        for (int t = 0; t <= MAX_TAGS; t++) begin
          int b;
          b = w - TAG_BYTES * t;
          if (edits[f].ntags == 2'(t) && b >= 0 && b < STACK_BYTES) begin
            overlays[f].bits[8*w+:8] = stack[8*b+:8];
            overlays[f].mask[8*w+:8] = stack_mask(edits[f].rewrite, b);
          end
        end
      end
    end
  end

  // REWRITE
  cal_main_seg_t [LANES-1:0] main_next;
  cal_extra_t    [LANES-1:0] gained_next;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      cal_shifted_t lane;
      overlay_t     overlay;

      lane = shifted[p];
      case (lane.frame)
        FRAME_FIRST:  overlay = overlays[FRAME_FIRST];
        FRAME_SECOND: overlay = overlays[FRAME_SECOND];
        default:      overlay = overlays[FRAME_OPEN];
      endcase

      main_next[p]       = '0;
      main_next[p].start = lane.start;
      main_next[p].eop   = lane.last;
      main_next[p].empty = lane.empty;
      main_next[p].error = lane.error;
      main_next[p].port  = lane.port;
      main_next[p].data  = lane.data;
      if (lane.start) begin
        main_next[p].nh        = pick_edit(edits, lane.frame).nh;
        main_next[p].ttl       = pick_edit(edits, lane.frame).ttl;
        main_next[p].ttl_valid = pick_edit(edits, lane.frame).ttl_valid;
      end

      gained_next[p] = extras[p];

      if (lane.index == INDEX_FIRST) begin
        for (int w = 0; w < WINDOW_SEG0; w++) begin
          main_next[p].data[8*(WINDOW_FIRST+w)+:8] =
              merge(lane.data[8*(WINDOW_FIRST+w)+:8], overlay.bits[8*w+:8], overlay.mask[8*w+:8]);
        end
      end

      // The top of a two-label push reaches the second output segment, which is either the
      // frame's second lane or the segment its first lane gained.
      for (int k = 0; k < SPILL_BYTES; k++) begin
        if (lane.index == INDEX_SECOND) begin
          main_next[p].data[8*k+:8] = merge(
            lane.data[8*k+:8],
            overlay.bits[8*(WINDOW_SEG0+k)+:8],
            overlay.mask[8*(WINDOW_SEG0+k)+:8]
          );
        end
        if (lane.index == INDEX_FIRST) begin
          gained_next[p].data[8*k+:8] = merge(
            extras[p].data[8*k+:8],
            overlay.bits[8*(WINDOW_SEG0+k)+:8],
            overlay.mask[8*(WINDOW_SEG0+k)+:8]
          );
        end
      end
    end
  end

  // PACKING ORDER
  // Slot 2p is lane p and slot 2p + 1 the segment it gains.
  logic [MAIN_SLOTS-1:0]             slot_valid;
  logic [MAIN_SLOTS-1:0][RANK_W-1:0] rank_next;
  logic [   COUNT_W-1:0]             count_next;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      slot_valid[2*p]   = shifted_valid[p];
      slot_valid[2*p+1] = extra_valid[p];
    end
    count_next = '0;
    for (int c = 0; c < MAIN_SLOTS; c++) begin
      rank_next[c] = RANK_W'(count_next);
      count_next   = count_next + COUNT_W'(slot_valid[c]);
    end
  end

  // REWRITTEN BEAT REGISTER
  always_ff @(posedge clk) begin
    if (rst) begin
      main_valid   <= '0;
      gained_valid <= '0;
      count        <= '0;
    end else if (advance) begin
      main_valid   <= shifted_valid;
      gained_valid <= extra_valid;
      count        <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      mains  <= main_next;
      gained <= gained_next;
      ranks  <= rank_next;
    end
  end

endmodule
