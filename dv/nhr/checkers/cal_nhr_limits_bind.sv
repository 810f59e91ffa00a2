// Binds the limits checker into the resolver's top level.
bind cal_nhr_top cal_nhr_limits_chk u_limits_chk (
    .clk             (clk),
    .rst             (rst),
    .in_valid        (in_valid),
    .in_start        (in_start),
    .in_ready        (in_ready),
    .out_valid       (out_valid),
    .out_start       (out_start),
    .out_ready       (out_ready),
    .wr_valid        (u_ingress.wr_valid),
    .wr_seg          (u_ingress.wr_seg),
    .fifo_level      (u_ingress.fifo_level),
    .refused_contract(events.refused_contract),
    .frame_release   (data.frame_release),
    .buf_seg         (u_output.buf_q),
    .consumed        (u_output.consumed),
    .made            (u_output.made),
    .made_seg        (u_output.beat_seg),
    .out_reg_valid   (u_output.out_valid_q),
    .out_reg_seg     (u_output.out_seg_q),
    .skid_valid      (u_output.skid_valid_q),
    .skid_seg        (u_output.skid_seg_q)
);
