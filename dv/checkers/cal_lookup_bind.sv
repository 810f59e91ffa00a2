// Checkers bound into the lookup scheduler, its pipes and the ILM replicas.
bind cal_lookup_sched cal_lookup_chk u_lookup_chk (
    .clk          (clk),
    .rst          (rst),
    .desc_valid   (desc.valid),
    .desc         (desc.desc),
    .frame_release(desc.frame_release),
    .result_valid (result.valid),
    .result_res   (result.res),
    .result_pop   (result.pop),
    .rd_next      (epoch.rd_next)
);

bind cal_lookup_pipe cal_lookup_pipe_chk #(
    .PIPE(PIPE)
) u_lookup_pipe_chk (
    .clk        (clk),
    .rst        (rst),
    .in_valid   (in_valid),
    .in_seq     (in_desc.seq),
    .key_level  (key_level),
    .key_pop    (key_pop),
    .key_release(key_release),
    .req_valid  (lookup.req_valid),
    .req_ready  (lookup.req_ready),
    .req        (lookup.req),
    .rsp_valid  (lookup.rsp_valid),
    .rsp_seq    (lookup.rsp.seq),
    .rsp_read   (lookup.rsp.read),
    .meta_empty (meta_empty),
    .meta_cause (meta_head.cause),
    .rd_next    (rd_next)
);

bind cal_ilm_replica cal_ilm_replica_chk u_ilm_replica_chk (
    .clk            (clk),
    .rst            (rst),
    .wr_valid       (wr.valid),
    .wr_ready       (wr.ready),
    .wr_sweep       (wr.sweep),
    .queue_level    (queue_level),
    .queue_empty    (queue_empty),
    .write_now      (write_now),
    .ram_read       (ram_read),
    .accept         (accept),
    .access_ram_read(access_ram_read),
    .access_ctrl_we (access_ctrl_we),
    .access_slot_we (access_slot_we),
    .rsp_valid      (lookup.rsp_valid)
);
