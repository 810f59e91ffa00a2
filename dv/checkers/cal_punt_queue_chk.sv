// Bound checker for the punt queue's placement and read merge.
module cal_punt_queue_chk
  import cal_pkg::*;
#(
    parameter int unsigned LANE_W = $clog2(SEGS),
    parameter int unsigned PTR_W  = $clog2(PUNT_BEATS) + 1,
    parameter int unsigned RUNS   = SEGS + 2
) (
    input logic clk,
    input logic rst,

    // placement
    input logic [  SEGS-1:0]             placed,
    input logic [  SEGS-1:0][LANE_W-1:0] dest,
    input logic                          carry_new_row,
    input logic [  SEGS-1:0]             carry_lanes,
    input logic [    SEGS:1]             new_room,
    input logic [    SEGS:1][LANE_W-1:0] new_rot,
    input logic                          frame_open,
    input logic                          frame_drop,
    input logic [  LANE_W:0]             frame_fill,
    input logic [LANE_W-1:0]             frame_rot,
    input logic [  SEGS-1:0]             frame_lanes,
    input logic [LANE_W-1:0]             beat_rot,

    // frame rows
    input cal_seg_t [ SEGS-1:0]             in_seg,
    input logic     [ SEGS-1:0]             end_overflow,
    input logic     [ RUNS-1:0]             run_valid,
    input logic     [ RUNS-1:0][  SEGS-1:0] run_lanes,
    input logic     [ RUNS-1:0][LANE_W-1:0] run_rot,
    input logic     [PTR_W-1:0]             wr_ptr,
    input logic     [PTR_W-1:0]             rel_ptr,
    input logic     [PTR_W-1:0]             frame_first,
    input logic     [PTR_W-1:0]             frame_row,

    // read merge
    input logic                      row_ready,    // window row 0
    input logic [          SEGS-1:0] window_wrap,  // window row 0
    input logic                      issue,
    input logic                      row_split,
    input logic                      split_next,
    input logic [$clog2(SEGS+1)-1:0] take_count
);

  // PLACEMENT
  // Every segment of a beat has a lane memory of its own, and a frame opens a row only once its
  // current row holds four segments, so a frame of n segments takes ceil(n/4) rows.
  for (genvar s = 0; s < SEGS; s++) begin : g_lane
    for (genvar t = s + 1; t < SEGS; t++) begin : g_other
      lanes_distinct :
      assert property (@(posedge clk) disable iff (rst) placed[s] && placed[t] |-> dest[s] != dest[t])
      else $error("punt lanes %0d and %0d both placed in lane memory %0d", s, t, dest[s]);
    end
  end

  // Lanes of a row holding its first count segments from lane first
  function automatic logic [SEGS-1:0] run_of(logic [LANE_W-1:0] first, logic [LANE_W:0] count);
    logic [SEGS-1:0] lanes;
    lanes = '0;
    for (int k = 0; k < SEGS; k++) begin
      if (k < int'(count)) begin
        lanes[LANE_W'(k)+first] = 1'b1;
      end
    end
    return lanes;
  endfunction

  // The open frame's row holds a run from its first lane, and the next beat goes on after it
  open_row_is_run :
  assert property (@(posedge clk) disable iff (rst)
    frame_open && !frame_drop |-> frame_fill != '0 && frame_lanes == run_of(
      frame_rot, frame_fill
  ))
  else
    $error(
        "open punt row with lanes %b is no run of %0d from lane %0d",
        frame_lanes,
        frame_fill,
        frame_rot
    );

  beat_follows_open_row :
  assert property (@(posedge clk) disable iff (rst)
    frame_open && !frame_drop |-> beat_rot == frame_rot + LANE_W'(frame_fill))
  else
    $error(
        "punt beat rotation %0d does not follow the open row (lane %0d, %0d segments)",
        beat_rot,
        frame_rot,
        frame_fill
    );

  row_full_before_next :
  assert property (@(posedge clk) disable iff (rst) carry_new_row |-> carry_lanes == '1)
  else $error("open punt frame opens a row with lanes %b of its current row filled", carry_lanes);

  // Every row descriptor written holds a run of lanes from its first lane
  for (genvar r = 0; r < RUNS; r++) begin : g_run
    logic [SEGS-1:0] expected;

    assign expected = run_of(run_rot[r], (LANE_W + 1)'($countones(run_lanes[r])));

    run_from_first_lane :
    assert property (@(posedge clk) disable iff (rst)
      run_valid[r] |-> run_lanes[r] != '0 && run_lanes[r] == expected)
    else $error("punt row descriptor %0d has lanes %b", r, $sampled(run_lanes[r]));
  end

  // The open frame's rows are one run from its first row to just below the write pointer, so no
  // other frame takes a row among them
  logic [PTR_W-1:0] first_ahead;  // from the release pointer
  logic [PTR_W-1:0] row_ahead;
  logic [PTR_W-1:0] write_ahead;

  assign first_ahead = frame_first - rel_ptr;
  assign row_ahead   = frame_row - rel_ptr;
  assign write_ahead = wr_ptr - rel_ptr;

  open_rows_below_write :
  assert property (@(posedge clk) disable iff (rst)
    frame_open && !frame_drop |->
      first_ahead <= row_ahead && row_ahead < write_ahead && wr_ptr == frame_row + 1'b1)
  else $error("open punt frame's rows do not end just below write row %0d", $sampled(wr_ptr));

  // FRAME ROWS
  // A beat's frame ends leave the placement two cycles after the beat, with the frame state after
  // it, and the rows opened for it one cycle after the beat. The shadow follows the frames there
  // and counts each frame's segments and the rows it opened, the row its start found and each next
  // row of the open frame.
  typedef struct packed {
    logic valid;
    logic start;
    logic eop;
    logic error;
  } flags_t;

  flags_t [SEGS-1:0] beat_early;
  flags_t [SEGS-1:0] beat_late;
  logic [SEGS:0] opened;  // a row opened by the open frame (0) or by each new frame
  logic shadow_open;
  int unsigned shadow_segs;
  int unsigned shadow_rows;
  logic open_next;
  int unsigned segs_next;
  int unsigned rows_next;
  logic kept_short;  // a frame ends kept in other than ceil(segments / 4) rows
  int unsigned short_segs;
  int unsigned short_rows;

  function automatic int unsigned rows_for(int unsigned segs);
    return (segs + SEGS - 1) >> LANE_W;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_early  <= '0;
      beat_late   <= '0;
      opened      <= '0;
      shadow_open <= 1'b0;
      shadow_segs <= 0;
      shadow_rows <= 0;
    end else begin
      for (int s = 0; s < SEGS; s++) begin
        beat_early[s] <= '{
            valid: in_seg[s].valid,
            start: in_seg[s].start,
            eop: in_seg[s].eop,
            error: in_seg[s].error
        };
      end
      beat_late   <= beat_early;
      opened      <= {new_room, carry_new_row};
      shadow_open <= open_next;
      shadow_segs <= segs_next;
      shadow_rows <= rows_next;
    end
  end

  always_comb begin
    int unsigned slot;

    open_next  = shadow_open;
    segs_next  = shadow_segs;
    rows_next  = shadow_rows + ((shadow_open && opened[0]) ? 1 : 0);
    kept_short = 1'b0;
    short_segs = 0;
    short_rows = 0;
    slot       = 0;
    for (int s = 0; s < SEGS; s++) begin
      if (beat_late[s].valid) begin
        if (beat_late[s].start) begin
          slot      = slot + 1;
          open_next = 1'b1;
          segs_next = 1;
          rows_next = opened[slot] ? 1 : 0;
        end else if (open_next) begin
          segs_next = segs_next + 1;
        end
        if (open_next && beat_late[s].eop) begin
          if (!beat_late[s].error && !end_overflow[s] && rows_next != rows_for(segs_next)) begin
            kept_short = 1'b1;
            short_segs = segs_next;
            short_rows = rows_next;
          end
          open_next = 1'b0;
        end
      end
    end
  end

  frame_rows_kept :
  assert property (@(posedge clk) disable iff (rst) !kept_short)
  else
    $error(
        "punt frame of %0d segments kept in %0d rows", $sampled(short_segs), $sampled(short_rows)
    );

  frame_rows_open :
  assert property (@(posedge clk) disable iff (rst)
    frame_open && !frame_drop |-> rows_next <= rows_for(
      segs_next
  ))
  else
    $error(
        "open punt frame of %0d segments has %0d rows", $sampled(segs_next), $sampled(rows_next)
    );

  rows_described :
  assert property (@(posedge clk) disable iff (rst) run_valid[RUNS-1:1] == opened)
  else $error("punt rows opened %b differ from descriptors written", $sampled(opened));

  c_next_row_and_start :
  cover property (@(posedge clk) disable iff (rst) carry_new_row && new_room != '0);

  c_rotated_start :
  cover property (@(posedge clk) disable iff (rst)
    (new_room[1] && new_rot[1] != '0) || (new_room[2] && new_rot[2] != '0));

  // READ MERGE
  split_row_waits :
  assert property (@(posedge clk) disable iff (rst) row_split |-> row_ready && window_wrap != '0)
  else $error("punt row split without wrap lanes waiting");

  // The wrap lanes of a split row lie below every head, so they always lead the next beat
  wrap_leaves_next :
  assert property (@(posedge clk) disable iff (rst) issue && row_split |-> take_count != '0)
  else $error("punt row split twice");

  c_wrap_waits :
  cover property (@(posedge clk) disable iff (rst) issue && split_next && take_count != '0);

  c_wrap_then_head :
  cover property (@(posedge clk) disable iff (rst) issue && row_split && take_count >= 2);

endmodule
