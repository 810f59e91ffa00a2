// Binds the flow hash checker into every hash instance.
bind cal_nhr_hash cal_nhr_hash_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .window_valid(window.valid),
    .window      (window.window),
    .req_valid   (req.valid),
    .req         (req.req),
    .key_valid   ({g_lane[1].u_lane.valid_q[1], g_lane[0].u_lane.valid_q[1]}),
    .key         ({g_lane[1].u_lane.key, g_lane[0].u_lane.key})
);
