// Bound checker for the punt queue's placement and read merge.
module cal_punt_queue_chk
  import cal_pkg::*;
#(
    parameter int unsigned LANE_W = $clog2(SEGS)
) (
    input logic clk,
    input logic rst,

    // placement
    input logic [SEGS-1:0]             placed,
    input logic [SEGS-1:0][LANE_W-1:0] dest,
    input logic                        carry_new_row,
    input logic [SEGS-1:0]             carry_lanes,
    input logic [  SEGS:1]             new_room,
    input logic [  SEGS:1][LANE_W-1:0] new_rot,

    // read merge
    input logic issue,
    input logic row_split,
    input logic split_next,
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

  row_full_before_next :
  assert property (@(posedge clk) disable iff (rst) carry_new_row |-> carry_lanes == '1)
  else $error("open punt frame opens a row with lanes %b of its current row filled", carry_lanes);

  c_next_row_and_start :
  cover property (@(posedge clk) disable iff (rst) carry_new_row && new_room != '0);

  c_rotated_start :
  cover property (@(posedge clk) disable iff (rst)
    (new_room[1] && new_rot[1] != '0) || (new_room[2] && new_rot[2] != '0));

  // READ MERGE
  // The wrap lanes of a split row lie below every head, so they always lead the next beat
  wrap_leaves_next :
  assert property (@(posedge clk) disable iff (rst) issue && row_split |-> take_count != '0)
  else $error("punt row split twice");

  c_wrap_waits :
  cover property (@(posedge clk) disable iff (rst) issue && split_next && take_count != '0);

  c_wrap_then_head :
  cover property (@(posedge clk) disable iff (rst) issue && row_split && take_count >= 2);

endmodule
