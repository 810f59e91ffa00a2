// Records passed between the stages of the label editor.
package cal_editor_pkg;
  import cal_pkg::*;

  // SIZES
  localparam int unsigned LANES = SEGS + 1;  // held segment, then the four of a beat
  localparam int unsigned FRAMES = 3;  // open frame and the two starts of a beat
  localparam int unsigned MAIN_SLOTS = 2 * LANES;  // each lane and the segment a frame gains
  localparam int unsigned MAIN_MOST = 8;  // five lanes and three frame ends
  localparam int unsigned RANK_W = 3;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned TAKE_W = 3;
  localparam int unsigned MAX_OUT_STARTS = 2;
  localparam int unsigned BEAT_STARTS = 2;  // frame starts, and so lookup results, of an input beat

  // BYTE POSITIONS
  localparam int unsigned ETH_BYTES = 14;
  localparam int unsigned LABEL_BYTES = 4;
  localparam int unsigned CARRY_BYTES = 8;
  localparam int unsigned AHEAD_BYTES = 4;
  localparam int unsigned NEW_BYTES = 12;  // three labels
  localparam int unsigned WINDOW_FIRST = 12;  // lowest byte a rewrite can touch
  localparam int unsigned WINDOW_BYTES = 22;  // bytes 12 to 33 of the frame
  localparam int unsigned WINDOW_SEG0 = SEG_BYTES - WINDOW_FIRST;  // window bytes in segment 0
  localparam int unsigned CARRY_W = CARRY_BYTES * 8;
  localparam int unsigned AHEAD_W = AHEAD_BYTES * 8;
  localparam int unsigned NEW_W = NEW_BYTES * 8;

  // Position of a segment in its frame
  localparam int unsigned INDEX_W = 2;
  localparam logic [INDEX_W-1:0] INDEX_FIRST = 2'd0;
  localparam logic [INDEX_W-1:0] INDEX_SECOND = 2'd1;
  localparam logic [INDEX_W-1:0] INDEX_LATER = 2'd2;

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

  // Result fields that the rewrite plan reads
  typedef struct packed {
    cal_cause_e             cause;
    cal_slot_t              slot;
    logic [TAG_COUNT_W-1:0] ntags;
    logic [TC_W-1:0]        tc;
    logic                   bos;
    logic [TTL_W-1:0]       ttl;
    logic                   ipv6;   // payload nibble 6
  } cal_edit_result_t;

  // What the rewrite stage needs of one frame
  typedef struct packed {
    logic [TAG_COUNT_W-1:0] ntags;
    cal_rewrite_e           rewrite;
    logic [NEW_W-1:0]       labels;     // byte 0 is the first byte of the top label
    logic                   ipv6;       // EtherType after pop of the bottom label
    logic [NH_W-1:0]        nh;
    logic [TTL_W-1:0]       ttl;
    logic                   ttl_valid;
  } cal_edit_t;

  typedef struct packed {
    cal_cause_e cause;
    cal_shift_e shift;
    cal_edit_t  edit;
  } cal_frame_t;

  // One segment after steering
  typedef struct packed {
    logic               start;
    logic               last;   // eop, or closed by an abort marker
    logic [EMPTY_W-1:0] empty;
    logic               error;  // set on the last segment only
    logic [PORT_W-1:0]  port;
    logic [INDEX_W-1:0] index;
    cal_frame_sel_e     frame;
    logic [SEG_W-1:0]   data;
  } cal_lane_t;

  // Next segment of a lane's frame, as far as a shrinking lane needs it
  typedef struct packed {
    logic [AHEAD_W-1:0] data;       // its first bytes
    logic               short_end;  // it ends the frame within AHEAD_BYTES
    logic [EMPTY_W-1:0] empty;
    logic               error;
  } cal_ahead_t;

  // One lane after the shift
  typedef struct packed {
    logic               start;
    logic               last;
    logic [EMPTY_W-1:0] empty;
    logic               error;
    logic [PORT_W-1:0]  port;
    logic [INDEX_W-1:0] index;
    cal_frame_sel_e     frame;
    logic [SEG_W-1:0]   data;
  } cal_shifted_t;

  // Segment that a growing frame gains after a lane, always an end
  typedef struct packed {
    logic [EMPTY_W-1:0] empty;
    logic               error;
    logic [CARRY_W-1:0] data;   // the rest of the segment is past the end
  } cal_extra_t;

  // Main output segment as held in the packing buffer
  typedef struct packed {
    logic               start;
    logic               eop;
    logic [EMPTY_W-1:0] empty;
    logic               error;
    logic [PORT_W-1:0]  port;
    logic [SEG_W-1:0]   data;
    logic [NH_W-1:0]    nh;
    logic [TTL_W-1:0]   ttl;
    logic               ttl_valid;
  } cal_main_seg_t;

  // Punt segment as held in the punt buffer
  typedef struct packed {
    logic               start;
    logic               eop;
    logic [EMPTY_W-1:0] empty;
    logic               error;
    logic [PORT_W-1:0]  port;
    logic [SEG_W-1:0]   data;
    cal_cause_e         cause;
  } cal_punt_seg_t;

  localparam int unsigned MAIN_SEG_W = $bits(cal_main_seg_t);
  localparam int unsigned PUNT_SEG_W = $bits(cal_punt_seg_t);

  // The sequence number, the slot number and the labels below the top are not part of the plan
  // verilator lint_off UNUSEDSIGNAL
  function automatic cal_edit_result_t edit_result(input cal_result_t result);
    cal_edit_result_t fields;
    fields.cause = result.cause;
    fields.slot  = result.slot;
    fields.ntags = result.hdr.ntags;
    fields.tc    = result.hdr.tc;
    fields.bos   = result.hdr.bos;
    fields.ttl   = result.hdr.ttl;
    fields.ipv6  = result.hdr.ip_ver == 4'd6;
    return fields;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A frame select of 3 is never made; it reads the open frame
  function automatic cal_frame_t pick_frame(input cal_frame_t [FRAMES-1:0] entries,
                                            input cal_frame_sel_e sel);
    case (sel)
      FRAME_FIRST:  return entries[FRAME_FIRST];
      FRAME_SECOND: return entries[FRAME_SECOND];
      default:      return entries[FRAME_OPEN];
    endcase
  endfunction

  function automatic cal_edit_t pick_edit(input cal_edit_t [FRAMES-1:0] entries,
                                          input cal_frame_sel_e sel);
    case (sel)
      FRAME_FIRST:  return entries[FRAME_FIRST];
      FRAME_SECOND: return entries[FRAME_SECOND];
      default:      return entries[FRAME_OPEN];
    endcase
  endfunction

  function automatic logic [SEQ_W-1:0] pick_seq(input logic [FRAMES-1:0][SEQ_W-1:0] entries,
                                                input cal_frame_sel_e sel);
    case (sel)
      FRAME_FIRST:  return entries[FRAME_FIRST];
      FRAME_SECOND: return entries[FRAME_SECOND];
      default:      return entries[FRAME_OPEN];
    endcase
  endfunction

endpackage
