// Punt queue write side: places each segment in a row and lane and keeps the frame state.
module cal_punt_place
  import cal_pkg::*;
#(
    parameter int unsigned ROW_W = $clog2(PUNT_BEATS),
    parameter int unsigned PTR_W = ROW_W + 1,
    parameter int unsigned RUNS = SEGS + 2,
    parameter int unsigned LANE_IDX_W = $clog2(SEGS)
) (
    input logic clk,
    input logic rst,
    input cal_seg_t [SEGS-1:0] in_seg,  // punt lanes
    input cal_cause_e [SEGS-1:0] in_cause,
    input logic [PTR_W-1:0] limit,  // first row past the capacity
    output logic [PTR_W-1:0] wr_ptr,
    output logic [PTR_W-1:0] rel_ptr,
    output logic [SEGS-1:0] end_valid,  // frame ends of the previous cycle
    output logic [SEGS-1:0] end_overflow,
    output logic [SEGS-1:0] mem_we,
    output logic [SEGS-1:0][ROW_W-1:0] mem_waddr,
    output cal_seg_t [SEGS-1:0] mem_seg,
    output cal_cause_e [SEGS-1:0] mem_cause,
    output logic [RUNS-1:0] run_valid,  // row descriptor writes, beat order
    output logic [RUNS-1:0][ROW_W-1:0] run_row,
    output logic [RUNS-1:0][SEGS-1:0] run_lanes,
    output logic [RUNS-1:0][LANE_IDX_W-1:0] run_rot,  // lane of the row's first segment
    output logic [RUNS-1:0] run_start
);

  // Slot 0 is the frame open at the start of a beat, slot j the frame of the j-th start
  localparam int unsigned SLOTS = SEGS + 1;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);

  // Runs: the open frame's current row, its next row, then one per start
  localparam int unsigned RUN_CARRY = 0;
  localparam int unsigned RUN_CARRY_NEXT = 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [LANE_IDX_W-1:0] lane_t;
  typedef logic [LANE_IDX_W:0] fill_t;  // 0 to SEGS
  localparam int unsigned FILLS = 2 ** (LANE_IDX_W + 1);
  typedef logic [LANE_IDX_W+1:0] pos_t;  // fill plus a lane count
  typedef logic [SLOT_IDX_W-1:0] slot_t;
  typedef ptr_t [SEGS:0] ptr_set_t;  // a base pointer plus 0 to SEGS
  typedef logic [SEGS:0] flag_set_t;

  typedef struct packed {
    logic member;  // in a frame (slot 0 counts only while a frame is open)
    logic [SLOTS-1:0] slot;  // one-hot
    lane_t pos;  // among the members of the beat
    logic last;  // end segment
  } lane_dec_t;

  typedef struct packed {
    logic            exists;
    logic            ends;
    logic            error;      // error on the end segment
    logic            cut;        // a start came before the end
    fill_t           ahead;      // rows kept by the earlier new frames of the beat
    fill_t           count;      // its segments in the beat
    lane_t           first;      // position of its start segment
    logic [SEGS-1:0] positions;  // positions of its segments
  } slot_dec_t;

  typedef struct packed {
    pos_t             count;
    logic [FILLS-1:0] needs_row;  // a new row is opened, by frame_fill
  } carry_dec_t;

  typedef struct packed {
    lane_t            members;     // members of the beat, modulo SEGS
    fill_t            kept;        // rows kept by all new frames of the beat
    logic [SLOTS-1:0] last;        // last new frame, one-hot, none when no start
    logic             clean;       // a new frame ends without error
    fill_t            clean_next;  // rows kept up to and including the last of them
  } beat_dec_t;

  // Base of the rows of the new frames in a beat
  typedef enum logic [1:0] {
    VIEW_WRITE,  // wr_ptr
    VIEW_AFTER,  // wr_ptr + 1, after the open frame's new row
    VIEW_FIRST   // frame_first, the open frame rolled back
  } view_e;

  // INPUT DECODE
  lane_dec_t [SEGS-1:0] lane_dec;
  slot_dec_t [SLOTS-1:0] slot_dec;
  carry_dec_t carry_dec;
  beat_dec_t beat_dec;
  lane_dec_t [SEGS-1:0] lane_q;
  lane_t [SEGS-1:0] dest_q;  // lane memory of each segment, from the rotation
  slot_dec_t [SLOTS-1:0] slot_q;
  carry_dec_t carry_q;
  beat_dec_t beat_q;
  cal_seg_t [SEGS-1:0] seg_q;
  cal_cause_e [SEGS-1:0] cause_q;
  logic [SLOTS-1:0] keeps;

  // FRAME STATE
  lane_t beat_rot;  // lane of the first member of the next beat
  ptr_t frame_first;  // first row of the open frame
  ptr_t frame_row;  // row the open frame is filling
  fill_t frame_fill;  // segments in that row, SEGS when full
  lane_t frame_rot;  // lane of the first segment of each of its rows
  logic [SEGS-1:0] frame_lanes;  // lanes of that row so far
  logic frame_start;  // that row begins with a start segment
  logic frame_open;
  logic frame_drop;  // the open frame ran out of rows

  // ROOM
  ptr_t free_write;  // rows that can open from wr_ptr
  ptr_t free_first;  // rows that can open from frame_first
  ptr_set_t next_write;
  ptr_set_t next_after;
  ptr_set_t next_first;
  flag_set_t room_write;  // this row can open
  flag_set_t room_after;
  flag_set_t room_first;
  ptr_set_t capped_write;  // the row, or the limit when it lies beyond
  ptr_set_t capped_after;
  ptr_set_t capped_first;

  // PLACEMENT
  logic carry_live;
  logic carry_needs_row;
  logic carry_new_row;
  logic carry_overflow;
  logic carry_back;
  logic carry_clean;
  fill_t carry_fill;
  view_e view;
  logic [SLOTS-1:0] slot_room;
  ptr_t [SLOTS-1:0] slot_row;
  ptr_t [SLOTS-1:0] slot_first;  // slot_row, or the limit when the slot found no room
  lane_t [SLOTS-1:0] slot_rot;
  logic [SLOTS-1:0][SEGS-1:0] slot_lanes;
  ptr_t kept_ptr;
  ptr_t clean_ptr;
  logic [SEGS-1:0] lane_placed;  // a segment the beat places, room or not
  logic [SEGS-1:0] lane_we;
  lane_t [SEGS-1:0] lane_dest;
  row_t [SEGS-1:0] lane_row;
  logic [RUNS-1:0] run_valid_next;
  row_t [RUNS-1:0] run_row_next;
  logic [RUNS-1:0][SEGS-1:0] run_lanes_next;
  lane_t [RUNS-1:0] run_rot_next;
  logic [RUNS-1:0] run_start_next;
  logic [SEGS-1:0] mem_we_next;
  row_t [SEGS-1:0] mem_waddr_next;
  cal_seg_t [SEGS-1:0] mem_seg_next;
  cal_cause_e [SEGS-1:0] mem_cause_next;
  ptr_t wr_ptr_next;
  ptr_t rel_ptr_next;
  ptr_t frame_first_next;
  ptr_t frame_row_next;
  fill_t frame_fill_next;
  lane_t frame_rot_next;
  lane_t beat_rot_next;
  logic [SEGS-1:0] frame_lanes_next;
  logic frame_start_next;
  logic frame_open_next;
  logic frame_drop_next;
  logic [SEGS-1:0] end_valid_next;
  logic [SEGS-1:0] end_overflow_next;

  function automatic ptr_t pick_ptr(ptr_set_t set, fill_t offset);
    ptr_t value;
    value = set[0];
    for (int k = 1; k <= SEGS; k++) begin
      if (offset == fill_t'(k)) begin
        value = set[k];
      end
    end
    return value;
  endfunction

  function automatic logic pick_flag(flag_set_t set, fill_t offset);
    logic value;
    value = set[0];
    for (int k = 1; k <= SEGS; k++) begin
      if (offset == fill_t'(k)) begin
        value = set[k];
      end
    end
    return value;
  endfunction

  function automatic logic [SEGS-1:0] rotate(logic [SEGS-1:0] positions, lane_t by);
    logic [SEGS-1:0] lanes;
    for (int m = 0; m < SEGS; m++) begin
      lanes[m] = positions[lane_t'(m)-by];
    end
    return lanes;
  endfunction

  // INPUT DECODE
  // A segment belongs to the frame of the last start before it (slot 0 when none), and segments
  // after that frame's end are ignored. The members of a beat take consecutive lane memories from
  // the beat's rotation, so a frame fills each row from its first lane and wraps within it.
  always_comb begin
    logic  [SEGS-1:0] lane_start;
    logic  [SEGS-1:0] lane_eop;
    slot_t            starts;
    fill_t            kept;
    pos_t             members;

    slot_dec  = '0;
    carry_dec = '0;

    for (int s = 0; s < SEGS; s++) begin
      lane_start[s] = in_seg[s].valid && in_seg[s].start;
      lane_eop[s]   = in_seg[s].valid && in_seg[s].eop;
    end

    // Per lane: slot, membership and position among the members of the beat
    members = '0;
    for (int s = 0; s < SEGS; s++) begin
      logic closed;

      starts = '0;
      for (int t = 0; t <= s; t++) begin
        starts = starts + slot_t'(lane_start[t]);
      end

      closed = 1'b0;
      for (int t = 0; t < s; t++) begin
        logic restarted;
        restarted = 1'b0;
        for (int u = t + 1; u <= s; u++) begin
          restarted = restarted || lane_start[u];
        end
        closed = closed || (lane_eop[t] && !restarted);
      end

      lane_dec[s].member = in_seg[s].valid && !closed;
      lane_dec[s].slot   = SLOTS'(1) << starts;
      lane_dec[s].pos    = lane_t'(members);
      lane_dec[s].last   = lane_eop[s] && !closed;
      members            = members + pos_t'(lane_dec[s].member);
    end

    // Per slot
    for (int j = 0; j < SLOTS; j++) begin
      pos_t count;

      count = '0;
      for (int s = 0; s < SEGS; s++) begin
        if (lane_start[s] && lane_dec[s].slot[j]) begin
          slot_dec[j].exists = 1'b1;
          slot_dec[j].first  = lane_dec[s].pos;
        end
        if (lane_dec[s].member && lane_dec[s].slot[j]) begin
          count                                  = count + 1'b1;
          slot_dec[j].positions[lane_dec[s].pos] = 1'b1;
          if (lane_dec[s].last) begin
            slot_dec[j].ends  = 1'b1;
            slot_dec[j].error = in_seg[s].error;
          end
        end
      end
      slot_dec[j].count = fill_t'(count);
      if (j == 0) begin
        carry_dec.count = count;
      end
    end

    for (int j = 0; j < SLOTS - 1; j++) begin
      slot_dec[j].cut = slot_dec[j+1].exists && !slot_dec[j].ends;
    end

    // A new frame keeps its row unless it ends with error or is cut
    kept     = '0;
    keeps    = '0;
    beat_dec = '0;
    for (int j = 1; j < SLOTS; j++) begin
      slot_dec[j].ahead = kept;
      keeps[j] = slot_dec[j].exists && !slot_dec[j].cut && !(slot_dec[j].ends && slot_dec[j].error);
      kept = kept + fill_t'(keeps[j]);
      if (slot_dec[j].exists) begin
        beat_dec.last = SLOTS'(1) << j;
      end
      if (slot_dec[j].ends && !slot_dec[j].error) begin
        beat_dec.clean      = 1'b1;
        beat_dec.clean_next = kept;
      end
    end
    beat_dec.kept    = kept;
    beat_dec.members = lane_t'(members);

    // The open frame fills its row, then opens the next
    for (int f = 0; f < FILLS; f++) begin
      carry_dec.needs_row[f] = (carry_dec.count != '0) &&
          ((pos_t'(f) + carry_dec.count) > pos_t'(SEGS));
    end
  end

  // The rotation of the next beat is known a cycle ahead, so each segment's lane is registered
  // with the beat to keep the adder off the data steering.
  always_ff @(posedge clk) begin
    if (rst) begin
      lane_q  <= '0;
      dest_q  <= '0;
      slot_q  <= '0;
      carry_q <= '0;
      beat_q  <= '0;
    end else begin
      lane_q  <= lane_dec;
      slot_q  <= slot_dec;
      carry_q <= carry_dec;
      beat_q  <= beat_dec;
      for (int s = 0; s < SEGS; s++) begin
        dest_q[s] <= beat_rot_next + lane_dec[s].pos;
      end
    end
  end

  always_ff @(posedge clk) begin
    seg_q   <= in_seg;
    cause_q <= in_cause;
  end

  // ROOM
  // Every row a beat can open is a registered pointer plus at most SEGS, so the free rows are
  // counted once from each base and the placement only selects flags and pointers.
  assign free_write = limit - wr_ptr;
  assign free_first = limit - frame_first;

  always_comb begin
    for (int k = 0; k <= SEGS; k++) begin
      next_write[k]   = wr_ptr + ptr_t'(k);
      next_after[k]   = wr_ptr + ptr_t'(k + 1);
      next_first[k]   = frame_first + ptr_t'(k);
      room_write[k]   = free_write > ptr_t'(k);
      room_after[k]   = free_write > ptr_t'(k + 1);
      room_first[k]   = free_first > ptr_t'(k);
      capped_write[k] = (free_write >= ptr_t'(k)) ? next_write[k] : limit;
      capped_after[k] = (free_write >= ptr_t'(k + 1)) ? next_after[k] : limit;
      capped_first[k] = (free_first >= ptr_t'(k)) ? next_first[k] : limit;
    end
  end

  // CONTINUING FRAME
  assign carry_live = frame_open && !frame_drop && (carry_q.count != '0);
  assign carry_needs_row = carry_live && carry_q.needs_row[frame_fill];
  assign carry_new_row = carry_needs_row && room_write[0];
  assign carry_overflow = frame_drop || (carry_needs_row && !room_write[0]);
  assign carry_back = frame_open &&
      (slot_q[0].cut || (slot_q[0].ends && (carry_overflow || slot_q[0].error)));
  assign carry_clean = frame_open && slot_q[0].ends && !carry_overflow && !slot_q[0].error;

  always_comb begin
    pos_t last;
    last = pos_t'(frame_fill) + carry_q.count - 1'b1;
    if (last >= pos_t'(SEGS)) begin
      carry_fill = fill_t'(last - pos_t'(SEGS)) + 1'b1;
    end else begin
      carry_fill = fill_t'(last) + 1'b1;
    end
  end

  // NEW FRAMES
  // The new frames take rows from the base of the beat in order, and a frame rolled back in the
  // same beat leaves its row to the next one. Once a row is the limit no later frame finds room,
  // so the offsets come from the input register and only the room flags arrive late.
  always_comb begin
    if (carry_back) begin
      view = VIEW_FIRST;
    end else if (carry_new_row) begin
      view = VIEW_AFTER;
    end else begin
      view = VIEW_WRITE;
    end
  end

  always_comb begin
    slot_room  = '0;
    slot_row   = '0;
    slot_first = '0;
    slot_rot   = '0;
    slot_lanes = '0;
    for (int j = 1; j < SLOTS; j++) begin
      case (view)
        VIEW_FIRST: begin
          slot_room[j]  = pick_flag(room_first, slot_q[j].ahead);
          slot_row[j]   = pick_ptr(next_first, slot_q[j].ahead);
          slot_first[j] = pick_ptr(capped_first, slot_q[j].ahead);
        end
        VIEW_AFTER: begin
          slot_room[j]  = pick_flag(room_after, slot_q[j].ahead);
          slot_row[j]   = pick_ptr(next_after, slot_q[j].ahead);
          slot_first[j] = pick_ptr(capped_after, slot_q[j].ahead);
        end
        default: begin
          slot_room[j]  = pick_flag(room_write, slot_q[j].ahead);
          slot_row[j]   = pick_ptr(next_write, slot_q[j].ahead);
          slot_first[j] = pick_ptr(capped_write, slot_q[j].ahead);
        end
      endcase
      slot_room[j]  = slot_room[j] && slot_q[j].exists;
      slot_rot[j]   = beat_rot + slot_q[j].first;
      slot_lanes[j] = rotate(slot_q[j].positions, beat_rot);
    end

    case (view)
      VIEW_FIRST: begin
        kept_ptr  = pick_ptr(capped_first, beat_q.kept);
        clean_ptr = pick_ptr(capped_first, beat_q.clean_next);
      end
      VIEW_AFTER: begin
        kept_ptr  = pick_ptr(capped_after, beat_q.kept);
        clean_ptr = pick_ptr(capped_after, beat_q.clean_next);
      end
      default: begin
        kept_ptr  = pick_ptr(capped_write, beat_q.kept);
        clean_ptr = pick_ptr(capped_write, beat_q.clean_next);
      end
    endcase
  end

  // LANE PLACEMENT
  always_comb begin
    run_valid_next               = '0;
    run_lanes_next               = '0;
    run_rot_next                 = '0;
    run_start_next               = '0;
    run_row_next                 = '0;
    run_row_next[RUN_CARRY]      = row_t'(frame_row);
    run_lanes_next[RUN_CARRY]    = frame_lanes;
    run_rot_next[RUN_CARRY]      = frame_rot;
    run_start_next[RUN_CARRY]    = frame_start;
    run_row_next[RUN_CARRY_NEXT] = row_t'(wr_ptr);
    run_rot_next[RUN_CARRY_NEXT] = frame_rot;
    end_valid_next               = '0;
    end_overflow_next            = '0;

    for (int j = 1; j < SLOTS; j++) begin
      run_valid_next[RUN_CARRY_NEXT+j] = slot_room[j];
      run_row_next[RUN_CARRY_NEXT+j]   = row_t'(slot_row[j]);
      run_lanes_next[RUN_CARRY_NEXT+j] = slot_lanes[j];
      run_rot_next[RUN_CARRY_NEXT+j]   = slot_rot[j];
      run_start_next[RUN_CARRY_NEXT+j] = 1'b1;
    end

    for (int s = 0; s < SEGS; s++) begin
      pos_t position;
      logic lane_room;

      position       = pos_t'(frame_fill) + pos_t'(lane_q[s].pos);
      lane_placed[s] = lane_q[s].member && (!lane_q[s].slot[0] || carry_live);
      lane_we[s]     = 1'b0;
      lane_dest[s]   = dest_q[s];
      lane_row[s]    = '0;
      lane_room      = 1'b0;
      for (int j = 1; j < SLOTS; j++) begin
        if (lane_q[s].slot[j]) begin
          lane_row[s] = row_t'(slot_row[j]);
          lane_room   = slot_room[j];
        end
      end

      if (lane_q[s].member && lane_q[s].slot[0]) begin
        end_valid_next[s]    = lane_q[s].last && frame_open;
        end_overflow_next[s] = lane_q[s].last && frame_open && carry_overflow;
        if (!carry_live) begin
          lane_we[s] = 1'b0;
        end else if (position < pos_t'(SEGS)) begin
          lane_we[s]                              = 1'b1;
          lane_row[s]                             = row_t'(frame_row);
          run_valid_next[RUN_CARRY]               = 1'b1;
          run_lanes_next[RUN_CARRY][lane_dest[s]] = 1'b1;
        end else begin
          lane_we[s]                                   = carry_new_row;
          lane_row[s]                                  = row_t'(wr_ptr);
          run_valid_next[RUN_CARRY_NEXT]               = carry_new_row;
          run_lanes_next[RUN_CARRY_NEXT][lane_dest[s]] = 1'b1;
        end
      end else if (lane_q[s].member) begin
        end_valid_next[s]    = lane_q[s].last;
        end_overflow_next[s] = lane_q[s].last && !lane_room;
        lane_we[s]           = lane_room;
      end
    end
  end

  // NEXT FRAME STATE
  // The write pointer stops at the limit when a frame of the beat found no room. The row, fill,
  // rotation and lanes of a frame that found no room are never used, so they load without waiting
  // for the flags.
  always_comb begin
    beat_rot_next    = beat_rot + beat_q.members;
    wr_ptr_next      = kept_ptr;
    rel_ptr_next     = rel_ptr;
    frame_first_next = frame_first;
    frame_row_next   = frame_row;
    frame_fill_next  = frame_fill;
    frame_rot_next   = frame_rot;
    frame_lanes_next = frame_lanes;
    frame_start_next = frame_start;
    frame_open_next  = 1'b0;
    frame_drop_next  = 1'b0;

    if (beat_q.clean) begin
      rel_ptr_next = clean_ptr;
    end else if (carry_clean) begin
      rel_ptr_next = carry_new_row ? next_write[1] : next_write[0];
    end

    for (int j = 1; j < SLOTS; j++) begin
      if (beat_q.last[j]) begin
        frame_open_next  = !slot_q[j].ends;
        frame_drop_next  = !slot_q[j].ends && !slot_room[j];
        frame_first_next = slot_first[j];
        frame_row_next   = slot_row[j];
        frame_fill_next  = slot_q[j].count;
        frame_rot_next   = slot_rot[j];
        frame_lanes_next = slot_lanes[j];
        frame_start_next = 1'b1;
      end
    end

    if (beat_q.last == '0 && frame_open && !slot_q[0].ends) begin
      frame_open_next = 1'b1;
      frame_drop_next = carry_overflow;
      if (carry_needs_row) begin
        frame_row_next   = wr_ptr;
        frame_fill_next  = carry_fill;
        frame_lanes_next = run_lanes_next[RUN_CARRY_NEXT];
        frame_start_next = 1'b0;
      end else if (carry_live) begin
        frame_fill_next  = carry_fill;
        frame_lanes_next = run_lanes_next[RUN_CARRY];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_rot     <= '0;
      wr_ptr       <= '0;
      rel_ptr      <= '0;
      frame_first  <= '0;
      frame_row    <= '0;
      frame_fill   <= '0;
      frame_rot    <= '0;
      frame_lanes  <= '0;
      frame_start  <= 1'b0;
      frame_open   <= 1'b0;
      frame_drop   <= 1'b0;
      end_valid    <= '0;
      end_overflow <= '0;
      run_valid    <= '0;
    end else begin
      beat_rot     <= beat_rot_next;
      wr_ptr       <= wr_ptr_next;
      rel_ptr      <= rel_ptr_next;
      frame_first  <= frame_first_next;
      frame_row    <= frame_row_next;
      frame_fill   <= frame_fill_next;
      frame_rot    <= frame_rot_next;
      frame_lanes  <= frame_lanes_next;
      frame_start  <= frame_start_next;
      frame_open   <= frame_open_next;
      frame_drop   <= frame_drop_next;
      end_valid    <= end_valid_next;
      end_overflow <= end_overflow_next;
      run_valid    <= run_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    run_row   <= run_row_next;
    run_lanes <= run_lanes_next;
    run_rot   <= run_rot_next;
    run_start <= run_start_next;
  end

  // LANE MEMORY WRITES
  // Segments placed in one beat have distinct lanes whether or not they find room, so the data is
  // steered by lane alone and only the write enable waits for the room flags. The writes are
  // registered once more to keep the placement off the macro pins.
  always_comb begin
    for (int m = 0; m < SEGS; m++) begin
      mem_we_next[m]    = 1'b0;
      mem_waddr_next[m] = '0;
      mem_seg_next[m]   = seg_q[m];
      mem_cause_next[m] = cause_q[m];
      for (int s = 0; s < SEGS; s++) begin
        if (lane_placed[s] && lane_dest[s] == lane_t'(m)) begin
          mem_we_next[m]    = lane_we[s];
          mem_waddr_next[m] = lane_row[s];
          mem_seg_next[m]   = seg_q[s];
          mem_cause_next[m] = cause_q[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mem_we    <= '0;
      mem_waddr <= '0;
    end else begin
      mem_we    <= mem_we_next;
      mem_waddr <= mem_waddr_next;
    end
  end

  always_ff @(posedge clk) begin
    mem_seg   <= mem_seg_next;
    mem_cause <= mem_cause_next;
  end

endmodule
