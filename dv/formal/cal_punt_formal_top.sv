// Proof harness around the punt queue's placement.
module cal_punt_formal_top
  import cal_pkg::*;
#(
    parameter int unsigned ROW_W       = 3,
    parameter bit          CHECK_RULES = 1'b1,
    parameter bit          CHECK_ROWS  = 1'b1,
    parameter bit          CHECK_REACH = 1'b1,
    parameter bit          INVARIANTS  = 1'b1   // clear for a bounded run of the properties alone
) (
    input logic clk,
    input logic rst,

    // PUNT SEGMENT BUFFER ROLE
    input cal_seg_t   [SEGS-1:0] in_seg,
    input cal_cause_e [SEGS-1:0] in_cause,

    // READ SIDE ROLE
    input logic [ROW_W:0] limit
);

  localparam int unsigned PTR_W = ROW_W + 1;
  localparam int unsigned RUNS = SEGS + 2;
  localparam int unsigned LANE_W = $clog2(SEGS);
  localparam int unsigned ROWS = 2 ** ROW_W;
  localparam int unsigned MAX_STARTS = 2;
  localparam int unsigned STARTS_W = $clog2(SEGS + 1);
  localparam int unsigned RUN_CARRY_NEXT = 1;
  localparam int unsigned SEG_COUNT_W = ROW_W + LANE_W + 2;
  localparam int unsigned ROW_COUNT_W = ROW_W + 2;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [LANE_W:0] fill_t;
  typedef logic [SEG_COUNT_W-1:0] seg_count_t;
  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  // Rows from one pointer forward to another, around the ring
  function automatic ptr_t distance(ptr_t from, ptr_t to);
    return to - from;
  endfunction

  // RESET
  // Registers without a reset start from any value.
  logic first_cycle;
  logic checking;

  cal_formal_reset u_reset (
      .clk        (clk),
      .rst        (rst),
      .first_cycle(first_cycle),
      .checking   (checking)
  );

  // UNIT
  ptr_t                              wr_ptr;
  ptr_t                              rel_ptr;
  logic       [SEGS-1:0]             end_valid;
  logic       [SEGS-1:0]             end_overflow;
  logic       [SEGS-1:0]             mem_we;
  logic       [SEGS-1:0][ ROW_W-1:0] mem_waddr;
  cal_seg_t   [SEGS-1:0]             mem_seg;
  cal_cause_e [SEGS-1:0]             mem_cause;
  logic       [RUNS-1:0]             run_valid;
  logic       [RUNS-1:0][ ROW_W-1:0] run_row;
  logic       [RUNS-1:0][  SEGS-1:0] run_lanes;
  logic       [RUNS-1:0][LANE_W-1:0] run_rot;
  logic       [RUNS-1:0]             run_start;

  cal_punt_place #(
      .ROW_W(ROW_W),
      .PTR_W(PTR_W),
      .RUNS(RUNS),
      .LANE_IDX_W(LANE_W)
  ) u_place (
      .clk         (clk),
      .rst         (rst),
      .in_seg      (in_seg),
      .in_cause    (in_cause),
      .limit       (limit),
      .wr_ptr      (wr_ptr),
      .rel_ptr     (rel_ptr),
      .end_valid   (end_valid),
      .end_overflow(end_overflow),
      .mem_we      (mem_we),
      .mem_waddr   (mem_waddr),
      .mem_seg     (mem_seg),
      .mem_cause   (mem_cause),
      .run_valid   (run_valid),
      .run_row     (run_row),
      .run_lanes   (run_lanes),
      .run_rot     (run_rot),
      .run_start   (run_start)
  );

  // PUNT SEGMENT BUFFER ROLE
  // The buffer sends its segments from lane 0 up, with start and end only on valid lanes and at
  // most two starts a beat. Frame structure is left free, so a beat may cut the open frame, end a
  // frame that was never opened or carry segments outside any frame.
  always_comb begin
    logic [STARTS_W-1:0] starts;
    starts = '0;
    for (int s = 0; s < SEGS; s++) begin
      starts = starts + STARTS_W'(in_seg[s].valid && in_seg[s].start);
      if (!in_seg[s].valid) begin
        assume (!in_seg[s].start && !in_seg[s].eop);
      end
      if (s + 1 < SEGS && in_seg[s+1].valid) begin
        assume (in_seg[s].valid);
      end
    end
    assume (starts <= STARTS_W'(MAX_STARTS));
  end

  // READ SIDE ROLE
  // The queue drives the limit one ring past its read pointer. The read pointer is 0 after reset
  // and then advances by any number of rows up to the release pointer of the cycle before. The
  // queue's own read pointer trails the release pointer by one cycle more, so this allows more.
  ptr_t limit_q;
  ptr_t rel_seen;
  logic after_reset;
  ptr_t read_q;
  ptr_t read_now;

  always_ff @(posedge clk) begin
    limit_q     <= limit;
    after_reset <= rst;
    if (rst) begin
      rel_seen <= '0;
    end else begin
      rel_seen <= rel_ptr;
    end
  end

  assign read_q   = limit_q - ptr_t'(ROWS);
  assign read_now = limit - ptr_t'(ROWS);

  always_comb begin
    if (!rst) begin
      if (after_reset) begin
        assume (read_now == '0);
      end else begin
        assume (distance(read_q, read_now) <= distance(read_q, rel_seen));
      end
    end
  end

  // PLACEMENT RULES
  // Lanes of a row holding its first count segments from lane first
  function automatic logic [SEGS-1:0] run_of(lane_t first, fill_t count);
    logic [SEGS-1:0] lanes;
    lanes = '0;
    for (int k = 0; k < SEGS; k++) begin
      if (fill_t'(k) < count) begin
        lanes[lane_t'(k)+first] = 1'b1;
      end
    end
    return lanes;
  endfunction

  logic                      open_live;  // a frame is open and has rows
  logic [SEGS-1:0]           open_run;  // lanes the open row must hold
  logic [RUNS-1:0][SEGS-1:0] run_expected;  // lanes each run must hold

  assign open_live = u_place.frame_open && !u_place.frame_drop;
  assign open_run  = run_of(u_place.frame_rot, u_place.frame_fill);

  always_comb begin
    for (int r = 0; r < RUNS; r++) begin
      run_expected[r] = run_of(run_rot[r], fill_t'($countones(run_lanes[r])));
    end
  end

  if (CHECK_RULES) begin : g_rules
    for (genvar s = 0; s < SEGS; s++) begin : g_lane
      for (genvar t = s + 1; t < SEGS; t++) begin : g_other
        always_comb begin
          if (checking && u_place.lane_placed[s] && u_place.lane_placed[t]) begin
            lanes_distinct : assert (u_place.lane_dest[s] != u_place.lane_dest[t]);
          end
        end
      end
    end

    // Every row descriptor written holds a run of lanes from its first lane
    for (genvar r = 0; r < RUNS; r++) begin : g_run
      always_comb begin
        if (checking && run_valid[r]) begin
          run_from_first_lane : assert (run_lanes[r] != '0 && run_lanes[r] == run_expected[r]);
        end
      end
    end

    always_comb begin
      if (checking) begin
        if (u_place.carry_new_row) begin
          row_full_before_next : assert (u_place.run_lanes_next[0] == '1);
        end
        if (open_live) begin
          open_row_is_run :
          assert (u_place.frame_fill != '0 && u_place.frame_fill <= fill_t'(SEGS) &&
                  u_place.frame_lanes == open_run);
          beat_follows_open_row :
          assert (u_place.beat_rot == u_place.frame_rot + lane_t'(u_place.frame_fill));
        end
      end
    end
  end

  // FRAME SHADOW
  // The ends of a beat leave the placement two cycles after the beat, together with the frame state
  // after it, so the shadow reads the beat two cycles late and the rows opened for it one cycle
  // late. A frame's rows are the row its start finds and each next row the open frame opens, which
  // are the rows the write pointer passes for it.
  typedef struct packed {
    logic valid;
    logic start;
    logic eop;
    logic error;
  } flags_t;

  flags_t     [SEGS-1:0] beat_early;
  flags_t     [SEGS-1:0] beat_late;
  logic       [  SEGS:0] opened;  // a row opened by the open frame (0) or by each new frame
  logic                  shadow_open;
  seg_count_t            shadow_segs;
  row_count_t            shadow_rows;
  logic                  open_next;
  seg_count_t            segs_next;
  row_count_t            rows_next;
  logic                  kept_end;  // a frame of the beat ends kept
  logic                  kept_short;  // and its rows are not ceil(segments / 4)
  row_count_t            kept_rows;  // rows of the last frame that ended kept
  logic                  kept_then_start;  // a frame of two or more rows ends kept, then one starts

  function automatic row_count_t rows_for(seg_count_t segs);
    return row_count_t'((segs + seg_count_t'(SEGS - 1)) >> LANE_W);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_early <= '0;
      beat_late  <= '0;
      opened     <= '0;
    end else begin
      opened <= {u_place.slot_room[SEGS:1], u_place.carry_new_row};
      for (int s = 0; s < SEGS; s++) begin
        beat_early[s] <= '{
            valid: in_seg[s].valid,
            start: in_seg[s].start,
            eop: in_seg[s].eop,
            error: in_seg[s].error
        };
      end
      beat_late <= beat_early;
    end
  end

  always_comb begin
    logic [STARTS_W-1:0] slot;
    logic                kept_long;

    open_next       = shadow_open;
    segs_next       = shadow_segs;
    rows_next       = shadow_rows;
    kept_end        = 1'b0;
    kept_short      = 1'b0;
    kept_rows       = '0;
    kept_then_start = 1'b0;
    kept_long       = 1'b0;
    slot            = '0;

    if (shadow_open) begin
      rows_next = rows_next + row_count_t'(opened[0]);
    end

    for (int s = 0; s < SEGS; s++) begin
      if (beat_late[s].valid) begin
        if (beat_late[s].start) begin
          kept_then_start = kept_then_start || kept_long;
          slot            = slot + 1'b1;
          open_next       = 1'b1;
          segs_next       = seg_count_t'(1);
          rows_next       = row_count_t'(opened[slot]);
        end else if (open_next) begin
          segs_next = segs_next + 1'b1;
        end
        if (open_next && beat_late[s].eop) begin
          if (!beat_late[s].error && !end_overflow[s]) begin
            kept_end  = 1'b1;
            kept_rows = rows_next;
            kept_long = rows_next >= row_count_t'(2);
            if (rows_next != rows_for(segs_next)) begin
              kept_short = 1'b1;
            end
          end
          open_next = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_open <= 1'b0;
      shadow_segs <= '0;
      shadow_rows <= '0;
    end else begin
      shadow_open <= open_next;
      shadow_segs <= segs_next;
      shadow_rows <= rows_next;
    end
  end

  if (CHECK_ROWS) begin : g_rows
    always_comb begin
      if (checking) begin
        frame_rows_kept : assert (!kept_short);
        rows_described : assert (run_valid[RUNS-1:RUN_CARRY_NEXT] == opened);
        if (open_live) begin
          frame_rows_open : assert (rows_next <= rows_for(segs_next));
        end
      end
    end
  end

  // INDUCTION INVARIANTS
  // The shadow follows the unit's frame state. The open frame's rows are one run ending just below
  // the write pointer, at or past the release pointer, and the read pointer trails the release
  // pointer by at most one ring.
  ptr_t first_ahead;  // from the release pointer
  ptr_t row_ahead;
  ptr_t write_ahead;
  ptr_t seen_lead;  // from the read pointer
  ptr_t release_lead;
  ptr_t write_lead;
  ptr_t open_span;  // from the open frame's first row to its current row

  assign first_ahead  = distance(rel_ptr, u_place.frame_first);
  assign row_ahead    = distance(rel_ptr, u_place.frame_row);
  assign write_ahead  = distance(rel_ptr, wr_ptr);
  assign seen_lead    = distance(read_now, rel_seen);
  assign release_lead = distance(read_now, rel_ptr);
  assign write_lead   = distance(read_now, wr_ptr);
  assign open_span    = distance(u_place.frame_first, u_place.frame_row);

  if (CHECK_ROWS && INVARIANTS) begin : g_invariants
    always_comb begin
      if (checking) begin
        frame_open_follows : assert (open_next == u_place.frame_open);
        if (open_live) begin
          frame_fill_follows :
          assert (rows_next != '0 && segs_next ==
                  seg_count_t'(rows_next - 1'b1) * seg_count_t'(SEGS) +
                  seg_count_t'(u_place.frame_fill));
          frame_rows_follow : assert (rows_next == row_count_t'(open_span) + 1'b1);
          frame_rows_order :
          assert (first_ahead <= row_ahead && row_ahead < write_ahead &&
                  wr_ptr == u_place.frame_row + 1'b1);
        end
        if (u_place.frame_open) begin
          frame_first_order : assert (first_ahead <= write_ahead);
        end
        pointer_order :
        assert (seen_lead <= release_lead && release_lead <= write_lead &&
                write_lead <= ptr_t'(ROWS));
      end
    end
  end

  // COVER
  if (CHECK_REACH) begin : g_reach
    always_comb begin
      if (checking) begin
        kept_three_rows : cover (kept_end && kept_rows == row_count_t'(3));
        back_to_back : cover (kept_then_start);
        queue_full : cover (write_lead == ptr_t'(ROWS));
      end
    end
  end

endmodule
