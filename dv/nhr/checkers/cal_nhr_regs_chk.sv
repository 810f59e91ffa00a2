// Bound checker for the resolver's register block.
module cal_nhr_regs_chk
  import cal_pkg::*;
  import cal_nhr_pkg::*;
#(
    parameter int unsigned PLACE_W = 11
) (
    input logic clk,
    input logic rst,

    // AXI4-Lite
    input logic        awvalid,
    input logic        awready,
    input logic [11:0] awaddr,
    input logic        wvalid,
    input logic        wready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic [11:0] araddr,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,

    // command push
    input logic                       push,
    input logic                       refused,
    input logic                       full,
    input logic [NHR_ERR_FLAGS_W-1:0] err_flags,

    // protection flag clear
    input logic clear_valid,

    // events
    input nhr_end_t [NHR_ENDS-1:0] ends,
    input logic                    input_valid,
    input logic     [   SEQ_W-1:0] input_place,

    // sticky and interrupt
    input logic                   sticky_clear,
    input logic                   sticky_valid,
    input logic [NHR_CAUSE_W-1:0] sticky_cause,
    input logic [    PLACE_W-1:0] ended,
    input logic                   pend_valid,
    input logic [    PLACE_W-1:0] pend_place,
    input logic                   edit_first,
    input logic                   take_input,
    input logic [            1:0] irq_enable,
    input logic                   any_flag,
    input logic                   irq
);

  // A pending input cause waits for at most the frames the resolver holds, plus those ending in the
  // event stages.
  localparam int unsigned PLACE_BOUND = NHR_FRAMES_MAX + 4 * NHR_ENDS;

  // READY AND INTERRUPT IN RESET
  // From rst itself, because $past(rst) has no defined value at the first edge
  no_ready_in_reset :
  assert property (@(posedge clk) rst |=> !awready && !wready && !arready)
  else $error("AXI ready high during reset");

  no_irq_in_reset :
  assert property (@(posedge clk) rst |=> !irq)
  else $error("irq high during reset");

  // SLAVE SIDE
  bvalid_held :
  assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("write response dropped or changed before bready");

  rvalid_held :
  assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("read response dropped or changed before rready");

  // MASTER SIDE, checks the driver
  awvalid_held :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $error("awvalid dropped or awaddr changed before awready");

  wvalid_held :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else $error("wvalid dropped or wdata changed before wready");

  arvalid_held :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $error("arvalid dropped or araddr changed before arready");

  // COMMAND PUSH
  push_or_refuse :
  assert property (@(posedge clk) disable iff (rst) !(push && refused))
  else $error("a push both accepted and refused");

  push_never_full :
  assert property (@(posedge clk) disable iff (rst) push |-> $past(!full))
  else $error("command pushed into a full FIFO");

  refuse_sets_flag :
  assert property (@(posedge clk) disable iff (rst) refused |-> err_flags[NERR_PUSH_FULL])
  else $error("refused push without ERR_PUSH_FULL");

  no_push_while_flagged :
  assert property (@(posedge clk) disable iff (rst) push |-> $past(!err_flags[NERR_PUSH_FULL]))
  else $error("command pushed while ERR_PUSH_FULL was set");

  // CLEAR PULSES
  sticky_clear_pulse :
  assert property (@(posedge clk) disable iff (rst) sticky_clear |=> !sticky_clear)
  else $error("sticky clear longer than one cycle");

  flag_clear_pulse :
  assert property (@(posedge clk) disable iff (rst) clear_valid |=> !clear_valid)
  else $error("protection flag clear longer than one cycle");

  // FRAME ENDS IN NUMBER ORDER
  // Every numbered frame ends once, in number order, so the ends carry consecutive numbers.
  logic [SEQ_W-1:0] ends_seen_q;
  logic [SEQ_W-1:0] ends_seen_next;
  logic [NHR_ENDS-1:0] end_out_of_order;

  always_comb begin
    ends_seen_next = ends_seen_q;
    for (int i = 0; i < NHR_ENDS; i++) begin
      end_out_of_order[i] = ends[i].valid && (ends[i].seq != ends_seen_next);
      if (ends[i].valid) begin
        ends_seen_next = ends_seen_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ends_seen_q <= '0;
    end else begin
      ends_seen_q <= ends_seen_next;
    end
  end

  ends_numbered_in_order :
  assert property (@(posedge clk) disable iff (rst) end_out_of_order == '0)
  else $error("frame end out of number order, %0d frames ended before", ends_seen_q);

  // INPUT CAUSES
  logic [SEQ_W-1:0] last_place_q;
  logic             seen_input_q;
  logic [SEQ_W-1:0] place_step;
  logic [SEQ_W-1:0] place_lead;

  assign place_step = input_place - last_place_q;
  assign place_lead = input_place - ends_seen_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_place_q <= '0;
      seen_input_q <= 1'b0;
    end else if (input_valid) begin
      last_place_q <= input_place;
      seen_input_q <= 1'b1;
    end
  end

  input_places_in_order :
  assert property (@(posedge clk) disable iff (rst)
    input_valid && seen_input_q |-> !place_step[SEQ_W-1])
  else $error("input cause at place %0d after one at %0d", input_place, last_place_q);

  input_before_its_frames_end :
  assert property (@(posedge clk) disable iff (rst) input_valid |-> !place_lead[SEQ_W-1])
  else $error("input cause at place %0d named after frame %0d ended", input_place, ends_seen_q - 1);

  // STICKY
  logic [PLACE_W-1:0] pend_lead;

  assign pend_lead = pend_place - ended + PLACE_W'(NHR_ENDS - 1);

  sticky_names_a_cause :
  assert property (@(posedge clk) disable iff (rst) sticky_valid |-> sticky_cause != NCAUSE_NONE)
  else $error("STICKY valid without a cause");

  sticky_held_until_clear :
  assert property (@(posedge clk) disable iff (rst)
    sticky_valid && !sticky_clear |=> sticky_valid && $stable(
      sticky_cause
  ))
  else $error("STICKY changed while valid");

  pending_only_while_clear :
  assert property (@(posedge clk) disable iff (rst) pend_valid |-> !sticky_valid)
  else $error("input cause pending while STICKY is valid");

  pending_within_bound :
  assert property (@(posedge clk) disable iff (rst)
    pend_valid |-> pend_lead <= PLACE_W'(PLACE_BOUND + NHR_ENDS - 1))
  else $error("pending input cause at place %0d with %0d frames ended", pend_place, ended);

  pending_taken_when_reached :
  assert property (@(posedge clk) disable iff (rst)
    pend_valid && pend_lead <= PLACE_W'(NHR_ENDS - 1) && !sticky_clear |-> edit_first || take_input)
  else $error("input cause at place %0d kept pending after its frames ended", pend_place);

  // INTERRUPT
  irq_has_a_source :
  assert property (@(posedge clk) disable iff (rst) irq |-> $past(
      irq_enable[0] && sticky_valid || irq_enable[1] && any_flag
  ))
  else $error("irq without an enabled source");

  irq_follows_sources :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && $past(
      irq_enable[0] && sticky_valid || irq_enable[1] && any_flag
  ) |-> irq)
  else $error("irq low with an enabled source");

  // COVER
  c_three_ends :
  cover property (@(posedge clk) disable iff (rst) ends[0].valid && ends[1].valid && ends[2].valid);

  c_three_causes :
  cover property (@(posedge clk) disable iff (rst)
    ends[0].valid && ends[0].cause != NCAUSE_NONE && ends[1].valid &&
    ends[1].cause != NCAUSE_NONE && ends[2].valid && ends[2].cause != NCAUSE_NONE);

  c_pending_taken :
  cover property (@(posedge clk) disable iff (rst) pend_valid && take_input && !sticky_clear);

  c_edit_before_pending :
  cover property (@(posedge clk) disable iff (rst) pend_valid && edit_first && !sticky_clear);

  c_refused_push :
  cover property (@(posedge clk) disable iff (rst) refused);

  c_input_cause :
  cover property (@(posedge clk) disable iff (rst) input_valid);

endmodule
