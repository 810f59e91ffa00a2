// SCOREBOARD

class cal_nhr_tb_scoreboard;
  // Knobs
  int max_reports = 20;
  int judge_delay = 8;        // cycles an output frame waits, so that pushes reach the model first
  int window_to_out_last = 204; // numbering to path read 200, select 1, select to output 3
  bit verbose;
  bit keep_history;           // keep every accepted frame for the test to inspect

  cal_nhr_tb_frame history[$];

  // Frames in number order, and frames seen on the output
  int unsigned next_seq;
  cal_nhr_tb_frame accepted[$];
  cal_nhr_tb_out_frame seen[$];

  // Results
  int errors;
  longint frames_in;
  longint forwarded;
  longint backups;
  longint dropped;
  longint judged;             // frames judged since the last reset
  longint aborted_seen;       // aborted frames whose start had left
  longint lost_to_reset;
  longint drop_causes[8];
  int latency_max;
  longint latency_sum;
  longint latency_count;
  longint cycle;

  // Key lines for the tshark check
  int fd_keys;

  function void fail(string text);
    errors++;
    if (errors <= max_reports) $error("[%0d] %s", cycle, text);
    else if (errors == max_reports + 1) $display("[%0d] further errors are counted, not printed", cycle);
  endfunction

  // INPUT SIDE

  function void accept(cal_nhr_tb_frame frame);
    frame.accepted = 1;
    frame.handle = int'(next_seq++);
    accepted.push_back(frame);
    if (keep_history) history.push_back(frame);
    frames_in++;
  endfunction

  function void observe(cal_nhr_tb_out_frame frame);
    if (verbose) $display("[%0d] output %s", cycle, frame.describe());
    seen.push_back(frame);
  endfunction

  // JUDGEMENT

  function int received_length(cal_nhr_tb_frame frame);
    return frame.aborted ? frame.sent_bytes : frame.data.size();
  endfunction

  // The model judges each frame once, in number order, with what the design did
  function void judge(cal_nhr_tb_frame frame, bit left, cal_nhr_tb_out_frame out, longint resolved_cycle);
    int length = received_length(frame);
    int flags = 0;
    int result;
    int forwarded_;
    int dest;
    int adj;
    int backup;
    int cause;
    if (frame.error_sent) flags |= REF_FRAME_MAC_ERROR;
    if (frame.aborted) flags |= REF_FRAME_ABORT;
    for (int i = 0; i < length; i++) cal_nhr_ref_in_byte(i, int'(frame.data[i]));
    result = cal_nhr_ref_frame(frame.handle, length, frame.nh, flags, 32'(frame.window_cycle),
                               32'(left ? out.start_cycle : resolved_cycle), left && !frame.aborted,
                               left ? out.dest : 0, left ? out.adj : 0, left ? out.backup : 0);
    void'(cal_nhr_ref_expect(forwarded_, dest, adj, backup, cause));
    if (result < 0) fail($sformatf("model refuses %s (result %0d)", frame.describe(), result));
    else if (result == 0)
      fail($sformatf("%s of %s (seq %0d): model expects %s", left && !frame.aborted ?
                     $sformatf("forwarded dest 0x%03h adj 0x%04h backup %0d", out.dest, out.adj, out.backup) :
                     "dropped", frame.describe(), frame.handle, cal_nhr_ref_expect_text()));
    judged++;
    if (left && !frame.aborted) begin
      forwarded++;
      if (out.backup) backups++;
    end else begin
      dropped++;
      if (cause >= 0 && cause < 8) drop_causes[cause]++;
    end
    // tshark decodes no field of a header the frame cuts short, so such frames rest on the model alone
    if (fd_keys != 0 && !frame.aborted && frame.whole_header && length > 0) $fdisplay(fd_keys, "%s", cal_nhr_ref_key_line(length));
    if (verbose)
      $display("[%0d] judged %s seq %0d: %s, model %s", cycle, frame.describe(), frame.handle,
               left ? "left" : "dropped", cal_nhr_ref_expect_text());
  endfunction

  function bit same_bytes(cal_nhr_tb_out_frame out, cal_nhr_tb_frame frame, bit prefix);
    int length = received_length(frame);
    if (prefix ? out.data.size() > length || out.data.size() == 0 : out.data.size() != length) return 0;
    foreach (out.data[i]) if (out.data[i] != frame.data[i]) return 0;
    return 1;
  endfunction

  // An aborted frame may leave in part, ending with error
  function bit belongs(cal_nhr_tb_out_frame out, cal_nhr_tb_frame frame);
    if (frame.aborted) return out.error && same_bytes(out, frame, 1);
    return same_bytes(out, frame, 0);
  endfunction

  function string first_difference(cal_nhr_tb_out_frame out, cal_nhr_tb_frame frame);
    int length = received_length(frame);
    int common = out.data.size() < length ? out.data.size() : length;
    for (int i = 0; i < common; i++)
      if (out.data[i] != frame.data[i])
        return $sformatf("byte %0d expected %02h seen %02h", i, frame.data[i], out.data[i]);
    return $sformatf("length expected %0d seen %0d", length, out.data.size());
  endfunction

  function void check_fields(cal_nhr_tb_out_frame out, cal_nhr_tb_frame frame);
    string name = frame.describe();
    int latency;
    if (out.port != frame.port) fail($sformatf("port of %s: seen %0d", name, out.port));
    if (out.ttl_valid != frame.ttl_valid || out.ttl != frame.ttl)
      fail($sformatf("ttl of %s: expected %0d/%0d seen %0d/%0d", name, frame.ttl_valid, frame.ttl, out.ttl_valid,
                     out.ttl));
    frame.seen = 1;
    frame.out_cycle = out.start_cycle;
    frame.out_end_cycle = out.end_cycle;
    if (frame.aborted) begin
      aborted_seen++;
      return;
    end
    if (out.error != frame.error_sent)
      fail($sformatf("error flag of %s: expected %0d seen %0d", name, frame.error_sent, out.error));
    frame.out_dest = out.dest;
    frame.out_adj = out.adj;
    frame.out_backup = out.backup;
    latency = int'(out.start_cycle - frame.start_cycle);
    if (latency > latency_max) latency_max = latency;
    latency_sum += latency;
    latency_count++;
  endfunction

  // Match the oldest output frame to the oldest accepted frame with its bytes. The frames passed over
  // were dropped, and the model is told so.
  function void match_one();
    cal_nhr_tb_out_frame out = seen.pop_front();
    int found = -1;
    foreach (accepted[i]) begin
      if (!accepted[i].ended && !accepted[i].aborted) break;
      if (belongs(out, accepted[i])) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      if (accepted.size() == 0) begin
        fail($sformatf("output with no frame accepted: %s", out.describe()));
        return;
      end
      fail($sformatf("output %s matches no accepted frame; oldest %s: %s", out.describe(), accepted[0].describe(),
                     first_difference(out, accepted[0])));
      found = 0;
    end
    for (int i = 0; i < found; i++) judge(accepted[i], 0, null, out.start_cycle);
    check_fields(out, accepted[found]);
    judge(accepted[found], 1, out, 0);
    repeat (found + 1) void'(accepted.pop_front());
  endfunction

  function void step(longint now);
    cycle = now;
    while (seen.size() > 0 && seen[0].end_cycle + judge_delay <= now) match_one();
  endfunction

  function bit idle();
    return accepted.size() == 0 && seen.size() == 0;
  endfunction

  function int pending();
    return accepted.size();
  endfunction

  // A frame that never left was dropped at the latest when its start could last have left
  function longint last_out_cycle(cal_nhr_tb_frame frame);
    longint latest = frame.window_cycle + window_to_out_last;
    return latest < cycle ? latest : cycle;
  endfunction

  // Whatever is still accepted once the output has been quiet was dropped
  function void drain_end();
    while (seen.size() > 0) match_one();
    foreach (accepted[i]) begin
      if (!accepted[i].ended && !accepted[i].aborted)
        fail($sformatf("%s never ended at the input", accepted[i].describe()));
      judge(accepted[i], 0, null, last_out_cycle(accepted[i]));
    end
    accepted.delete();
  endfunction

  // Reset cuts what was in flight and numbers from zero again
  function void reset();
    lost_to_reset += accepted.size();
    accepted.delete();
    seen.delete();
    history.delete();
    next_seq = 0;
    judged = 0;
  endfunction
endclass
