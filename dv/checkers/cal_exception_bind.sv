// Checker bound into the exception unit.
bind cal_exception cal_exception_chk #(
    .EVENTS       (EVENTS),
    .OUTCOME_PTR_W(OUTCOME_PTR_W),
    .OUTCOME_DEPTH(OUTCOME_DEPTH),
    .PLACE_W      (PLACE_W),
    .STAGES       (STAGES)
) u_exception_chk (
    .clk(clk),
    .rst(rst),
    .punt_seg(punt_bus.seg),
    .punt_meta(punt_bus.meta),
    .punt_ready(punt_bus.ready),
    .wr_ptr(u_queue.wr_ptr),
    .rel_ptr(u_queue.rel_ptr),
    .rd_ptr(u_queue.rd_ptr),
    .event_valid({event_now.ev[2].valid, event_now.ev[1].valid, event_now.ev[0].valid}),
    .event_forward({
      event_now.ev[2].action == cal_pkg::ACT_FORWARD && event_now.ev[2].abort_kind == cal_pkg::ABORT_NONE,
      event_now.ev[1].action == cal_pkg::ACT_FORWARD && event_now.ev[1].abort_kind == cal_pkg::ABORT_NONE,
      event_now.ev[0].action == cal_pkg::ACT_FORWARD && event_now.ev[0].abort_kind == cal_pkg::ABORT_NONE
    }),
    .event_upstream(event_upstream),
    .event_named(event_named),
    .event_hit(event_hit),
    .outcome_missing(outcome_missing),
    .outcome_level(outcome_level),
    .counter(counter),
    .end_event(events.ev),
    .input_valid(events.input_valid),
    .input_cause(events.input_cause),
    .input_place(events.input_place),
    .pend_valid(pend_valid_q),
    .pend_place(pend_place_q),
    .ended(ended_q),
    .edit_first(edit_first),
    .take_input(take_input),
    .sticky_valid(sticky_valid_q),
    .sticky_cause(sticky_cause_q),
    .sticky_clear(stat.sticky_clear)
);
