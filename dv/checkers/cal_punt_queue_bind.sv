// Binds the punt queue checker into every punt queue instance.
bind cal_punt_queue cal_punt_queue_chk u_punt_queue_chk (
    .clk          (clk),
    .rst          (rst),
    .placed       (u_place.lane_placed),
    .dest         (u_place.lane_dest),
    .carry_new_row(u_place.carry_new_row),
    .carry_lanes  (u_place.run_lanes_next[0]),
    .new_room     (u_place.slot_room[SEGS:1]),
    .new_rot      (u_place.slot_rot[SEGS:1]),
    .frame_open   (u_place.frame_open),
    .frame_drop   (u_place.frame_drop),
    .frame_fill   (u_place.frame_fill),
    .frame_rot    (u_place.frame_rot),
    .frame_lanes  (u_place.frame_lanes),
    .beat_rot     (u_place.beat_rot),
    .issue        (issue),
    .row_split    (row_split),
    .split_next   (split_next),
    .take_count   (take_count)
);
