// Transaction checker bound into the top level.
bind cal_top cal_txn_chk #(
    .ILM_ENTRIES(ILM_ENTRIES)
) u_txn_chk (
    .clk         (clk),
    .rst         (rst),
    .cmd_push    (commands.push),
    .cmd         (commands.cmd),
    .cmd_refused (commands.refused),
    .epoch_tag   (epoch.tag),
    .epoch_base  (epoch.base),
    .desc_valid  (descriptors.valid),
    .desc        (descriptors.desc),
    .req_valid   ({lookup1.req_valid, lookup0.req_valid}),
    .req_ready   ({lookup1.req_ready, lookup0.req_ready}),
    .rsp_valid   ({lookup1.rsp_valid, lookup0.rsp_valid}),
    .rsp         ({lookup1.rsp, lookup0.rsp}),
    .wr_valid    ({ilm_wr1.valid, ilm_wr0.valid}),
    .wr_ready    ({ilm_wr1.ready, ilm_wr0.ready}),
    .wr_sweep    ({ilm_wr1.sweep, ilm_wr0.sweep}),
    .wr          ({ilm_wr1.wr, ilm_wr0.wr}),
    .pipe_valid  (u_sched.res_valid),
    .pipe_res    (u_sched.res),
    .pipe_pop    (u_sched.res_pop),
    .result_valid(result.valid),
    .result_res  (result.res),
    .result_pop  (result.pop)
);
