// Binds the ingress checker into every resolver ingress.
bind cal_nhr_ingress cal_nhr_ingress_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .in_ready     (in_bus.ready),
    .wr_valid     (wr_valid),
    .fifo_level   (fifo_level),
    .rd_valid     (data.valid),
    .rd_pop       (data.pop),
    .frame_release(data.frame_release),
    .frames       (frames_q),
    .window_valid (windows.valid),
    .window       (windows.window),
    .seq_next     (epoch.seq_next),
    .queue_lost   (u_window.queue_lost),
    .window_late  (u_window.open_q && u_window.done_valid[0] && !u_window.done_aborted[0])
);
