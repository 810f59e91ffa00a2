// Checker bound into the protection state.
bind cal_nhr_prot cal_nhr_prot_chk u_prot_chk (
    .clk         (clk),
    .rst         (rst),
    .prot_valid  (prot_valid),
    .prot_group  (prot_group),
    .down_state  (down_state),
    .down        (prot.down),
    .flags       (prot.flags),
    .clear_valid (prot.clear_valid),
    .clear_window(prot.clear_window),
    .clear_mask  (prot.clear_mask),
    .cmd_valid   (prot.cmd_valid),
    .cmd_up      (prot.cmd_up),
    .cmd_group   (prot.cmd_group),
    .cmd_refused (prot.cmd_refused),
    .events      (prot.events)
);
