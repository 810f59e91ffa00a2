// Bound checker for the punt queue's placement and read merge.
module cal_punt_queue_chk
  import cal_pkg::*;
#(
    parameter int unsigned LANE_W = $clog2(SEGS),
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

    // row descriptor writes
    input logic [RUNS-1:0]             run_valid,
    input logic [RUNS-1:0][  SEGS-1:0] run_lanes,
    input logic [RUNS-1:0][LANE_W-1:0] run_rot,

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

  c_next_row_and_start :
  cover property (@(posedge clk) disable iff (rst) carry_new_row && new_room != '0);

  c_rotated_start :
  cover property (@(posedge clk) disable iff (rst)
    (new_room[1] && new_rot[1] != '0) || (new_room[2] && new_rot[2] != '0));

  for (genvar r = 0; r < RUNS; r++) begin : g_run
    run_starts_at_first_lane :
    assert property (@(posedge clk) disable iff (rst) run_valid[r] |-> run_lanes[r][run_rot[r]])
    else
      $error(
          "punt row descriptor with lanes %b has no segment in its first lane %0d",
          run_lanes[r],
          run_rot[r]
      );
  end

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
