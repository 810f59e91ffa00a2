// Records passed between the stages of the label editor.
package cal_editor_pkg;
  import cal_pkg::*;

  // SIZES
  localparam int unsigned LANES = SEGS + 1;  // held segment, then the four of a beat
  localparam int unsigned FRAMES = 3;  // open frame and the two starts of a beat
  localparam int unsigned EVENTS = 3;
  localparam int unsigned MAIN_SLOTS = 2 * LANES;  // each lane and the segment a frame gains
  localparam int unsigned MAIN_MOST = 8;  // five lanes and three frame ends
  localparam int unsigned PUNT_MOST = LANES;
  localparam int unsigned RANK_W = 3;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned TAKE_W = 3;
  localparam int unsigned MAX_OUT_STARTS = 2;

  // BYTE POSITIONS
  localparam int unsigned ETH_BYTES = 14;
  localparam int unsigned LABEL_BYTES = 4;
  localparam int unsigned CARRY_BYTES = 8;
  localparam int unsigned AHEAD_BYTES = 4;
  localparam int unsigned STACK_BYTES = 14;  // EtherType and three labels
  localparam int unsigned WINDOW_FIRST = 12;  // lowest byte a rewrite can touch
  localparam int unsigned WINDOW_BYTES = 22;  // bytes 12 to 33 of the frame
  localparam int unsigned WINDOW_SEG0 = SEG_BYTES - WINDOW_FIRST;  // window bytes in segment 0
  localparam int unsigned CARRY_W = CARRY_BYTES * 8;
  localparam int unsigned AHEAD_W = AHEAD_BYTES * 8;
  localparam int unsigned STACK_W = STACK_BYTES * 8;
  localparam int unsigned WINDOW_W = WINDOW_BYTES * 8;

  // Position of a segment in its frame
  localparam logic [1:0] INDEX_FIRST = 2'd0;
  localparam logic [1:0] INDEX_SECOND = 2'd1;
  localparam logic [1:0] INDEX_LATER = 2'd2;

  typedef enum logic [1:0] {
    FRAME_OPEN   = 2'd0,
    FRAME_FIRST  = 2'd1,
    FRAME_SECOND = 2'd2
  } cal_frame_sel_e;

  typedef enum logic [1:0] {
    SHIFT_NONE    = 2'd0,
    SHIFT_GROW4   = 2'd1,
    SHIFT_GROW8   = 2'd2,
    SHIFT_SHRINK4 = 2'd3
  } cal_shift_e;

  typedef enum logic [2:0] {
    REWRITE_SWAP       = 3'd0,
    REWRITE_PUSH1      = 3'd1,
    REWRITE_PUSH2      = 3'd2,
    REWRITE_POP_TC     = 3'd3,
    REWRITE_POP_TC_TTL = 3'd4,
    REWRITE_POP_BOTTOM = 3'd5
  } cal_rewrite_e;

  // Everything the later stages need of one frame's result
  typedef struct packed {
    cal_action_e        action;
    cal_cause_e         cause;
    logic [SEQ_W-1:0]   seq;
    cal_shift_e         shift;
    logic [1:0]         ntags;
    cal_rewrite_e       rewrite;
    logic [STACK_W-1:0] new_bytes;  // byte 0 sits two bytes below the top label
    logic [NH_W-1:0]    nh;
    logic [TTL_W-1:0]   ttl;
    logic               ttl_valid;
  } cal_frame_t;

  // One segment after steering
  typedef struct packed {
    logic               main;
    logic               punt;
    logic               start;
    logic               last;         // eop, or closed by an abort marker
    logic [EMPTY_W-1:0] empty;
    logic               error;        // set on the last segment only
    logic [PORT_W-1:0]  port;
    logic [1:0]         index;
    cal_frame_sel_e     frame;
    logic [SEG_W-1:0]   data;
    logic [CARRY_W-1:0] carry;        // top bytes of the previous segment of the frame
    logic [AHEAD_W-1:0] ahead;        // first bytes of the next segment of the frame
    logic               ahead_short;  // the next segment ends the frame within AHEAD_BYTES
    logic [EMPTY_W-1:0] ahead_empty;
    logic               ahead_error;
  } cal_lane_t;

  // One lane after the shift, with the segment a growing frame may gain
  typedef struct packed {
    logic               valid;
    logic               start;
    logic               last;
    logic [EMPTY_W-1:0] empty;
    logic               error;
    logic [PORT_W-1:0]  port;
    logic [1:0]         index;
    cal_frame_sel_e     frame;
    logic [SEG_W-1:0]   data;
    logic               extra_valid;
    logic [EMPTY_W-1:0] extra_empty;
    logic               extra_error;
    logic [CARRY_W-1:0] extra_data;
  } cal_shifted_t;

  // Header bytes 12 to 33 of a forwarded frame, placed for its tag count
  typedef struct packed {
    logic [WINDOW_W-1:0] bits;
    logic [WINDOW_W-1:0] mask;
    logic [NH_W-1:0]     nh;
    logic [TTL_W-1:0]    ttl;
    logic                ttl_valid;
  } cal_overlay_t;

  // Output segment as held in the packing buffers
  typedef struct packed {
    cal_seg_t  seg;
    cal_meta_t meta;
  } cal_out_seg_t;

  // A frame select of 3 is never made; it reads the open frame
  function automatic cal_frame_t pick_frame(input cal_frame_t [FRAMES-1:0] entries,
                                            input cal_frame_sel_e sel);
    case (sel)
      FRAME_FIRST:  return entries[FRAME_FIRST];
      FRAME_SECOND: return entries[FRAME_SECOND];
      default:      return entries[FRAME_OPEN];
    endcase
  endfunction

  function automatic cal_overlay_t pick_overlay(input cal_overlay_t [FRAMES-1:0] entries,
                                                input cal_frame_sel_e sel);
    case (sel)
      FRAME_FIRST:  return entries[FRAME_FIRST];
      FRAME_SECOND: return entries[FRAME_SECOND];
      default:      return entries[FRAME_OPEN];
    endcase
  endfunction

endpackage
