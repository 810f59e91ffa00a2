// Proof harness around the editor's steering stage, punt buffer and event queue.
module cal_editor_formal_top
  import cal_pkg::*;
  import cal_editor_pkg::*;
#(
    parameter int unsigned PUNT_BOUND  = 8,
    parameter int unsigned EVENT_BOUND = 8,
    parameter bit          CHECK_PUNT  = 1'b1,
    parameter bit          CHECK_EVENT = 1'b1,
    parameter bit          CHECK_FLOW  = 1'b1,  // overflow and underflow besides the level
    parameter bit          CHECK_REACH = 1'b1
) (
    input logic clk,
    input logic rst,

    // MAIN BUFFER ROLE
    input logic advance,

    // DATA BUFFER ROLE
    input logic                 dbuf_valid,
    input cal_dseg_t [SEGS-1:0] dbuf_seg,

    // SCHEDULER ROLE
    input logic        [      1:0] result_valid,
    input cal_result_t [      1:0] result_res,
    input logic        [TTL_W-1:0] pipe_ttl
);

  localparam int unsigned STARTS_W = 3;

  // RESET
  // The run starts in reset. Registers without a reset start from any value.
  logic first_cycle = 1'b1;
  logic started = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst) begin
      started <= 1'b1;
    end
  end

  always_comb begin
    assume (rst == first_cycle);
  end

  assign checking = started && !rst;

  // UNITS
  logic                                 dbuf_pop;
  logic       [       1:0]              result_pop;
  cal_lane_t  [ LANES-1:0]              lanes;
  logic       [ LANES-1:0][CARRY_W-1:0] carries;
  cal_ahead_t [ LANES-1:0]              aheads;
  logic       [ LANES-1:0]              lane_main;
  logic       [ LANES-1:0]              lane_punt;
  cal_frame_t [FRAMES-1:0]              frames;
  cal_event_t [EVENTS-1:0]              steer_events;
  cal_seg_t   [  SEGS-1:0]              punt_seg;
  cal_meta_t  [  SEGS-1:0]              punt_meta;
  cal_event_t [EVENTS-1:0]              events_out;

  cal_editor_steer u_steer (
      .clk         (clk),
      .rst         (rst),
      .advance     (advance),
      .dbuf_valid  (dbuf_valid),
      .dbuf_seg    (dbuf_seg),
      .dbuf_pop    (dbuf_pop),
      .result_valid(result_valid),
      .result_res  (result_res),
      .result_pop  (result_pop),
      .pipe_ttl    (pipe_ttl),
      .lanes       (lanes),
      .carries     (carries),
      .aheads      (aheads),
      .lane_main   (lane_main),
      .lane_punt   (lane_punt),
      .frames      (frames),
      .events      (steer_events)
  );

  cal_editor_punt u_punt (
      .clk       (clk),
      .rst       (rst),
      .advance   (advance),
      .lanes     (lanes),
      .lane_punt (lane_punt),
      .frames    (frames),
      .events    (steer_events),
      .punt_seg  (punt_seg),
      .punt_meta (punt_meta),
      .events_out(events_out)
  );

  // SCHEDULER ROLE
  // The merge offers the next result in valid[0] and the one after it in valid[1].
  always_comb begin
    assume (!result_valid[1] || result_valid[0]);
  end

  // DATA BUFFER ROLE
  // The ingress writes beats that keep the frame structure, and the editor reads them in order, so
  // each offered beat must continue the structure of the beats popped before it.
  logic                open_q;
  logic                open_d;
  logic                structure_bad;
  logic [STARTS_W-1:0] starts;

  always_comb begin
    open_d        = open_q;
    structure_bad = 1'b0;
    starts        = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (dbuf_seg[s].abort != ABORT_NONE) begin
        if (!open_d) structure_bad = 1'b1;
        open_d = 1'b0;
      end
      if (dbuf_seg[s].abort == ABORT_OVERFLOW && (s != 0 || dbuf_seg[0].seg.valid ||
                                                   dbuf_seg[1].seg.valid || dbuf_seg[2].seg.valid ||
                                                   dbuf_seg[3].seg.valid)) begin
        structure_bad = 1'b1;
      end
      if (!dbuf_seg[s].seg.valid) begin
        if (dbuf_seg[s].seg.start || dbuf_seg[s].seg.eop) structure_bad = 1'b1;
      end else begin
        if (dbuf_seg[s].seg.start) begin
          if (open_d || dbuf_seg[s].seg.eop) structure_bad = 1'b1;
          open_d = 1'b1;
          starts = starts + 1'b1;
        end else if (!open_d) begin
          structure_bad = 1'b1;
        end
        if (dbuf_seg[s].seg.eop) begin
          open_d = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open_q <= 1'b0;
    end else if (dbuf_pop) begin
      open_q <= open_d;
    end
  end

  always_comb begin
    if (!rst && dbuf_valid) begin
      assume (!structure_bad);
      assume (starts <= STARTS_W'(MAX_OUT_STARTS));
    end
  end

  // PUNT BUFFER
  // The level after this cycle's writes and take is worked out without wrapping, so a write past
  // the depth shows as a level above it.
  int unsigned punt_level;
  int unsigned punt_next;

  assign punt_level = 32'(u_punt.u_buffer.level);
  assign punt_next  = punt_level + 32'(u_punt.u_buffer.in_count) - 32'(u_punt.u_buffer.take);

  if (CHECK_PUNT) begin : g_punt
    always_comb begin
      if (checking) begin
        punt_bound : assert (punt_level <= PUNT_BOUND);
        if (CHECK_FLOW) begin
          punt_no_underflow : assert (32'(u_punt.u_buffer.take) <= punt_level);
          punt_no_overflow : assert (punt_next <= PUNT_BOUND);
        end
      end
    end
  end

  // EVENT QUEUE
  int unsigned event_level;
  int unsigned event_next;

  assign event_level = 32'(u_punt.event_level);
  assign event_next  = event_level + 32'(u_punt.event_written) - 32'(u_punt.event_taken);

  if (CHECK_EVENT) begin : g_event
    always_comb begin
      if (checking) begin
        event_bound : assert (event_level <= EVENT_BOUND);
        if (CHECK_FLOW) begin
          event_no_underflow : assert (32'(u_punt.event_taken) <= event_level);
          event_no_overflow : assert (event_next <= EVENT_BOUND);
        end
      end
    end
  end

  // COVER
  // Five events is the most any cover run reached. A run to depth 14 found no sixth.
  if (CHECK_REACH) begin : g_reach
    always_comb begin
      if (checking) begin
        punt_full : cover (punt_level == PUNT_BOUND);
        punt_nearly_full : cover (punt_level == PUNT_BOUND - 1);
        events_five : cover (event_level == 5);
      end
    end
  end

endmodule
