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
  // Every stage moves together, and only while both buffers and the event queue can take the
  // worst case of the beat that reaches them next.
  logic advance;
  logic main_room;
  logic punt_room;

  assign advance = main_room && punt_room;

  // STEERING
  cal_lane_t  [ LANES-1:0] lanes;
  cal_frame_t [FRAMES-1:0] frames;
  cal_event_t [EVENTS-1:0] steer_events;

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
      .frames      (frames),
      .events      (steer_events)
  );

  // SHIFT
  cal_shifted_t [ LANES-1:0] shifted;
  cal_overlay_t [FRAMES-1:0] overlays;

  cal_editor_shift u_shift (
      .clk     (clk),
      .rst     (rst),
      .advance (advance),
      .lanes   (lanes),
      .frames  (frames),
      .shifted (shifted),
      .overlays(overlays)
  );

  // REWRITE
  cal_out_seg_t [MAIN_SLOTS-1:0]             slots;
  logic         [MAIN_SLOTS-1:0][RANK_W-1:0] ranks;
  logic         [   COUNT_W-1:0]             count;

  cal_editor_rewrite u_rewrite (
      .clk     (clk),
      .rst     (rst),
      .advance (advance),
      .shifted (shifted),
      .overlays(overlays),
      .slots   (slots),
      .ranks   (ranks),
      .count   (count)
  );

  // MAIN OUTPUT
  cal_editor_pack u_pack (
      .clk      (clk),
      .rst      (rst),
      .advance  (advance),
      .slots    (slots),
      .ranks    (ranks),
      .count    (count),
      .out_ready(out_bus.ready),
      .out_seg  (out_bus.seg),
      .out_meta (out_bus.meta),
      .room     (main_room)
  );

  // PUNT LANES AND EVENTS
  cal_editor_punt u_punt (
      .clk       (clk),
      .rst       (rst),
      .advance   (advance),
      .lanes     (lanes),
      .frames    (frames),
      .events    (steer_events),
      .punt_seg  (punt_lanes.seg),
      .punt_meta (punt_lanes.meta),
      .events_out(events.ev),
      .room      (punt_room)
  );

endmodule
