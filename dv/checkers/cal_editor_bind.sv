// Binds the editor checker into every editor instance.
bind cal_editor cal_editor_chk u_editor_chk (
    .clk          (clk),
    .rst          (rst),
    .dbuf_valid   (dbuf_rd.valid),
    .dbuf_seg     (dbuf_rd.seg),
    .dbuf_pop     (dbuf_rd.pop),
    .result_valid (result.valid),
    .result_res   (result.res),
    .result_pop   (result.pop),
    .out_seg      (out_bus.seg),
    .out_meta     (out_bus.meta),
    .out_ready    (out_bus.ready),
    .punt_seg     (punt_lanes.seg),
    .punt_meta    (punt_lanes.meta),
    .ev           (events.ev),
    .main_level   (u_pack.u_buffer.level),
    .punt_level   (u_punt.u_buffer.level),
    .event_level  (u_punt.event_level),
    .punt_written (u_punt.u_buffer.in_count),
    .punt_taken   (u_punt.u_buffer.take),
    .event_written(u_punt.event_written),
    .event_taken  (u_punt.event_taken)
);
