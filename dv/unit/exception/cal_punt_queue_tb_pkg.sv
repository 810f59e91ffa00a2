// Frames of the punt queue testbench and the segment plan that feeds its input.
package cal_punt_queue_tb_pkg;
  import cal_pkg::*;

  localparam int unsigned MAX_SEGMENTS = 288;  // 9,216-byte frame
  localparam int unsigned QUEUE_ROWS = PUNT_BEATS;

  typedef enum int {
    FRAME_OPEN,
    FRAME_ENDED,
    FRAME_CUT
  } frame_state_e;

  typedef enum int {
    REPORT_NONE,
    REPORT_KEPT,
    REPORT_OVERFLOW,
    REPORT_MISSING
  } report_e;

  // One input segment of the plan with the cause of its lane
  typedef struct {
    cal_seg_t   seg;
    cal_cause_e cause;
  } item_t;

  // A frame as the queue received it
  class punt_frame;
    int unsigned  id;
    cal_seg_t     segs                                                      [$];
    int unsigned  cause;
    int unsigned  start_lane;
    frame_state_e state;
    bit           error;  // eop with error, rolled back
    report_e      report;
    bit           must_drop;  // passed over at the output before its report
    longint       start_cycle;
    longint       end_cycle;
    longint       report_cycle;
    longint       out_end_cycle;
    int unsigned  out_count;

    function new(int unsigned id, int unsigned cause, int unsigned lane, longint cycle);
      this.id = id;
      this.cause = cause;
      this.start_lane = lane;
      this.start_cycle = cycle;
      state = FRAME_OPEN;
      error = 1'b0;
      report = REPORT_NONE;
      must_drop = 1'b0;
      end_cycle = -1;
      report_cycle = -1;
      out_end_cycle = -1;
      out_count = 0;
    endfunction

    function int unsigned rows();
      return (segs.size() + SEGS - 1) / SEGS;
    endfunction

    // Rolled back or dropped, so it never leaves
    function bit gone();
      return state == FRAME_CUT || error || report == REPORT_OVERFLOW;
    endfunction

    function string describe();
      return $sformatf(
          "frame %0d (%0d segments, lane %0d, cycles %0d to %0d)",
          id,
          segs.size(),
          start_lane,
          start_cycle,
          end_cycle
      );
    endfunction
  endclass

  // PLAN
  // Frames are written into a flat list of segments, which the driver then cuts into beats.

  localparam cal_cause_e PUNT_CAUSES[5] = '{
      CAUSE_NOT_MPLS,
      CAUSE_RESERVED_LABEL,
      CAUSE_TTL_EXPIRED,
      CAUSE_OUT_OF_BLOCK,
      CAUSE_POP_PAYLOAD
  };

  function automatic cal_cause_e any_cause();
    return cal_cause_e'($urandom_range(15));
  endfunction

  function automatic logic [SEG_W-1:0] random_data(int unsigned serial, int unsigned index);
    logic [SEG_W-1:0] data;
    for (int w = 0; w < SEG_W / 32; w++) data[w*32+:32] = $urandom;
    data[31:0]  = serial;
    data[47:32] = 16'(index);
    return data;
  endfunction

  class segment_plan;
    item_t       items  [$];
    int unsigned serial;

    // A frame of length segments; a cut frame stops after cut_after segments without its eop
    function void add_frame(int unsigned length, bit error_end = 1'b0, int unsigned cut_after = 0);
      logic [PORT_W-1:0] port;
      cal_cause_e cause;
      int unsigned count;
      item_t item;
      port  = PORT_W'($urandom);
      cause = PUNT_CAUSES[$urandom_range(4)];
      count = cut_after != 0 ? cut_after : length;
      serial++;
      for (int unsigned i = 0; i < count; i++) begin
        item.seg = '0;
        item.seg.valid = 1'b1;
        item.seg.start = i == 0;
        item.seg.eop = cut_after == 0 && i == length - 1;
        item.seg.empty = item.seg.eop ? EMPTY_W'($urandom) : '0;
        item.seg.error = item.seg.eop && error_end;
        item.seg.port = port;
        item.seg.data = random_data(serial, i);
        item.cause = i == 0 ? cause : any_cause();
        items.push_back(item);
      end
    endfunction

    // Valid segments outside a frame, some of them with eop
    function void add_outside(int unsigned count);
      item_t item;
      for (int unsigned i = 0; i < count; i++) begin
        item.seg = '0;
        item.seg.valid = 1'b1;
        item.seg.eop = $urandom_range(1);
        item.seg.empty = EMPTY_W'($urandom);
        item.seg.error = $urandom_range(3) == 0;
        item.seg.port = PORT_W'($urandom);
        item.seg.data = random_data(32'hffff_ffff, i);
        item.cause = any_cause();
        items.push_back(item);
      end
    endfunction

    function int unsigned size();
      return items.size();
    endfunction
  endclass

endpackage
