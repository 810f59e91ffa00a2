// Binds the ingress checker into every ingress instance.
bind cal_ingress cal_ingress_chk u_chk (
    .clk             (clk),
    .rst             (rst),
    .wr_valid        (dbuf_wr.valid),
    .wr_seg          (dbuf_wr.seg),
    .free            (dbuf_wr.free),
    .desc_valid      (desc.valid),
    .desc            (desc.desc),
    .key_release     (desc.key_release),
    .frame_release   (desc.frame_release),
    .epoch_tag       (epoch.tag),
    .seq_next        (epoch.seq_next),
    .refused_contract(events.refused_contract),
    .refused_overflow(events.refused_overflow),
    .contract_events (events.contract_events),
    .in_flight       (u_admit.in_flight_q),
    .keys0           (u_admit.keys_q[0]),
    .keys1           (u_admit.keys_q[1]),
    .queue_count     (u_queue.count_q),
    .queue_lost      (u_queue.lost),
    .pend            (u_contract.pend_q),
    .mode            (u_contract.mode_q)
);
