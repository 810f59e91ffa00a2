// INPUT BUS DRIVER

class cal_nhr_tb_driver;
  virtual cal_nhr_tb_in_if vif;
  cal_nhr_tb_scoreboard scoreboard;
  cal_nhr_tb_frame pending[$];

  // Knobs
  real rate_gbps = 400.0;     // wire rate with preamble and gap; 0 fills every segment
  int gap_percent;            // invalid segment inside a frame
  int idle_percent;           // idle beat inside a frame
  int garbage_percent = 100;  // random data in invalid segments

  // Frame in progress
  cal_nhr_tb_frame current;
  int segment_index;
  int offset;
  bit paused;
  int pause_left;
  int orphan_left;            // valid segments without start still to send
  bit orphan_error;
  cal_nhr_tb_frame open_frame;  // accepted by the model and not yet ended
  int open_segments;          // segments of the open frame taken so far
  real credit;

  // Beat on the bus, waiting for in_ready
  bit beat_waiting;
  logic [3:0] beat_valid;
  logic [3:0] beat_start;
  logic [3:0] beat_eop;
  logic [19:0] beat_empty;
  cal_nhr_tb_frame beat_starter[SEGMENTS];
  cal_nhr_tb_frame beat_owner[SEGMENTS];  // frame each valid segment belongs to, as sent

  // Statistics
  longint beats;
  longint held_cycles;        // cycles a beat waited for in_ready
  longint frames_started;
  longint refused;
  longint refused_since_reset;
  longint aborted;
  longint two_start_beats;
  longint three_end_beats;
  longint single_segment_frames;
  longint straddles;
  longint segment_starts[SEGMENTS];
  longint last_taken;
  longint first_taken;        // edge of the first beat taken since the last reset

  function bit busy();
    return current != null || pending.size() > 0 || orphan_left > 0 || beat_waiting;
  endfunction

  function void earn();
    if (rate_gbps <= 0.0) return;
    credit += rate_gbps * CLOCK_NS / 8.0 / SEGMENTS;
    if (credit > 2.0 * SEGMENTS * SEGMENT_BYTES) credit = 2.0 * SEGMENTS * SEGMENT_BYTES;
  endfunction

  function bit may_start(cal_nhr_tb_frame frame, int segment, int starts);
    if (frame.start_segment >= 0 && frame.start_segment != segment) return 0;
    if (starts >= 2 && !frame.third_start) return 0;
    if (frame.start_alone && starts > 0) return 0;
    if (rate_gbps > 0.0 && credit < 0.0) return 0;
    return 1;
  endfunction

  function void add_orphans(int count, bit with_error);
    orphan_left += count;
    orphan_error = with_error;
  endfunction

  // Reset cuts the frame in progress, whose rest may follow as segments without start
  function void cut(bit send_tail);
    if (current != null && send_tail) orphan_left = current.segments() - segment_index;
    current = null;
    open_frame = null;
    refused_since_reset = 0;
    first_taken = 0;
    paused = 0;
    pause_left = 0;
    beat_waiting = 0;
  endfunction

  // One segment of the current frame
  function void emit(int segment, ref logic [3:0] valid, ref logic [3:0] eop, ref logic [19:0] empty,
                     ref logic [3:0] error, ref logic [1023:0] data);
    int left = current.data.size() - offset;
    int count = left < SEGMENT_BYTES ? left : SEGMENT_BYTES;
    valid[segment] = 1'b1;
    beat_owner[segment] = current;
    for (int i = 0; i < count; i++) data[256*segment+8*i+:8] = current.data[offset+i];

    // Nonzero empty without end aborts the frame, and its rest follows without start
    if (segment_index == current.bad_empty_segment && left > SEGMENT_BYTES) begin
      empty[5*segment+:5] = 5'($urandom_range(31, 1));
      beat_owner[segment] = null;
      orphan_left = current.segments() - segment_index - 1;
      orphan_error = 0;
      current = null;
      return;
    end

    offset += count;
    segment_index++;
    if (left <= SEGMENT_BYTES) begin
      eop[segment] = 1'b1;
      empty[5*segment+:5] = 5'(SEGMENT_BYTES - count);
      if (current.mac_error) begin
        error[segment] = 1'b1;
        current.error_sent = 1;
      end
      current = null;
    end else if (current.cut_segments > 0 && segment_index == current.cut_segments) begin
      if (current.cut_orphans) add_orphans(current.segments() - segment_index, 0);
      current = null;
    end else if (current.pause_after > 0 && segment_index == current.pause_after && !paused) begin
      paused = 1;
      pause_left = current.pause_cycles;
    end
  endfunction

  // Build the next beat and put it on the bus
  function void build(longint cycle);
    logic [3:0] valid = '0;
    logic [3:0] start = '0;
    logic [3:0] eop = '0;
    logic [19:0] empty = '0;
    logic [3:0] error = '0;
    logic [7:0] port = '0;
    logic [1023:0] data;
    logic [63:0] nh = '0;
    logic [31:0] ttl = '0;
    logic [3:0] ttl_valid = '0;
    int starts = 0;
    bit stop_beat = 0;

    foreach (beat_starter[s]) begin
      beat_starter[s] = null;
      beat_owner[s] = null;
    end
    for (int w = 0; w < 32; w++) data[32*w+:32] = $urandom_range(99) < garbage_percent ? $urandom : 0;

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
          nh[16*s+:16] = 16'(current.nh);
          ttl[8*s+:8] = 8'(current.ttl);
          ttl_valid[s] = current.ttl_valid;
          beat_starter[s] = current;
          current.started = 1;
          current.sent_segment = s;
          // Frames at full rate owe nothing, so a paced phase after them starts without a debt
          if (rate_gbps > 0.0) credit -= real'(current.data.size() + WIRE_OVERHEAD);
          if (current.data.size() <= SEGMENT_BYTES) single_segment_frames++;
          if (s == SEGMENTS - 1 && current.data.size() > SEGMENT_BYTES) straddles++;
          emit(s, valid, eop, empty, error, data);
          if (current != null && paused && pause_left > 0) stop_beat = 1;
        end
      end
    end

    beat_valid = valid;
    beat_start = start;
    beat_eop = eop;
    beat_empty = empty;
    beat_waiting = valid != '0;
    vif.driver_cb.valid <= valid;
    vif.driver_cb.start <= start;
    vif.driver_cb.eop <= eop;
    vif.driver_cb.empty <= empty;
    vif.driver_cb.error <= error;
    vif.driver_cb.port <= port;
    vif.driver_cb.data <= data;
    vif.driver_cb.nh <= nh;
    vif.driver_cb.ttl <= ttl;
    vif.driver_cb.ttl_valid <= ttl_valid;
  endfunction

  // The beat on the bus was taken at this edge. The model's contract checker decides which frames
  // are accepted, refused or aborted, and the window of each frame is followed here.
  function void taken(longint cycle);
    int unsigned events = cal_nhr_ref_beat(32'(beat_valid), 32'(beat_start), 32'(beat_eop), 32'(beat_empty));
    int starts = 0;
    int ends = 0;
    beats++;
    last_taken = cycle;
    if (first_taken == 0) first_taken = cycle;
    for (int s = 0; s < SEGMENTS; s++) begin
      int unsigned event_ = (events >> (8 * s)) & 8'hFF;
      if (beat_start[s] && beat_valid[s]) starts++;
      if ((event_ & REF_SEG_ABORT) != 0 && open_frame != null) begin
        open_frame.aborted = 1;
        open_frame.abort_cycle = cycle;
        if (open_frame.window_cycle == 0) open_frame.window_cycle = cycle;
        aborted++;
        ends++;
        open_frame = null;
      end
      if ((event_ & (REF_SEG_START | REF_SEG_REFUSE)) != 0) begin
        if (beat_starter[s] == null) begin
          scoreboard.fail($sformatf("model saw a start in segment %0d that the driver did not send", s));
        end else if ((event_ & REF_SEG_REFUSE) != 0) begin
          beat_starter[s].refused = 1;
          refused++;
          refused_since_reset++;
          ends++;
        end else begin
          beat_starter[s].start_cycle = cycle;
          scoreboard.accept(beat_starter[s]);
          frames_started++;
          segment_starts[s]++;
          open_frame = beat_starter[s];
          open_segments = 0;
        end
      end
      if (open_frame != null && beat_valid[s] && beat_owner[s] == open_frame) begin
        open_segments++;
        open_frame.sent_bytes += (beat_eop[s] ? SEGMENT_BYTES - int'(beat_empty[5*s+:5]) : SEGMENT_BYTES);
        if (open_segments == WINDOW_SEGMENTS && open_frame.window_cycle == 0) open_frame.window_cycle = cycle;
      end
      if ((event_ & REF_SEG_END) != 0 && open_frame != null) begin
        open_frame.ended = 1;
        if (open_frame.window_cycle == 0) open_frame.window_cycle = cycle;
        ends++;
        open_frame = null;
      end
    end
    if (starts >= 2) two_start_beats++;
    if (ends >= 3) three_end_beats++;
    beat_waiting = 0;
  endfunction

  // Frames another block sends, rebuilt from the beats the resolver takes
  bit passive;
  cal_nhr_tb_frame observed;

  function void observe(longint cycle);
    logic [3:0] valid = vif.monitor_cb.valid;
    if (!vif.monitor_cb.ready || valid == '0) return;
    beat_valid = valid;
    beat_start = vif.monitor_cb.start;
    beat_eop = vif.monitor_cb.eop;
    beat_empty = vif.monitor_cb.empty;
    for (int s = 0; s < SEGMENTS; s++) begin
      int count;
      beat_starter[s] = null;
      beat_owner[s] = null;
      if (!valid[s]) continue;
      if (beat_start[s]) begin
        observed = new();
        observed.id = frames_started + refused + 1;
        observed.has_id = 0;
        observed.port = vif.monitor_cb.port[2*s+:2];
        observed.nh = vif.monitor_cb.nh[16*s+:16];
        observed.ttl = vif.monitor_cb.ttl[8*s+:8];
        observed.ttl_valid = vif.monitor_cb.ttl_valid[s];
        observed.started = 1;
        observed.sent_segment = s;
        beat_starter[s] = observed;
      end
      if (observed == null) continue;
      beat_owner[s] = observed;
      count = beat_eop[s] ? SEGMENT_BYTES - int'(beat_empty[5*s+:5]) : SEGMENT_BYTES;
      for (int i = 0; i < count; i++) observed.data.push_back(vif.monitor_cb.data[256*s+8*i+:8]);
      if (beat_eop[s]) begin
        observed.error_sent = vif.monitor_cb.error[s];
        observed.mac_error = vif.monitor_cb.error[s];
        observed = null;
      end
    end
    taken(cycle);
  endfunction

  // Called at every edge out of reset
  function void step(longint cycle);
    if (passive) begin
      observe(cycle);
      return;
    end
    if (beat_waiting) begin
      if (!vif.driver_cb.ready) begin
        held_cycles++;
        return;
      end
      taken(cycle);
    end
    build(cycle);
  endfunction

  function void idle();
    if (passive) return;
    vif.driver_cb.valid <= '0;
    vif.driver_cb.start <= '0;
    vif.driver_cb.eop <= '0;
    vif.driver_cb.empty <= '0;
    vif.driver_cb.error <= '0;
    vif.driver_cb.nh <= '0;
    vif.driver_cb.ttl <= '0;
    vif.driver_cb.ttl_valid <= '0;
    beat_waiting = 0;
  endfunction
endclass
