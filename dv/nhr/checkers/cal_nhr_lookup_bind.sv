// Checkers bound into the resolver lookup, its pipes and their replicas.
bind cal_nhr_lookup cal_nhr_lookup_chk u_lookup_chk (
    .clk         (clk),
    .rst         (rst),
    .req_valid   (req.valid),
    .req         (req.req),
    .pipe_valid  (pipe_valid),
    .pipe_req    (pipe_req),
    .result_valid(result.valid),
    .result      (result.result),
    .result_pop  (result.pop),
    .rd_next     (epoch.rd_next)
);

bind cal_nhr_pipe cal_nhr_pipe_chk #(
    .PIPE(PIPE)
) u_pipe_chk (
    .clk          (clk),
    .rst          (rst),
    .req_valid    (req_valid),
    .req_seq      (req.seq),
    .key_full     (key_full),
    .key_empty    (key_empty),
    .key_pop      (key_pop),
    .key_seq      (key_head.seq),
    .read_ready   (read_ready),
    .path_done    (path_done),
    .path_done_seq(path_stage[1].seq),
    .select_valid (path_valid[2]),
    .select_seq   (path_last.seq),
    .done_valid   (done_valid),
    .done_seq     (done.seq),
    .result_full  (result_full),
    .result_empty (result_empty),
    .res_pop      (res_pop),
    .rd_next      (rd_next)
);

bind cal_nhr_replica cal_nhr_replica_chk u_replica_chk (
    .clk               (clk),
    .rst               (rst),
    .wr_valid          (wr.valid),
    .wr_ready          (wr.ready),
    .wr_sweep          (wr.sweep),
    .wr_idle           (wr.idle),
    .queue_level       (queue_level),
    .queue_empty       (queue_empty),
    .write_now         (write_now),
    .read_request      (read_request),
    .nh_read           (nh_read),
    .nh_access_read    (nh_access_read),
    .nh_access_ctrl_we (nh_access_ctrl_we),
    .nh_access_slot_we (nh_access_slot_we),
    .bucket_read       (bucket_read),
    .bucket_write      (bucket_wr_we),
    .path_read         (path_read),
    .path_write        (path_wr_we),
    .bucket_access_read(bucket_access_read),
    .bucket_access_we  (bucket_access_we),
    .path_access_read  (path_access_read),
    .path_access_we    (path_access_we)
);
