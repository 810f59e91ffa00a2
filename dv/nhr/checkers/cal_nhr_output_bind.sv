// Binds the output checker into every resolver output.
bind cal_nhr_output cal_nhr_output_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .rd_valid     (data.valid),
    .rd_pop       (data.pop),
    .frame_release(data.frame_release),
    .buf_count    (buf_count_q),
    .res_valid    (result.valid),
    .res          (result.result),
    .res_pop      (result.pop),
    .out_seg      (out_bus.seg),
    .out_meta     (out_bus.meta),
    .out_ready    (out_bus.ready),
    .ends         (events.ends)
);
