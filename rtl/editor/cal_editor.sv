// Label editor: steering, label rewrite, byte realignment and output packing.
module cal_editor
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    input logic              clk,
    input logic              rst,
          cal_dbuf_rd_if.snk dbuf_rd,
          cal_result_if.snk  result,
          cal_cfg_if.user    cfg,
          cal_seg_bus_if.src out_bus,
          cal_seg_bus_if.src punt_lanes,
          cal_event_if.edt   events
);

  // PIPELINE ADVANCE
  // Every stage moves together, and only while the main buffer can take the worst case of the
  // beat that reaches it next. The punt buffer and the event queue have no room flag. They drain
  // four segments and three events a cycle, and under any input the ingress can send they hold
  // at most 8 segments and 5 events.
  logic                                 advance;

  // STEERING
  cal_lane_t  [ LANES-1:0]              lanes;
  logic       [ LANES-1:0][CARRY_W-1:0] carries;
  cal_ahead_t [ LANES-1:0]              aheads;
  logic       [ LANES-1:0]              lane_main;
  logic       [ LANES-1:0]              lane_punt;
  cal_frame_t [FRAMES-1:0]              frames;
  cal_event_t [EVENTS-1:0]              steer_events;

  cal_editor_steer u_steer (
      .clk         (clk),
      .rst         (rst),
      .advance     (advance),
      .dbuf_valid  (dbuf_rd.valid),
      .dbuf_seg    (dbuf_rd.seg),
      .dbuf_pop    (dbuf_rd.pop),
      .result_valid(result.valid),
      .result_res  (result.res),
      .result_pop  (result.pop),
      .pipe_ttl    (cfg.pipe_ttl),
      .lanes       (lanes),
      .carries     (carries),
      .aheads      (aheads),
      .lane_main   (lane_main),
      .lane_punt   (lane_punt),
      .frames      (frames),
      .events      (steer_events)
  );

  // SHIFT
  cal_shifted_t [ LANES-1:0] shifted;
  logic         [ LANES-1:0] shifted_valid;
  cal_extra_t   [ LANES-1:0] extras;
  logic         [ LANES-1:0] extra_valid;
  cal_edit_t    [FRAMES-1:0] edits;

  cal_editor_shift u_shift (
      .clk          (clk),
      .rst          (rst),
      .advance      (advance),
      .lanes        (lanes),
      .carries      (carries),
      .aheads       (aheads),
      .lane_main    (lane_main),
      .frames       (frames),
      .shifted      (shifted),
      .shifted_valid(shifted_valid),
      .extras       (extras),
      .extra_valid  (extra_valid),
      .edits        (edits)
  );

  // REWRITE
  cal_main_seg_t [     LANES-1:0]             mains;
  logic          [     LANES-1:0]             main_valid;
  cal_extra_t    [     LANES-1:0]             gained;
  logic          [     LANES-1:0]             gained_valid;
  logic          [MAIN_SLOTS-1:0][RANK_W-1:0] ranks;
  logic          [   COUNT_W-1:0]             count;

  cal_editor_rewrite u_rewrite (
      .clk          (clk),
      .rst          (rst),
      .advance      (advance),
      .shifted      (shifted),
      .shifted_valid(shifted_valid),
      .extras       (extras),
      .extra_valid  (extra_valid),
      .edits        (edits),
      .mains        (mains),
      .main_valid   (main_valid),
      .gained       (gained),
      .gained_valid (gained_valid),
      .ranks        (ranks),
      .count        (count)
  );

  // MAIN OUTPUT
  cal_editor_pack u_pack (
      .clk         (clk),
      .rst         (rst),
      .advance     (advance),
      .mains       (mains),
      .main_valid  (main_valid),
      .gained      (gained),
      .gained_valid(gained_valid),
      .ranks       (ranks),
      .count       (count),
      .out_ready   (out_bus.ready),
      .out_seg     (out_bus.seg),
      .out_meta    (out_bus.meta),
      .room        (advance)
  );

  // PUNT LANES AND EVENTS
  cal_editor_punt u_punt (
      .clk       (clk),
      .rst       (rst),
      .advance   (advance),
      .lanes     (lanes),
      .lane_punt (lane_punt),
      .frames    (frames),
      .events    (steer_events),
      .punt_seg  (punt_lanes.seg),
      .punt_meta (punt_lanes.meta),
      .events_out(events.ev)
  );

endmodule
