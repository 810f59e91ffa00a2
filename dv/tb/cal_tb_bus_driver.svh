// INPUT BUS DRIVER

class cal_tb_bus_driver;
  virtual cal_tb_in_if vif;
  cal_tb_scoreboard scoreboard;
  cal_tb_frame pending[$];

  // Knobs
  real rate_gbps = 400.0;     // wire rate with preamble, gap and FCS; 0 fills every segment
  int gap_percent;            // invalid segment inside a frame
  int idle_percent;           // idle beat inside a frame
  int garbage_percent = 100;  // random data in invalid segments

  // Frame in progress
  cal_tb_frame current;
  int segment_index;
  int offset;
  bit paused;
  int pause_left;
  int orphan_left;            // valid segments without start still to send
  bit orphan_error;
  cal_tb_frame open_frame;    // admitted by the model and not yet ended
  real credit;

  // Statistics
  longint beats;
  longint frames_started;
  longint refused;
  longint aborted;
  longint two_start_beats;
  longint straddles;
  longint segment_starts[SEGMENTS];

  function bit busy();
    return current != null || pending.size() > 0 || orphan_left > 0;
  endfunction

  function int segments_of(cal_tb_frame frame);
    return (frame.data.size() + SEGMENT_BYTES - 1) / SEGMENT_BYTES;
  endfunction

  // Wire credit is earned a segment at a time, so starts fall in every segment
  function void earn();
    if (rate_gbps <= 0.0) return;
    credit += rate_gbps * CLOCK_NS / 8.0 / SEGMENTS;
    if (credit > 2.0 * SEGMENTS * SEGMENT_BYTES) credit = 2.0 * SEGMENTS * SEGMENT_BYTES;
  endfunction

  function bit may_start(cal_tb_frame frame, int segment, int starts);
    if (frame.start_segment >= 0 && frame.start_segment != segment) return 0;
    if (starts >= 2 && !frame.third_start) return 0;
    if (rate_gbps > 0.0 && credit < 0.0) return 0;
    return 1;
  endfunction

  // Valid segments sent without a start
  function void add_orphans(int count, bit with_error);
    orphan_left += count;
    orphan_error = with_error;
  endfunction

  // Reset cuts the frame in progress, whose rest may follow as segments without start
  function void cut(bit send_tail);
    if (current != null && send_tail) orphan_left = segments_of(current) - segment_index;
    current = null;
    open_frame = null;
    paused = 0;
    pause_left = 0;
  endfunction

  // One segment of the current frame
  function void emit(int segment, ref logic [3:0] valid, ref logic [3:0] eop,
                     ref logic [19:0] empty, ref logic [3:0] error, ref logic [1023:0] data);
    int left = current.data.size() - offset;
    int count = left < SEGMENT_BYTES ? left : SEGMENT_BYTES;
    valid[segment] = 1'b1;
    for (int i = 0; i < count; i++) data[256*segment+8*i+:8] = current.data[offset+i];
    if (segment_index == current.error_segment || (current.error_segment < 0 && current.mac_error
                                                    && left <= SEGMENT_BYTES)) begin
      error[segment] = 1'b1;
      current.error_sent = 1;
    end

    // Nonzero empty without end aborts the frame, and its rest follows without start
    if (segment_index == current.bad_empty_segment && left > SEGMENT_BYTES) begin
      empty[5*segment+:5] = 5'($urandom_range(31, 1));
      orphan_left = segments_of(current) - segment_index - 1;
      orphan_error = 0;
      current = null;
      return;
    end

    offset += count;
    current.sent_bytes = offset;
    segment_index++;
    if (left <= SEGMENT_BYTES) begin
      eop[segment] = 1'b1;
      empty[5*segment+:5] = 5'(SEGMENT_BYTES - count);
      current = null;
    end else if (current.cut_segments > 0 && segment_index == current.cut_segments) begin
      current = null;
    end else if (current.pause_after > 0 && segment_index == current.pause_after && !paused) begin
      paused = 1;
      pause_left = current.pause_cycles;
    end
  endfunction

  task step(longint cycle);
    logic [3:0] valid = '0;
    logic [3:0] start = '0;
    logic [3:0] eop = '0;
    logic [19:0] empty = '0;
    logic [3:0] error = '0;
    logic [7:0] port;
    logic [1023:0] data;
    cal_tb_frame starter[SEGMENTS];
    int starts = 0;
    int unsigned events;
    bit stop_beat = 0;

    for (int w = 0; w < 32; w++) data[32*w+:32] = $urandom_range(99) < garbage_percent ? $urandom : 0;
    port = 8'($urandom);

    // Build the beat
    if (current != null && pause_left > 0) begin
      pause_left--;
    end else if (current != null && $urandom_range(99) < idle_percent) begin
    end else begin
      for (int s = 0; s < SEGMENTS && !stop_beat; s++) begin
        earn();
        if (current != null) begin
          if (paused && pause_left > 0) break;
          if ($urandom_range(99) < gap_percent) continue;
          emit(s, valid, eop, empty, error, data);
          if (current != null && paused && pause_left > 0) stop_beat = 1;
        end else if (orphan_left > 0) begin
          valid[s] = 1'b1;
          error[s] = orphan_error;
          orphan_left--;
        end else if (pending.size() > 0 && may_start(pending[0], s, starts)) begin
          current = pending.pop_front();
          segment_index = 0;
          offset = 0;
          paused = 0;
          starts++;
          start[s] = 1'b1;
          port[2*s+:2] = 2'(current.port);
          starter[s] = current;
          current.started = 1;
          current.start_cycle = cycle;
          current.sent_segment = s;
          if (current.mac_error && current.error_segment < 0 && $urandom_range(1) == 0)
            current.error_segment = $urandom_range(segments_of(current) - 1);
          credit -= real'(current.data.size() + WIRE_OVERHEAD);
          frames_started++;
          segment_starts[s]++;
          if (s == SEGMENTS - 1 && current.data.size() > SEGMENT_BYTES) straddles++;
          emit(s, valid, eop, empty, error, data);
          if (current != null && paused && pause_left > 0) stop_beat = 1;
        end
      end
    end
    if (starts >= 2) two_start_beats++;
    if (|valid) beats++;

    vif.driver_cb.valid <= valid;
    vif.driver_cb.start <= start;
    vif.driver_cb.eop <= eop;
    vif.driver_cb.empty <= empty;
    vif.driver_cb.error <= error;
    vif.driver_cb.port <= port;
    vif.driver_cb.data <= data;

    // The model's contract checker decides which frames are admitted, refused or aborted
    events = cal_ref_beat(32'(valid), 32'(start), 32'(eop), 32'(empty));
    for (int s = 0; s < SEGMENTS; s++) begin
      int unsigned event_ = (events >> (8 * s)) & 8'hFF;
      if ((event_ & REF_SEG_ABORT) != 0 && open_frame != null) begin
        open_frame.aborted = 1;
        aborted++;
        scoreboard.complete(open_frame);
        open_frame = null;
      end
      if ((event_ & (REF_SEG_START | REF_SEG_REFUSE)) != 0) begin
        if (starter[s] == null) begin
          scoreboard.fail($sformatf("model saw a start in segment %0d that the driver did not send", s));
        end else if ((event_ & REF_SEG_REFUSE) != 0) begin
          starter[s].refused = 1;
          refused++;
        end else begin
          scoreboard.admit(starter[s]);
          open_frame = starter[s];
        end
      end
      if ((event_ & REF_SEG_END) != 0 && open_frame != null) begin
        scoreboard.complete(open_frame);
        open_frame = null;
      end
    end
  endtask

  // Drive an idle bus, in reset
  task idle();
    vif.driver_cb.valid <= '0;
    vif.driver_cb.start <= '0;
    vif.driver_cb.eop <= '0;
    vif.driver_cb.empty <= '0;
    vif.driver_cb.error <= '0;
  endtask
endclass
