// SCOREBOARD

class cal_tb_scoreboard;
  // Knobs
  bit lossy;                  // output stalls may overflow the data buffer or the punt queue
  bit punt_may_overflow;      // a missing punted frame counts as PUNT_OVERFLOW
  bit may_overflow;           // a missing or cut frame counts as OVERFLOW
  bit check_port = 1;
  int max_reports = 20;
  bit verbose;

  // Numbering and predictions
  int unsigned next_seq;
  cal_tb_frame admitted[$];
  cal_tb_expect main_queue[$];
  cal_tb_expect punt_queue[$];
  cal_tb_out_frame main_seen[$];
  cal_tb_out_frame punt_seen[$];
  int boundary_updates;       // raised by the command driver
  int blocked_updates = -1;
  longint blocked_cycle;
  bit matched[int unsigned];

  // Results
  int errors;
  int frames_in;
  int forwarded;
  int punted;
  int dropped;
  int partial_seen;
  int lost_allowed;
  int lost_to_reset;
  longint adjust[COUNTERS];
  int punt_lost;              // punted frames missing, OVERFLOW or PUNT_OVERFLOW
  int lost_punt_overflow;     // missing frames moved to PUNT_OVERFLOW in the model
  int lost_overflow;          // missing or cut frames moved to OVERFLOW in the model
  cal_tb_frame lost_frames[$];
  int lost_causes[$];
  int latency_max;
  longint latency_sum;
  int latency_count;

  // Files for the label stack check
  int fd_frames;
  int fd_expect;

  longint cycle;

  function void fail(string text);
    errors++;
    if (errors <= max_reports) $error("[%0d] %s", cycle, text);
    else if (errors == max_reports + 1) $display("[%0d] further errors are counted, not printed", cycle);
  endfunction

  // INPUT SIDE

  function void admit(cal_tb_frame frame);
    frame.admitted = 1;
    frame.seq = next_seq++;
    admitted.push_back(frame);
    frames_in++;
  endfunction

  function void complete(cal_tb_frame frame);
    frame.complete = 1;
  endfunction

  // PREDICTION

  function int predict(cal_tb_frame frame, output cal_tb_expect expect_);
    int flags = 0;
    int length = frame.aborted ? frame.sent_bytes : frame.data.size();
    int out_len;
    int nh;
    int ttl;
    int ttl_valid;
    int cause;
    int result;
    if (frame.error_sent) flags |= REF_FRAME_MAC_ERROR;
    if (frame.aborted) flags |= REF_FRAME_ABORT;
    for (int i = 0; i < length; i++) cal_ref_in_byte(i, int'(frame.data[i]));
    result = cal_ref_frame_staged(frame.seq, length, flags, out_len, nh, ttl, ttl_valid, cause);
    if (result < 0) return result;
    expect_ = new();
    expect_.frame = frame;
    expect_.action = result & REF_ACT_MASK;
    expect_.partial = (result & REF_ACT_PARTIAL) != 0;
    expect_.unsure = (result & REF_ACT_UNSURE) != 0;
    expect_.cause = cause;
    expect_.nh = nh;
    expect_.ttl = ttl;
    expect_.ttl_valid = ttl_valid[0];
    expect_.error = (expect_.action == REF_ACT_FORWARD) && frame.error_sent;
    for (int i = 0; i < out_len; i++) expect_.data.push_back(8'(cal_ref_out_byte(i)));
    expect_.stack_line = cal_ref_expect_line();
    return result;
  endfunction

  function void predict_ready();
    cal_tb_expect expect_;
    int result;
    while (admitted.size() > 0 && admitted[0].complete) begin
      // A frame waiting on an unknown boundary is retried when one arrives
      if (blocked_updates == boundary_updates && cycle - blocked_cycle < 256) return;
      result = predict(admitted[0], expect_);
      if (result == REF_E_BOUNDARY) begin
        blocked_updates = boundary_updates;
        blocked_cycle = cycle;
        return;
      end
      blocked_updates = -1;
      if (result < 0) begin
        fail($sformatf("model refused %s (result %0d)", admitted[0].describe(), result));
        void'(admitted.pop_front());
        continue;
      end
      void'(admitted.pop_front());
      if (verbose)
        $display("[%0d] predicted %s: action %0d cause %0d, %0d bytes", cycle, expect_.frame.describe(),
                 expect_.action, expect_.cause, expect_.data.size());
      if (expect_.action == REF_ACT_FORWARD || expect_.partial) main_queue.push_back(expect_);
      else if (expect_.action == REF_ACT_PUNT) punt_queue.push_back(expect_);
      else begin
        dropped++;
        if (fd_expect != 0 && expect_.frame.has_id) $fdisplay(fd_expect, "%s", expect_.stack_line);
      end
    end
  endfunction

  // OUTPUT SIDE

  function void observe(cal_tb_out_frame frame, bit punt);
    if (verbose)
      $display("[%0d] %s output: %0d bytes, id 0x%08h, error %0d", cycle, punt ? "punt" : "main",
               frame.data.size(), frame.trailer_id(), frame.error);
    if (punt) punt_seen.push_back(frame);
    else main_seen.push_back(frame);
  endfunction

  function bit may_miss(cal_tb_expect expect_, bit punt = 0);
    if (expect_.partial || expect_.unsure || lossy || may_overflow) return 1;
    return punt && punt_may_overflow && expect_.action == REF_ACT_PUNT;
  endfunction

  // Move a frame missing from its output, or cut on the main output, to the one cause the test
  // allows for it. Where both queues may overflow a lost punted frame has no single cause, so a test
  // never allows both while it sends punted frames.
  function void account_loss(cal_tb_expect expect_, bit punt);
    int from = punt ? expect_.cause : COUNT_FORWARD;
    int to = punt && punt_may_overflow ? CAUSE_PUNT_OVERFLOW : CAUSE_OVERFLOW;
    if (punt && punt_may_overflow && may_overflow)
      fail($sformatf("lost punted %s may be OVERFLOW or PUNT_OVERFLOW", expect_.frame.describe()));
    if (cal_ref_moved(from, to) != 0)
      fail($sformatf("model has no count %0d to move for lost %s", from, expect_.frame.describe()));
    if (!punt && expect_.error) adjust[COUNT_FORWARD_MAC_ERROR]--;
    if (to == CAUSE_PUNT_OVERFLOW) lost_punt_overflow++;
    else lost_overflow++;
    lost_frames.push_back(expect_.frame);
    lost_causes.push_back(to);
    if (verbose)
      $display("[%0d] %s lost from the %s output, counted as cause %0d", cycle, expect_.frame.describe(),
               punt ? "punt" : "main", to);
  endfunction

  function bit is_prefix(cal_tb_out_frame seen, cal_tb_expect expect_);
    if (seen.data.size() > expect_.data.size()) return 0;
    foreach (seen.data[i]) if (seen.data[i] != expect_.data[i]) return 0;
    return 1;
  endfunction

  function string first_difference(cal_tb_out_frame seen, cal_tb_expect expect_);
    int length = seen.data.size() < expect_.data.size() ? seen.data.size() : expect_.data.size();
    for (int i = 0; i < length; i++)
      if (seen.data[i] != expect_.data[i])
        return $sformatf("byte %0d expected %02h seen %02h", i, expect_.data[i], seen.data[i]);
    return $sformatf("length expected %0d seen %0d", expect_.data.size(), seen.data.size());
  endfunction

  // Flags: bit 0 error, bit 1 no id, bit 2 punt port
  function void write_frame(cal_tb_out_frame seen, cal_tb_expect expect_, bit punt);
    string hex = "";
    if (fd_frames == 0) return;
    foreach (seen.data[i]) hex = {hex, $sformatf("%02h", seen.data[i])};
    $fdisplay(fd_frames, "%0h %0d %s", {punt, !expect_.frame.has_id, seen.error}, seen.port, hex);
    if (fd_expect != 0 && expect_.frame.has_id) $fdisplay(fd_expect, "%s", expect_.stack_line);
  endfunction

  // Count a missing prediction
  function void miss(cal_tb_expect expect_, bit punt);
    if (!may_miss(expect_, punt)) begin
      fail($sformatf("%s output lost: %s", punt ? "punt" : "main", expect_.frame.describe()));
      return;
    end
    if (expect_.partial) return;
    lost_allowed++;
    if (!lossy && !expect_.unsure) begin
      account_loss(expect_, punt);
      return;
    end
    // A lost punted frame moves to OVERFLOW or PUNT_OVERFLOW, which only the sums tell apart
    if (punt) begin
      punt_lost++;
    end else if (expect_.action == REF_ACT_FORWARD) begin
      adjust[COUNT_FORWARD]--;
      if (expect_.error) adjust[COUNT_FORWARD_MAC_ERROR]--;
      adjust[CAUSE_OVERFLOW]++;
    end
  endfunction

  function void compare(cal_tb_out_frame seen, cal_tb_expect expect_, bit punt);
    string name = expect_.frame.describe();
    int latency;
    expect_.frame.out_cycle = seen.start_cycle;
    expect_.frame.out_end_cycle = seen.end_cycle;
    expect_.frame.out_punt = punt;
    if (seen.data.size() != expect_.data.size() || !is_prefix(seen, expect_)) begin
      fail($sformatf("%s data of %s: %s", punt ? "punt" : "main", name,
                     first_difference(seen, expect_)));
      return;
    end
    if (check_port && seen.port != expect_.frame.port)
      fail($sformatf("port of %s: expected %0d seen %0d", name, expect_.frame.port, seen.port));
    if (punt) begin
      if (seen.cause != expect_.cause)
        fail($sformatf("punt cause of %s: expected %0d seen %0d", name, expect_.cause, seen.cause));
      if (seen.error) fail($sformatf("punted %s left with error", name));
      punted++;
    end else begin
      if (seen.nh != expect_.nh)
        fail($sformatf("nh of %s: expected %04h seen %04h", name, expect_.nh, seen.nh));
      if (seen.ttl_valid != expect_.ttl_valid)
        fail($sformatf("ttl_valid of %s: expected %0d seen %0d", name, expect_.ttl_valid,
                       seen.ttl_valid));
      else if (seen.ttl_valid && seen.ttl != expect_.ttl)
        fail($sformatf("ttl of %s: expected %0d seen %0d", name, expect_.ttl, seen.ttl));
      if (seen.error != expect_.error)
        fail($sformatf("error flag of %s: expected %0d seen %0d", name, expect_.error, seen.error));
      forwarded++;
      latency = int'(seen.start_cycle - expect_.frame.start_cycle);
      if (latency > latency_max) latency_max = latency;
      latency_sum += latency;
      latency_count++;
    end
  endfunction

  // Match the oldest output frame, or leave it until its prediction exists. Frames are found by the
  // id in their last four bytes, so a lost or duplicated frame is told apart from a corrupted one.
  function bit match_one(ref cal_tb_out_frame seen_queue[$], ref cal_tb_expect queue[$], input bit punt);
    cal_tb_out_frame seen = seen_queue[0];
    int unsigned id = seen.trailer_id();
    int found = -1;
    foreach (queue[i])
      if (queue[i].frame.has_id && queue[i].frame.id == id && !queue[i].partial) begin
        found = i;
        break;
      end

    // Frame found by id, whole or with wrong content
    if (found >= 0 && (seen.data.size() == queue[found].data.size() || !seen.error)) begin
      for (int i = 0; i < found; i++) miss(queue[i], punt);
      compare(seen, queue[found], punt);
      matched[id] = 1;
      write_frame(seen, queue[found], punt);
      repeat (found + 1) void'(queue.pop_front());
      void'(seen_queue.pop_front());
      return 1;
    end

    // A frame too short for an id is matched by order
    if (found < 0 && queue.size() > 0 && !queue[0].frame.has_id && !queue[0].partial) begin
      compare(seen, queue[0], punt);
      write_frame(seen, queue[0], punt);
      void'(queue.pop_front());
      void'(seen_queue.pop_front());
      return 1;
    end

    // Part of a frame that ends with error
    if (!punt && seen.error) begin
      foreach (queue[i]) begin
        if (!may_miss(queue[i]) && i > 0) break;
        if (is_prefix(seen, queue[i])) begin
          for (int k = 0; k < i; k++) miss(queue[k], punt);
          partial_seen++;
          if (!queue[i].partial) begin
            if (!lossy && may_overflow) begin
              account_loss(queue[i], 0);
            end else begin
              if (!lossy) fail($sformatf("main output truncated: %s", queue[i].frame.describe()));
              adjust[COUNT_FORWARD]--;
              if (queue[i].error) adjust[COUNT_FORWARD_MAC_ERROR]--;
              adjust[CAUSE_OVERFLOW]++;
            end
          end
          repeat (i + 1) void'(queue.pop_front());
          void'(seen_queue.pop_front());
          return 1;
        end
        if (!may_miss(queue[i])) break;
      end
    end

    // Its prediction may still come
    if (admitted.size() > 0) return 0;
    if (found < 0 && matched.exists(id))
      fail($sformatf("%s output duplicates frame id 0x%08h", punt ? "punt" : "main", id));
    else if (queue.size() > 0)
      fail($sformatf("%s output does not match %s: %s", punt ? "punt" : "main",
                     queue[0].frame.describe(), first_difference(seen, queue[0])));
    else
      fail($sformatf("unexpected %s output of %0d bytes, id 0x%08h", punt ? "punt" : "main",
                     seen.data.size(), id));
    void'(seen_queue.pop_front());
    return 1;
  endfunction

  function void step(longint now);
    cycle = now;
    predict_ready();
    while (main_seen.size() > 0 && match_one(main_seen, main_queue, 0)) predict_ready();
    while (punt_seen.size() > 0 && match_one(punt_seen, punt_queue, 1)) predict_ready();
  endfunction

  function bit idle();
    return admitted.size() == 0 && main_queue.size() == 0 && punt_queue.size() == 0
        && main_seen.size() == 0 && punt_seen.size() == 0;
  endfunction

  function int pending();
    return admitted.size() + main_queue.size() + punt_queue.size();
  endfunction

  // Everything still predicted at the end was lost
  function void drain_end();
    foreach (admitted[i])
      fail($sformatf("no prediction for %s", admitted[i].describe()));
    foreach (main_queue[i]) miss(main_queue[i], 0);
    foreach (punt_queue[i]) miss(punt_queue[i], 1);
    admitted.delete();
    main_queue.delete();
    punt_queue.delete();
  endfunction

  // Frames refused at admission take no number, and which ones were refused depends on timing. Once
  // the input is quiet, numbering goes on from the device's SEQ_NEXT, which may trail by no more
  // than the frames lost as OVERFLOW since the last such step.
  function void resync(int unsigned device_next, int overflow_lost);
    int refused = int'(next_seq - device_next);
    if (refused < 0 || refused > overflow_lost)
      fail($sformatf("SEQ_NEXT %0d with %0d frames numbered here and %0d lost as OVERFLOW", device_next, next_seq,
                     overflow_lost));
    next_seq = device_next;
  endfunction

  // Reset drops what was in flight and numbers from zero again
  function void reset();
    step(cycle);
    lost_to_reset += pending();
    admitted.delete();
    main_queue.delete();
    punt_queue.delete();
    main_seen.delete();
    punt_seen.delete();
    next_seq = 0;
    punt_lost = 0;
    foreach (adjust[i]) adjust[i] = 0;
  endfunction
endclass
