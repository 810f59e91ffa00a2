// Resolver ingress: contract checker, data FIFO, header windows and input ready.
module cal_nhr_ingress
  import cal_pkg::*;
  import cal_nhr_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
          cal_seg_bus_if.snk    in_bus,
          cal_nhr_data_if.wr    data,
          cal_nhr_window_if.src windows,
          cal_epoch_if.ing      epoch,
          cal_nhr_event_if.ing  events
);

  localparam int unsigned BEAT_W = $bits(nhr_dseg_t) * SEGS;
  localparam int unsigned LEVEL_W = $clog2(NHR_DFIFO_BEATS + 1);
  localparam int unsigned ROOM_W = LEVEL_W + 1;
  localparam int unsigned FRAME_SUM_W = NHR_FRAMES_W + 1;
  localparam int unsigned BEAT_STARTS = 2;  // starts a beat can bring in

  // TAKEN BEAT
  logic                in_ready_q;
  cal_seg_t [SEGS-1:0] taken;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      taken[s]       = in_bus.seg[s];
      taken[s].valid = in_bus.seg[s].valid && in_ready_q;
    end
  end

  assign in_bus.ready = in_ready_q;

  // CONTRACT CHECKER
  // Every frame is admitted, so the admission and overflow paths of the engine's checker stay
  // idle and its header jobs, which serve the engine's parser, are left open.
  logic                 wr_valid;
  cal_dseg_t [SEGS-1:0] wr_seg;

  cal_ingress_contract #(
      .ONE_SEGMENT_FRAMES(1'b1)
  ) u_contract (
      .clk             (clk),
      .rst             (rst),
      .in_seg          (taken),
      .admit_first_ok  (1'b1),
      .admit_second_ok (1'b1),
      .room_ge1        (1'b1),
      .room_ge2        (1'b1),
      .admit_count     (),
      .wr_valid        (wr_valid),
      .wr_seg          (wr_seg),
      .job             (),
      .capture_valid   (),
      .capture_idx     (),
      .refused_contract(events.refused_contract),
      .refused_overflow(),
      .contract_events (events.contract_events),
      .input_valid     (events.input_valid),
      .input_cause     (),
      .input_place     (events.input_place)
  );

  // METADATA
  // Next hop and TTL follow the checker's two register stages.
  cal_meta_t [SEGS-1:0] meta_s1_q;
  cal_meta_t [SEGS-1:0] meta_s2_q;

  always_ff @(posedge clk) begin
    meta_s1_q <= in_bus.meta;
    meta_s2_q <= meta_s1_q;
  end

  // DATA FIFO
  nhr_dseg_t [   SEGS-1:0] fifo_in;
  nhr_dseg_t [   SEGS-1:0] fifo_out;
  logic                    fifo_empty;
  logic      [LEVEL_W-1:0] fifo_level;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      fifo_in[s].dseg      = wr_seg[s];
      fifo_in[s].ttl       = meta_s2_q[s].ttl;
      fifo_in[s].ttl_valid = meta_s2_q[s].ttl_valid;
    end
  end

  cal_fifo_ram #(
      .DEPTH(NHR_DFIFO_BEATS),
      .WIDTH(BEAT_W)
  ) u_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (wr_valid),
      .push_data(fifo_in),
      .full     (),
      .pop      (data.pop),
      .pop_data (fifo_out),
      .empty    (fifo_empty),
      .level    (fifo_level)
  );

  assign data.valid = !fifo_empty;
  assign data.seg   = fifo_out;

  // WINDOWS
  logic [SEGS-1:0][NH_W-1:0] beat_nh;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      beat_nh[s] = meta_s2_q[s].nh;
    end
  end

  cal_nhr_ingress_window u_window (
      .clk         (clk),
      .rst         (rst),
      .beat_valid  (wr_valid),
      .beat        (wr_seg),
      .beat_nh     (beat_nh),
      .epoch_tag   (epoch.tag),
      .seq_next    (epoch.seq_next),
      .window_valid(windows.valid),
      .window      (windows.window)
  );

  // INPUT READY
  // Ready for the next cycle counts every beat that may still be written: the beats in the
  // checker's two stages and the one taken now, each bounded without looking at its segments.
  // Released credits are taken a cycle late, which only delays a rise.
  logic                     any_s1_q;  // the beat in the checker's first stage has a segment
  logic [              1:0] starts_s1_q;  // its starts, at most two counted
  logic [              1:0] starts_s2;  // starts written now
  logic [NHR_RELEASE_W-1:0] release_q;
  logic [ NHR_FRAMES_W-1:0] frames_q;  // starts written and not yet sent or dropped
  logic [ NHR_FRAMES_W-1:0] frames_d;
  logic [       ROOM_W-1:0] beats_bound;
  logic [  FRAME_SUM_W-1:0] frames_bound;
  logic                     in_ready_d;

  always_comb begin
    starts_s2 = '0;
    if (wr_valid) begin
      for (int s = 0; s < SEGS; s++) begin
        starts_s2 = starts_s2 + 2'(wr_seg[s].seg.valid && wr_seg[s].seg.start);
      end
    end
  end

  assign frames_d = frames_q + NHR_FRAMES_W'(starts_s2) - NHR_FRAMES_W'(release_q);

  assign beats_bound = ROOM_W'(fifo_level) + ROOM_W'(wr_valid) + ROOM_W'(any_s1_q) +
      ROOM_W'(in_ready_q) + ROOM_W'(1);
  assign frames_bound = FRAME_SUM_W'(frames_d) + FRAME_SUM_W'(starts_s1_q) +
      (in_ready_q ? FRAME_SUM_W'(BEAT_STARTS) : '0) + FRAME_SUM_W'(BEAT_STARTS);
  assign in_ready_d = (beats_bound <= ROOM_W'(NHR_DFIFO_BEATS)) &&
      (frames_bound <= FRAME_SUM_W'(NHR_FRAMES_MAX));

  always_ff @(posedge clk) begin
    if (rst) begin
      in_ready_q  <= 1'b0;
      any_s1_q    <= 1'b0;
      starts_s1_q <= '0;
      release_q   <= '0;
      frames_q    <= '0;
    end else begin
      in_ready_q  <= in_ready_d;
      any_s1_q    <= 1'b0;
      starts_s1_q <= '0;
      for (int s = 0; s < SEGS; s++) begin
        if (taken[s].valid) begin
          any_s1_q <= 1'b1;
        end
      end
      starts_s1_q <= start_count(taken);
      release_q   <= data.frame_release;
      frames_q    <= frames_d;
    end
  end

  function automatic logic [1:0] start_count(input cal_seg_t [SEGS-1:0] segs);
    logic [2:0] starts;
    starts = '0;
    for (int s = 0; s < SEGS; s++) begin
      starts = starts + 3'(segs[s].valid && segs[s].start);
    end
    start_count = (starts > 3'(BEAT_STARTS)) ? 2'(BEAT_STARTS) : starts[1:0];
  endfunction

endmodule
