// Checker of the proved properties, bound into the resolver's top level.
bind cal_nhr_top cal_nhr_formal_props_chk #(
    .NH_ENTRIES(NH_ENTRIES)
) u_formal_props_chk (
    .clk          (clk),
    .rst          (rst),
    // Inside the update engine, the only such names in this file
    .flip         (u_update.u_core.flip),
    .commit_state (u_update.u_core.u_commit.state),
    .tag          (epoch.tag),
    .seq_next     (epoch.seq_next),
    .last_state   (commands.last_state),
    .last_boundary(commands.last_boundary),
    .wr_valid     (wr0.valid),
    .wr           (wr0.wr),
    .key_pop      ({u_lookup.u_pipe1.key_pop, u_lookup.u_pipe0.key_pop}),
    .key_nh       ({u_lookup.u_pipe1.key_head.nh, u_lookup.u_pipe0.key_head.nh}),
    .nh_done      ({u_lookup.u_pipe1.nh_valid[2], u_lookup.u_pipe0.nh_valid[2]}),
    .nh_seq       ({u_lookup.u_pipe1.nh_last.seq, u_lookup.u_pipe0.nh_last.seq}),
    .nh_epoch     ({u_lookup.u_pipe1.nh_last.epoch, u_lookup.u_pipe0.nh_last.epoch}),
    .nh_cause     ({u_lookup.u_pipe1.nh_last.cause, u_lookup.u_pipe0.nh_last.cause}),
    .entry_hit    ({u_lookup.u_pipe1.entry_hit, u_lookup.u_pipe0.entry_hit}),
    .slot         ({u_lookup.u_pipe1.slot, u_lookup.u_pipe0.slot}),
    .bucket_read  ({u_lookup.u_pipe1.bucket_read, u_lookup.u_pipe0.bucket_read}),
    .bucket_seq   ({u_lookup.u_pipe1.select_stage.seq, u_lookup.u_pipe0.select_stage.seq}),
    .path_read    ({u_lookup.u_pipe1.path_read, u_lookup.u_pipe0.path_read}),
    .path_seq     ({u_lookup.u_pipe1.bucket_last.seq, u_lookup.u_pipe0.bucket_last.seq}),
    .path_done    ({u_lookup.u_pipe1.path_done, u_lookup.u_pipe0.path_done}),
    .path_done_seq({u_lookup.u_pipe1.path_stage[1].seq, u_lookup.u_pipe0.path_stage[1].seq}),
    .rd_next      (epoch.rd_next),
    .selecting    ({u_lookup.u_pipe1.path_valid[2] &&
                        (u_lookup.u_pipe1.path_last.cause == cal_nhr_pkg::NCAUSE_NONE),
                    u_lookup.u_pipe0.path_valid[2] &&
                        (u_lookup.u_pipe0.path_last.cause == cal_nhr_pkg::NCAUSE_NONE)}),
    .result       ({u_lookup.u_pipe1.result, u_lookup.u_pipe0.result}),
    .primary_group({u_lookup.u_pipe1.path.primary.group, u_lookup.u_pipe0.path.primary.group}),
    .event_valid  (prot_valid),
    .event_group  (prot_group),
    .cmd_valid    (prot.cmd_valid),
    .cmd_up       (prot.cmd_up),
    .cmd_group    (prot.cmd_group),
    .cmd_refused  (prot.cmd_refused)
);
