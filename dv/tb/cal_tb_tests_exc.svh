// EXCEPTION, CONTRACT AND REGISTER TESTS

class cal_tb_exc_test extends cal_tb_test;
  localparam int CAUSE_TAG_DEPTH = 2;
  localparam int CAUSE_STACK_DEPTH = 4;
  localparam int CAUSE_POP_PAYLOAD = 9;
  localparam int unsigned ERR_REFUSED_POISONED = 32'h10;
  localparam int unsigned ERR_BAD_OPCODE = 32'h40;

  // Labels of the directed entries, relative to the block base
  localparam int LABEL_SWAP = 100;
  localparam int LABEL_POP = 101;
  localparam int LABEL_PUSH = 102;
  localparam int LABEL_MISS = 103;

  int unsigned base = 1000;
  int settle_cycles = 200;
  longint unsigned device_before[COUNTERS];
  longint model_before[COUNTERS];

  int unsigned no_tags[$];

  // Case under way
  string case_name;
  int intended[COUNTERS];
  cal_tb_frame batch[$];

  function new(cal_tb_env env);
    int reports;
    super.new(env);
    if ($value$plusargs("max_reports=%d", reports)) env.scoreboard.max_reports = reports;
  endfunction

  // FRAMES

  function bit [31:0] label_word(int unsigned label, int ttl, bit bottom, int tc = 0);
    return {label[19:0], 3'(tc), bottom, 8'(ttl)};
  endfunction

  // Addresses, tags, type, label words and a payload byte, filled to len with the id last. A frame
  // shorter than its header is cut there and carries no id.
  function cal_tb_frame craft(int len, int unsigned types[$], int unsigned etype, bit [31:0] words[$],
                              int payload = 'h45, frame_kind_e kind = KIND_FORWARD);
    cal_tb_frame frame = new();
    frame.id = env.generator.next_id++;
    frame.kind = kind;
    frame.port = $urandom_range(3);
    repeat (12) frame.data.push_back(8'($urandom));
    foreach (types[i]) begin
      frame.data.push_back(8'(types[i] >> 8));
      frame.data.push_back(8'(types[i]));
      frame.data.push_back(8'($urandom_range(15)));
      frame.data.push_back(8'($urandom));
    end
    frame.data.push_back(8'(etype >> 8));
    frame.data.push_back(8'(etype));
    foreach (words[i]) for (int b = 3; b >= 0; b--) frame.data.push_back(words[i][8*b+:8]);
    frame.data.push_back(8'(payload));
    if (len < frame.data.size() + 4) begin
      while (frame.data.size() > len) void'(frame.data.pop_back());
      frame.has_id = 0;
      return frame;
    end
    while (frame.data.size() < len - 4) frame.data.push_back(8'($urandom));
    for (int b = 3; b >= 0; b--) frame.data.push_back(frame.id[8*b+:8]);
    return frame;
  endfunction

  // An MPLS frame with the default types, its top label given and the rest of the stack random
  function cal_tb_frame mpls(int len, int unsigned top_label, int ttl = 64, int tags = 0,
                             int labels = 1, int payload = 'h45, frame_kind_e kind = KIND_FORWARD);
    int unsigned types[$];
    bit [31:0] words[$];
    for (int t = 0; t < tags; t++) types.push_back(t % 2 == 0 ? env.tag_types[15:0] : env.tag_types[31:16]);
    words.push_back(label_word(top_label, ttl, labels == 1, $urandom_range(7)));
    for (int l = 1; l < labels; l++)
      words.push_back(label_word($urandom_range(32'hFFFFF, 16), $urandom_range(255), l == labels - 1,
                                 $urandom_range(7)));
    return craft(len, types, env.etype, words, payload, kind);
  endfunction

  function cal_tb_frame forward_frame(int len = 0);
    if (len == 0) len = $urandom_range(300, 64);
    return mpls(len, base + LABEL_SWAP, $urandom_range(255, 2), $urandom_range(2), $urandom_range(4, 1));
  endfunction

  // A punted frame: expired TTL on a live label
  function cal_tb_frame punt_frame(int len = 0);
    if (len == 0) len = $urandom_range(300, 64);
    return mpls(len, base + LABEL_SWAP, $urandom_range(1), $urandom_range(2), 1, 'h45, KIND_TTL_EXPIRED);
  endfunction

  // A dropped frame: a label inside the block never staged
  function cal_tb_frame miss_frame(int len = 0);
    if (len == 0) len = $urandom_range(300, 64);
    return mpls(len, base + LABEL_MISS, 64, $urandom_range(2), 1, 'h45, KIND_MISS);
  endfunction

  function int segments_of(cal_tb_frame frame);
    return (frame.data.size() + SEGMENT_BYTES - 1) / SEGMENT_BYTES;
  endfunction

  // SET-UP

  // Directed entries in a block at the base, and the generator's pool for random traffic
  task stage_directed();
    cal_tb_entry entry;
    int result;
    int unsigned labels[$];
    bit used[int unsigned];
    env.commands.block(base, result);
    entry = env.random_entry(base + LABEL_SWAP, '{OP_SWAP}, 16'hA001);
    env.commands.stage(entry, result);
    entry = env.random_entry(base + LABEL_POP, '{OP_POP}, 16'hA002);
    env.commands.stage(entry, result);
    entry = env.random_entry(base + LABEL_PUSH, '{OP_SWAP_PUSH2}, 16'hA003);
    entry.ttl_pipe = 1;
    env.commands.stage(entry, result);
    used[base + LABEL_SWAP] = 1;
    used[base + LABEL_POP] = 1;
    used[base + LABEL_PUSH] = 1;
    used[base + LABEL_MISS] = 1;
    while (labels.size() < 48) begin
      int unsigned label = base + $urandom_range(env.ilm_entries - 1, 16);
      if (used.exists(label)) continue;
      used[label] = 1;
      labels.push_back(label);
      env.commands.stage(env.random_entry(label, all_ops, 16'hB000 + labels.size()), result);
    end
    env.commands.commit(result);
    env.generator.base = base;
    env.generator.pool = labels;
    env.generator.miss_labels.delete();
    env.generator.miss_labels.push_back(base + LABEL_MISS);
  endtask

  // COUNTERS AND STICKY

  task read_counters(output longint unsigned value[COUNTERS]);
    for (int i = 0; i < COUNTERS; i++) env.axi.read_counter(i, value[i]);
  endtask

  function void model_counters(output longint value[COUNTERS]);
    for (int i = 0; i < COUNTERS; i++) value[i] = longint'({cal_ref_counter_hi(i), cal_ref_counter_lo(i)});
  endfunction

  task snapshot();
    read_counters(device_before);
    model_counters(model_before);
  endtask

  // Every counter moved as the model says, and as the case intends where it says so
  task check_counters(string name, bit with_intent);
    longint unsigned device[COUNTERS];
    longint model[COUNTERS];
    longint device_delta;
    longint model_delta;
    read_counters(device);
    model_counters(model);
    for (int i = 0; i < COUNTERS; i++) begin
      device_delta = longint'(device[i] - device_before[i]);
      model_delta = model[i] - model_before[i];
      if (device_delta != model_delta)
        env.scoreboard.fail($sformatf("%s: counter %0d moved by %0d, model %0d", name, i, device_delta,
                                      model_delta));
      if (with_intent && model_delta != intended[i])
        env.scoreboard.fail($sformatf("%s: model moved counter %0d by %0d, the case makes %0d", name, i,
                                      model_delta, intended[i]));
    end
  endtask

  task clear_sticky();
    env.axi.write_ok(REG_STICKY, 32'h8000_0000);
    cal_ref_sticky_clear();
  endtask

  task check_sticky(string name);
    bit [31:0] value;
    string mismatch;
    env.axi.read_ok(REG_STICKY, value);
    mismatch = env.sticky_mismatch(value);
    if (mismatch != "") env.scoreboard.fail($sformatf("%s: %s", name, mismatch));
  endtask

  // CASES

  // Wait until every frame sent was predicted and seen, or the outputs stay quiet where frames may be
  // lost, then give the device time for its drops
  task settle();
    int quiet = 0;
    env.wait_sent();
    while (!env.scoreboard.idle() && quiet < env.drain_cycles) begin
      @(env.ctl.cb);
      if (env.main_monitor.last_transfer == env.cycle || env.punt_monitor.last_transfer == env.cycle) quiet = 0;
      else quiet++;
    end
    wait_cycles(settle_cycles);
  endtask

  task begin_case(string name);
    settle();
    case_name = name;
    foreach (intended[i]) intended[i] = 0;
    batch.delete();
    snapshot();
    clear_sticky();
  endtask

  // Queue a frame and the counter it must move
  function void add(cal_tb_frame frame, int counter);
    batch.push_back(frame);
    if (counter >= 0) intended[counter]++;
  endfunction

  function void intend(int counter, int count = 1);
    intended[counter] += count;
  endfunction

  task end_case();
    foreach (batch[i]) env.driver.pending.push_back(batch[i]);
    settle();
    check_counters(case_name, 1);
    check_sticky(case_name);
    if (env.scoreboard.verbose) $display("[%0d] case %s done", env.cycle, case_name);
  endtask

  // Valid segments without start: the rest of a frame whose start was never sent
  task send_headless(int len, int error_segment = -1);
    cal_tb_frame frame = env.generator.make(KIND_FORWARD, len);
    frame.error_segment = error_segment;
    while (env.driver.busy()) @(env.ctl.cb);
    env.driver.current = frame;
    env.driver.segment_index = 1;
    env.driver.offset = SEGMENT_BYTES;
    env.driver.paused = 0;
    env.driver.pause_left = 0;
    while (env.driver.current != null) @(env.ctl.cb);
  endtask

  // The segments after a nonzero empty are not sent
  task drop_tail(cal_tb_frame frame);
    int waited = 0;
    while (!(frame.started && env.driver.current != frame && env.driver.orphan_left > 0)) begin
      @(env.ctl.cb);
      if (++waited > env.hang_cycles) begin
        env.scoreboard.fail($sformatf("%s: the driver never reached the nonzero empty", case_name));
        return;
      end
    end
    env.driver.orphan_left = 0;
  endtask

  function void quiet_bus();
    env.driver.rate_gbps = 0.0;
    env.driver.gap_percent = 0;
    env.driver.idle_percent = 0;
  endfunction
endclass

// ONE CAUSE PER FRAME
// Every start cause alone, the start causes in pairs where the first wins, and the end causes on top
// of each, one frame at a time. Every counter is read around each case, so a frame counted twice, or
// under a second cause, shows against the model. Two frames of one beat with different causes leave
// the earlier in STICKY. A random phase with aborts and MAC errors ends the test.
class cal_tb_exc_attribution_test extends cal_tb_exc_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 1500;
    quiet_bus();
  endfunction

  task single(string name, cal_tb_frame frame, int counter);
    begin_case(name);
    add(frame, counter);
    end_case();
  endtask

  // A frame cut after some segments by the next start, which is forwarded
  task aborted(string name, cal_tb_frame frame, int keep_segments);
    begin_case(name);
    frame.cut_segments = keep_segments;
    add(frame, CAUSE_CONTRACT);
    add(forward_frame(), COUNT_FORWARD);
    end_case();
  endtask

  task with_mac_error(string name, cal_tb_frame frame, int counter, bit at_start);
    frame.mac_error = 1;
    frame.error_segment = at_start ? 0 : segments_of(frame) - 1;
    single(name, frame, counter);
  endtask

  virtual task body();
    cal_tb_frame frame;
    cal_tb_frame first;
    cal_tb_frame second;
    int unsigned three_tags[$];
    bit [31:0] words[$];
    env.wait_sweep();
    stage_directed();

    // Each start cause alone
    single("forwarded", forward_frame(), COUNT_FORWARD);
    single("truncated", mpls($urandom_range(38, 33), base + LABEL_SWAP, 64, 2, 4), CAUSE_TRUNCATED);
    three_tags = '{env.tag_types[15:0], env.tag_types[31:16], env.tag_types[15:0]};
    words = '{label_word(base + LABEL_SWAP, 64, 1)};
    single("tag depth", craft(80, three_tags, env.etype, words, 'h45, KIND_TAG_DEPTH), CAUSE_TAG_DEPTH);
    words = '{label_word(base + LABEL_SWAP, 64, 1)};
    single("not MPLS", craft(80, no_tags, 16'h0800, words, 'h45, KIND_NOT_MPLS), CAUSE_NOT_MPLS);
    single("stack depth", mpls(100, base + LABEL_SWAP, 64, 1, 5, 'h45, KIND_STACK_DEPTH), CAUSE_STACK_DEPTH);
    single("reserved label", mpls(80, 3, 64, 0, 2, 'h45, KIND_RESERVED), CAUSE_RESERVED_LABEL);
    single("TTL 1", mpls(80, base + LABEL_SWAP, 1), CAUSE_TTL_EXPIRED);
    single("TTL 0", mpls(80, base + LABEL_SWAP, 0), CAUSE_TTL_EXPIRED);
    single("below the block", mpls(80, base - 1, 64, 0, 1, 'h45, KIND_OUT_OF_BLOCK), CAUSE_OUT_OF_BLOCK);
    single("past the block", mpls(80, base + env.ilm_entries, 64, 0, 1, 'h45, KIND_OUT_OF_BLOCK),
           CAUSE_OUT_OF_BLOCK);
    single("ILM miss", miss_frame(), CAUSE_ILM_MISS);
    single("pop payload", mpls(80, base + LABEL_POP, 64, 1, 1, 'h55, KIND_PAYLOAD), CAUSE_POP_PAYLOAD);

    // Two start causes on one frame, the first in the table wins
    single("truncated reserved label", mpls(33, 5, 64, 2, 4), CAUSE_TRUNCATED);
    three_tags = '{env.tag_types[31:16], env.tag_types[31:16], env.tag_types[15:0]};
    words = '{label_word(5, 0, 1)};
    single("tag depth on a reserved label", craft(80, three_tags, env.etype, words, 'h45, KIND_TAG_DEPTH),
           CAUSE_TAG_DEPTH);
    single("stack depth with TTL 0", mpls(100, 7, 0, 0, 5, 'h45, KIND_STACK_DEPTH), CAUSE_STACK_DEPTH);
    single("reserved label with TTL 0", mpls(80, 2, 0, 1), CAUSE_RESERVED_LABEL);
    single("TTL 1 past the block", mpls(80, base + env.ilm_entries + 5, 1), CAUSE_TTL_EXPIRED);
    single("TTL 0 below the block", mpls(80, base - 100, 0), CAUSE_TTL_EXPIRED);

    // MAC error on a frame headed for drop or punt, at its start and at its end
    for (int at_start = 0; at_start < 2; at_start++) begin
      string where = at_start ? "at start" : "at end";
      with_mac_error({"truncated, MAC error ", where}, mpls(35, base + LABEL_SWAP, 64, 2, 4),
                     CAUSE_MAC_ERROR, at_start);
      words = '{label_word(base + LABEL_SWAP, 64, 1)};
      with_mac_error({"not MPLS, MAC error ", where}, craft(90, no_tags, 16'h86DD, words), CAUSE_MAC_ERROR,
                     at_start);
      with_mac_error({"stack depth, MAC error ", where}, mpls(120, base + LABEL_SWAP, 64, 0, 5),
                     CAUSE_MAC_ERROR, at_start);
      with_mac_error({"reserved label, MAC error ", where}, mpls(70, 1), CAUSE_MAC_ERROR, at_start);
      with_mac_error({"TTL, MAC error ", where}, punt_frame(), CAUSE_MAC_ERROR, at_start);
      with_mac_error({"out of block, MAC error ", where}, mpls(90, base - 1), CAUSE_MAC_ERROR, at_start);
      with_mac_error({"ILM miss, MAC error ", where}, miss_frame(), CAUSE_MAC_ERROR, at_start);
      with_mac_error({"pop payload, MAC error ", where}, mpls(90, base + LABEL_POP, 64, 0, 1, 'h05),
                     CAUSE_MAC_ERROR, at_start);

      // Forwarded with error and counted upstream, never under a cause
      begin_case({"forwarded, MAC error ", where});
      frame = forward_frame();
      frame.mac_error = 1;
      frame.error_segment = at_start ? 0 : segments_of(frame) - 1;
      add(frame, COUNT_FORWARD);
      intend(COUNT_FORWARD_MAC_ERROR);
      end_case();
    end

    // Aborts replace every other cause and never reach the punt port
    aborted("forwarded, aborted", forward_frame(400), 4);
    aborted("not MPLS, aborted", craft(200, no_tags, 16'h0800, '{label_word(base + LABEL_SWAP, 64, 1)}), 3);
    aborted("TTL, aborted", punt_frame(300), 3);
    aborted("ILM miss, aborted", miss_frame(300), 2);
    aborted("truncated by the abort", mpls(300, base + LABEL_SWAP, 64, 2, 4), 1);
    frame = punt_frame(300);
    frame.mac_error = 1;
    frame.error_segment = 1;
    aborted("TTL with MAC error, aborted", frame, 3);
    frame = forward_frame(300);
    frame.mac_error = 1;
    frame.error_segment = 0;
    aborted("forwarded with MAC error, aborted", frame, 3);

    // Two frames in one beat: both counted, STICKY takes the earlier
    for (int round = 0; round < 4; round++) begin
      begin_case($sformatf("two causes in one beat, round %0d", round));
      first = round % 2 == 0 ? miss_frame($urandom_range(64, 33)) : punt_frame($urandom_range(64, 33));
      second = round % 2 == 0 ? punt_frame($urandom_range(64, 33)) : miss_frame($urandom_range(64, 33));
      first.start_segment = 0;
      second.start_segment = 2;
      add(first, round % 2 == 0 ? CAUSE_ILM_MISS : CAUSE_TTL_EXPIRED);
      add(second, round % 2 == 0 ? CAUSE_TTL_EXPIRED : CAUSE_ILM_MISS);
      end_case();
    end

    // Random mix at line rate with gaps, MAC errors and aborts
    begin_case("random mix");
    env.driver.rate_gbps = 400.0;
    env.driver.gap_percent = 3;
    env.driver.idle_percent = 2;
    env.generator.reserved_percent = 6;
    env.generator.out_of_block_percent = 6;
    env.generator.ttl_percent = 6;
    env.generator.not_mpls_percent = 6;
    env.generator.miss_percent = 6;
    env.generator.tag_depth_percent = 3;
    env.generator.stack_depth_percent = 3;
    env.generator.payload_percent = 4;
    env.generator.mac_error_percent = 8;
    for (int i = 0; i < frames; i++) begin
      frame = env.generator.next();
      case ($urandom_range(49))
        0: frame.cut_segments = $urandom_range(segments_of(frame) - 1, 1);
        1: frame.bad_empty_segment = $urandom_range(segments_of(frame) - 1, 1);
        default: ;
      endcase
      env.driver.pending.push_back(frame);
    end
    env.driver.pending.push_back(forward_frame());
    settle();
    check_counters(case_name, 0);
    check_sticky(case_name);
  endtask
endclass

// STICKY IN INPUT ORDER
// Causes compete for STICKY. A frame that is dropped or punted names its cause only when its end
// passes the editor, while a refusal or a discarded run is named at the input at once. Each case puts
// such a frame ahead of a refusal, a third start or a run, in the same beat or the next, so the later
// place is named first and the earlier frame must still win. The reverse order, the two frames of one
// beat, and a long dropped frame ahead of a refusal follow. Every case starts from a clear with no
// frame in flight, so the model gives the exact value. The last case clears STICKY while a frame is
// in flight, and only there the check takes the set of causes the model allows.
class cal_tb_exc_sticky_order_test extends cal_tb_exc_test;
  int rounds = 4;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    quiet_bus();
  endfunction

  function cal_tb_frame one_segment();
    return mpls($urandom_range(32, 20), base + LABEL_SWAP, 64, 0, 1);
  endfunction

  function cal_tb_frame placed(cal_tb_frame frame, int segment);
    frame.start_segment = segment;
    return frame;
  endfunction

  // A short frame headed for drop or punt, and the counter it moves
  function cal_tb_frame late_frame(int round, output int counter, input int len = 0);
    if (len == 0) len = $urandom_range(64, 33);
    case (round % 3)
      0: begin
        counter = CAUSE_ILM_MISS;
        return miss_frame(len);
      end
      1: begin
        counter = CAUSE_TTL_EXPIRED;
        return punt_frame(len);
      end
      default: begin
        cal_tb_frame frame = punt_frame(len);
        frame.mac_error = 1;
        frame.error_segment = segments_of(frame) - 1;
        counter = CAUSE_MAC_ERROR;
        return frame;
      end
    endcase
  endfunction

  task clear_in_flight();
    env.axi.write_ok(REG_STICKY, 32'h8000_0000);
    cal_ref_sticky_clear_in_flight();
  endtask

  virtual task body();
    cal_tb_frame frame;
    int counter;
    int value;
    string mismatch;
    bit [31:0] sticky;
    if ($value$plusargs("rounds=%d", value)) rounds = value;
    env.wait_sweep();
    stage_directed();

    for (int round = 0; round < rounds; round++) begin
      // Admitted frame in segments 0 and 1, a one-segment frame refused in segment 2
      begin_case($sformatf("late cause, refusal in its beat, round %0d", round));
      add(placed(late_frame(round, counter), 0), counter);
      add(placed(one_segment(), 2), CAUSE_CONTRACT);
      add(forward_frame(), COUNT_FORWARD);
      end_case();

      // The same with a third start in segment 3
      begin_case($sformatf("late cause, third start in its beat, round %0d", round));
      add(placed(late_frame(round + 1, counter), 0), counter);
      add(placed(one_segment(), 2), CAUSE_CONTRACT);
      frame = placed(forward_frame($urandom_range(300, 100)), 3);
      frame.third_start = 1;
      add(frame, CAUSE_CONTRACT);
      add(forward_frame(), COUNT_FORWARD);
      end_case();

      // Refusal at the start of the next beat
      begin_case($sformatf("late cause, refusal in the next beat, round %0d", round));
      add(placed(late_frame(round + 2, counter), 0), counter);
      add(placed(one_segment(), 0), CAUSE_CONTRACT);
      add(forward_frame(), COUNT_FORWARD);
      end_case();

      // A discarded run right behind the frame
      begin_case($sformatf("late cause, then a discarded run, round %0d", round));
      frame = late_frame(round, counter, $urandom_range(120, 33));
      env.driver.pending.push_back(frame);
      while (!frame.started) @(env.ctl.cb);
      env.driver.add_orphans($urandom_range(3, 1), round % 2);
      intend(counter);
      intend(COUNT_CONTRACT_EVENT);
      add(forward_frame(), COUNT_FORWARD);
      end_case();

      // A long frame, its cause named many beats after its start, then a refusal
      begin_case($sformatf("long frame with a late cause, then a refusal, round %0d", round));
      add(late_frame(round + 1, counter, $urandom_range(1500, 600)), counter);
      add(one_segment(), CAUSE_CONTRACT);
      add(forward_frame(), COUNT_FORWARD);
      end_case();

      // Reverse order: the refusal or the run comes first in the input
      begin_case($sformatf("refusal, then a late cause in its beat, round %0d", round));
      add(placed(one_segment(), 0), CAUSE_CONTRACT);
      add(placed(late_frame(round, counter), 1), counter);
      add(forward_frame(), COUNT_FORWARD);
      end_case();

      begin_case($sformatf("discarded run, then a late cause, round %0d", round));
      env.driver.add_orphans($urandom_range(3, 1), round % 2);
      intend(COUNT_CONTRACT_EVENT);
      add(late_frame(round + 2, counter), counter);
      add(forward_frame(), COUNT_FORWARD);
      end_case();

      // Two frames of one beat with different late causes
      begin_case($sformatf("two late causes in one beat, round %0d", round));
      add(placed(late_frame(round, counter), 0), counter);
      add(placed(late_frame(round + 1, counter), 2), counter);
      end_case();
    end

    // A clear while a long dropped frame is in flight: its cause or the later refusal's
    begin_case("clear with a frame in flight");
    frame = miss_frame(3000);
    env.driver.pending.push_back(frame);
    intend(CAUSE_ILM_MISS);
    while (!frame.started) @(env.ctl.cb);
    wait_cycles(4);
    clear_in_flight();
    add(one_segment(), CAUSE_CONTRACT);
    add(forward_frame(), COUNT_FORWARD);
    end_case();
    if (cal_ref_sticky_exact()) env.scoreboard.fail("model still exact after a clear under traffic");
  endtask
endclass

// INPUT CONTRACT CASES
// Each violation of the table in the specification on its own, with every counter checked around
// it: segments without start ending with end, with and without error; a third start; a start inside
// a frame; nonzero empty without end in the header window and later, with and without segments after
// it; frames that end in their start segment; a start segment with nonzero empty; gaps and idle beats
// inside frames.
class cal_tb_exc_contract_test extends cal_tb_exc_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    quiet_bus();
  endfunction

  // A frame of one segment, still 29 bytes or more so the model parses a whole header
  function cal_tb_frame one_segment();
    return mpls($urandom_range(32, 20), base + LABEL_SWAP, 64, 0, 1);
  endfunction

  virtual task body();
    cal_tb_frame frame;
    int keep;
    env.wait_sweep();
    stage_directed();

    // Outside a frame
    for (int round = 0; round < 2; round++) begin
      // A run lasts up to the next start, so each case ends with a frame
      begin_case($sformatf("end without start, error %0d", round));
      send_headless($urandom_range(200, 40), round == 0 ? -1 : 1);
      intend(COUNT_CONTRACT_EVENT);
      add(forward_frame(), COUNT_FORWARD);
      end_case();

      // A frame between two runs makes them two events
      begin_case($sformatf("segments without start, error %0d", round));
      env.driver.add_orphans($urandom_range(6, 1), round);
      frame = forward_frame();
      env.driver.pending.push_back(frame);
      while (!frame.started) @(env.ctl.cb);
      env.driver.add_orphans($urandom_range(3, 1), !round);
      intend(COUNT_CONTRACT_EVENT, 2);
      intend(COUNT_FORWARD);
      add(miss_frame(), CAUSE_ILM_MISS);
      end_case();
    end

    // Idle beats do not end a run, whatever the mix of its segments
    begin_case("one hunting run");
    env.driver.add_orphans(3, 1);
    send_headless(150, 2);
    wait_cycles(20);
    send_headless(70);
    intend(COUNT_CONTRACT_EVENT);
    add(forward_frame(), COUNT_FORWARD);
    end_case();

    // Three starts in one beat, two of them one-segment frames
    begin_case("third start after one-segment frames");
    frame = mpls($urandom_range(64, 33), base + LABEL_SWAP);
    frame.start_segment = 3;
    add(frame, COUNT_FORWARD);
    frame = one_segment();
    frame.start_segment = 1;
    add(frame, -1);
    frame = one_segment();
    frame.start_segment = 2;
    add(frame, -1);
    frame = forward_frame($urandom_range(300, 100));
    frame.start_segment = 3;
    frame.third_start = 1;
    add(frame, -1);
    intend(CAUSE_CONTRACT, 3);
    add(forward_frame(), COUNT_FORWARD);
    end_case();

    // Four starts in one beat, each cutting the frame before it
    begin_case("third start cutting two frames");
    for (int i = 0; i < 4; i++) begin
      frame = forward_frame($urandom_range(200, 70));
      frame.start_segment = i;
      if (i < 3) frame.cut_segments = 1;
      if (i >= 2) frame.third_start = 1;
      add(frame, CAUSE_CONTRACT);
    end
    add(miss_frame(), CAUSE_ILM_MISS);
    end_case();

    // A start inside a frame, in the header window and after it
    for (int round = 0; round < 3; round++) begin
      keep = round == 0 ? 1 : round == 1 ? 2 : 6;
      begin_case($sformatf("start after %0d segments", keep));
      frame = round == 2 ? punt_frame(600) : forward_frame(600);
      frame.cut_segments = keep;
      add(frame, CAUSE_CONTRACT);
      add(forward_frame(), COUNT_FORWARD);
      end_case();
    end

    // Nonzero empty without end: one event at the violation, none for the rest of the frame
    for (int round = 0; round < 6; round++) begin
      keep = round % 3 == 0 ? 1 : round % 3 == 1 ? 2 : 5;
      begin_case($sformatf("nonzero empty at segment %0d%s", keep, round < 3 ? "" : ", nothing after"));
      frame = round == 4 ? punt_frame(500) : forward_frame(500);
      frame.bad_empty_segment = keep;
      if (round >= 3) frame.start_segment = (3 - keep % 4 + 4) % 4;
      add(frame, CAUSE_CONTRACT);
      intend(COUNT_CONTRACT_EVENT);
      env.driver.pending.push_back(frame);
      batch.delete();
      if (round >= 3) drop_tail(frame);
      end_case();
    end

    // The rest of a frame ending with end, sent after the nonzero empty
    begin_case("nonzero empty, rest ending with end");
    frame = forward_frame(400);
    frame.bad_empty_segment = 2;
    frame.start_segment = 1;
    add(frame, CAUSE_CONTRACT);
    intend(COUNT_CONTRACT_EVENT);
    env.driver.pending.push_back(frame);
    batch.delete();
    drop_tail(frame);
    send_headless(300);
    add(forward_frame(), COUNT_FORWARD);
    end_case();

    // Refused whole at the start segment
    for (int round = 0; round < 3; round++) begin
      begin_case($sformatf("frame in its start segment, round %0d", round));
      frame = one_segment();
      frame.start_segment = round;
      add(frame, CAUSE_CONTRACT);
      add(forward_frame(), COUNT_FORWARD);
      end_case();

      begin_case($sformatf("start segment with nonzero empty, round %0d", round));
      frame = round == 1 ? punt_frame(200) : forward_frame(200);
      frame.bad_empty_segment = 0;
      frame.start_segment = round;
      add(frame, CAUSE_CONTRACT);
      add(forward_frame(), COUNT_FORWARD);
      end_case();
    end

    // A refused frame inside an open one: both go
    begin_case("refused start inside a frame");
    frame = forward_frame(300);
    frame.cut_segments = 2;
    frame.start_segment = 0;
    add(frame, CAUSE_CONTRACT);
    frame = one_segment();
    frame.start_segment = 2;
    add(frame, CAUSE_CONTRACT);
    add(forward_frame(), COUNT_FORWARD);
    end_case();

    // Gaps and idle beats inside frames are no violation
    begin_case("gaps inside frames");
    env.driver.gap_percent = 25;
    env.driver.idle_percent = 15;
    for (int i = 0; i < 40; i++) begin
      case (i % 4)
        0: add(forward_frame($urandom_range(400, 33)), COUNT_FORWARD);
        1: add(punt_frame($urandom_range(400, 33)), CAUSE_TTL_EXPIRED);
        2: add(miss_frame($urandom_range(400, 33)), CAUSE_ILM_MISS);
        default: begin
          frame = forward_frame($urandom_range(400, 100));
          frame.pause_after = $urandom_range(2, 1);
          frame.pause_cycles = $urandom_range(60, 5);
          add(frame, COUNT_FORWARD);
        end
      endcase
    end
    end_case();
    quiet_bus();
  endtask
endclass

// MAC ERRORS BEFORE AND AFTER THE HEADER LEFT
// Long frames pause after their header, so the header has been looked up and has left before the
// error arrives at the end. Forwarded frames leave with error and count as forwarded and upstream;
// punted frames are removed from the punt queue whole and count as MAC_ERROR, as do dropped ones.
class cal_tb_exc_mac_error_test extends cal_tb_exc_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 1500;
    quiet_bus();
  endfunction

  task one(string name, cal_tb_frame frame, int counter, int error_at, bit pause);
    begin_case(name);
    frame.mac_error = 1;
    frame.error_segment = error_at;
    if (pause) begin
      frame.pause_after = 2;
      frame.pause_cycles = 300;
    end
    add(frame, counter);
    if (counter == COUNT_FORWARD) intend(COUNT_FORWARD_MAC_ERROR);
    end_case();
  endtask

  virtual task body();
    cal_tb_frame frame;
    int last;
    env.wait_sweep();
    stage_directed();
    for (int round = 0; round < 2; round++) begin
      int len = round == 0 ? 2000 : 9216;
      frame = forward_frame(len);
      last = segments_of(frame) - 1;
      one($sformatf("forwarded %0d bytes, error at start", len), frame, COUNT_FORWARD, 0, 0);
      frame = forward_frame(len);
      one($sformatf("forwarded %0d bytes, error after the header left", len), frame, COUNT_FORWARD, last, 1);
      frame = forward_frame(len);
      one($sformatf("forwarded %0d bytes, error in the middle", len), frame, COUNT_FORWARD, last / 2, 1);
      frame = punt_frame(len);
      one($sformatf("punted %0d bytes, error at start", len), frame, CAUSE_MAC_ERROR, 0, 0);
      frame = punt_frame(len);
      one($sformatf("punted %0d bytes, error after the header left", len), frame, CAUSE_MAC_ERROR, last, 1);
      frame = miss_frame(len);
      one($sformatf("dropped %0d bytes, error at start", len), frame, CAUSE_MAC_ERROR, 0, 0);
      frame = miss_frame(len);
      one($sformatf("dropped %0d bytes, error after the header left", len), frame, CAUSE_MAC_ERROR, last, 1);
    end

    // Push of two labels and pop with the error at the end
    frame = mpls(3000, base + LABEL_PUSH, 64, 1, 2);
    one("push two, error after the header left", frame, COUNT_FORWARD, segments_of(frame) - 1, 1);
    frame = mpls(3000, base + LABEL_POP, 64, 1, 1, 'h45);
    one("pop, error after the header left", frame, COUNT_FORWARD, segments_of(frame) - 1, 1);

    // Errors on the three outcomes at line rate
    begin_case("random mix with MAC errors");
    env.driver.rate_gbps = 400.0;
    env.driver.gap_percent = 2;
    env.generator.reserved_percent = 10;
    env.generator.ttl_percent = 10;
    env.generator.miss_percent = 10;
    env.generator.not_mpls_percent = 5;
    env.generator.mac_error_percent = 25;
    env.generator.max_len = 3000;
    for (int i = 0; i < frames; i++) env.driver.pending.push_back(env.generator.next());
    settle();
    check_counters(case_name, 0);
  endtask
endclass

// PUNT QUEUE OVERFLOW
// The punt port is stalled. Pairs of punted frames start in one beat: first with the second ending
// with a MAC error, which leaves the first whole, then until the punt queue overflows, where a pair
// can be split. Which frames are lost depends on timing, so the frames missing from the punt port
// are moved to PUNT_OVERFLOW in the model and the counters must then agree exactly.
class cal_tb_exc_punt_overflow_test extends cal_tb_exc_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    quiet_bus();
  endfunction

  function cal_tb_frame placed(cal_tb_frame frame, int segment);
    frame.start_segment = segment;
    return frame;
  endfunction

  // Both frames start in one beat, and the bus rests after them to keep the input under line rate
  task send_pair(cal_tb_frame first, cal_tb_frame second);
    env.driver.pending.push_back(first);
    env.driver.pending.push_back(second);
    while (!second.started) @(env.ctl.cb);
    if (first.start_cycle != second.start_cycle)
      env.scoreboard.fail($sformatf("%s: frames 0x%08h and 0x%08h did not start in one beat", case_name,
                                    first.id, second.id));
    wait_cycles(segments_of(second) / 4 + 4);
  endtask

  virtual task body();
    cal_tb_frame firsts[$];
    cal_tb_frame seconds[$];
    cal_tb_frame forwards[$];
    cal_tb_frame frame;
    int lost;
    int split;
    int kept;
    env.wait_sweep();
    stage_directed();

    // Second of each pair with a MAC error, nothing overflows
    begin_case("pairs, second with MAC error");
    env.punt_ready.ready_percent = 0;
    for (int i = 0; i < 40; i++) begin
      add(placed(punt_frame($urandom_range(64, 33)), 0), CAUSE_TTL_EXPIRED);
      frame = placed(punt_frame($urandom_range(200, 33)), 2);
      frame.mac_error = 1;
      frame.error_segment = segments_of(frame) - 1;
      add(frame, CAUSE_MAC_ERROR);
      send_pair(batch[$ - 1], batch[$]);
    end
    batch.delete();
    env.wait_sent();
    wait_cycles(300);
    env.punt_ready.ready_percent = 100;
    end_case();

    // Until the queue overflows, forwarded frames in between
    begin_case("pairs until the punt queue overflows");
    env.scoreboard.lossy = 1;
    env.punt_ready.ready_percent = 0;
    for (int i = 0; i < 200; i++) begin
      firsts.push_back(placed(punt_frame($urandom_range(64, 33)), 0));
      seconds.push_back(placed(punt_frame($urandom_range(400, 100)), 2));
      send_pair(firsts[i], seconds[i]);
      if (i % 8 == 7) begin
        forwards.push_back(forward_frame());
        env.driver.pending.push_back(forwards[$]);
      end
    end
    env.wait_sent();
    wait_cycles(500);
    env.punt_ready.ready_percent = 100;
    settle();

    foreach (firsts[i]) begin
      bit first_out = env.scoreboard.matched.exists(firsts[i].id);
      bit second_out = env.scoreboard.matched.exists(seconds[i].id);
      if (!firsts[i].admitted || !seconds[i].admitted)
        env.scoreboard.fail($sformatf("%s: a punted frame was refused at the input", case_name));
      lost += int'(!first_out) + int'(!second_out);
      kept += int'(first_out) + int'(second_out);
      if (first_out && !second_out) split++;
      if (!first_out && second_out)
        env.scoreboard.fail($sformatf("%s: frame 0x%08h left the punt port after 0x%08h of its beat was lost",
                                      case_name, seconds[i].id, firsts[i].id));
      if (!first_out) env.frame_moved(firsts[i], CAUSE_PUNT_OVERFLOW);
      if (!second_out) env.frame_moved(seconds[i], CAUSE_PUNT_OVERFLOW);
    end
    foreach (forwards[i])
      if (!env.scoreboard.matched.exists(forwards[i].id))
        env.scoreboard.fail($sformatf("%s: forwarded %s lost while the punt port stalled", case_name,
                                      forwards[i].describe()));
    $display("%s: %0d punted frames kept, %0d lost to the punt queue, %0d pairs split by the overflow",
             env.test_name, kept, lost, split);
    if (lost == 0) env.scoreboard.fail($sformatf("%s: the punt queue never overflowed", case_name));
    if (kept > 128 + 8)
      env.scoreboard.fail($sformatf("%s: %0d punted frames kept in a queue of 128 beats", case_name, kept));
    intend(CAUSE_TTL_EXPIRED, kept);
    intend(CAUSE_PUNT_OVERFLOW, lost);
    intend(COUNT_FORWARD, forwards.size());
    check_counters(case_name, 1);
    check_sticky(case_name);
  endtask
endclass

// PUNT PORT STALLED UNDER LINE RATE
// The main path carries SWAP traffic at 400 Gb/s while the punt port never takes a beat. Forwarded
// frames must all leave; punted frames beyond the queue are lost as PUNT_OVERFLOW and nothing else.
class cal_tb_exc_punt_stall_test extends cal_tb_exc_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 3000;
    env.generator.reserved_percent = 3;
    env.generator.ttl_percent = 3;
    env.generator.not_mpls_percent = 2;
    env.generator.max_len = 1518;
    env.driver.gap_percent = 1;
  endfunction

  function int punt_cause(frame_kind_e kind);
    case (kind)
      KIND_RESERVED: return CAUSE_RESERVED_LABEL;
      KIND_TTL_EXPIRED: return CAUSE_TTL_EXPIRED;
      KIND_NOT_MPLS: return CAUSE_NOT_MPLS;
      default: return CAUSE_NONE;
    endcase
  endfunction

  virtual task body();
    cal_tb_frame sent[$];
    int lost;
    int punts;
    int forwards;
    env.wait_sweep();
    env.build_pool(64, swap_ops);
    begin_case("punt port stalled at line rate");
    env.scoreboard.lossy = 1;
    env.punt_ready.ready_percent = 0;
    env.main_ready.ready_percent = 100;
    for (int i = 0; i < frames; i++) begin
      sent.push_back(env.generator.next());
      env.driver.pending.push_back(sent[i]);
    end
    env.wait_sent();
    wait_cycles(500);
    env.punt_ready.ready_percent = 100;
    settle();

    foreach (sent[i]) begin
      int cause = punt_cause(sent[i].kind);
      if (!sent[i].admitted) begin
        env.scoreboard.fail($sformatf("frame refused at the input: %s", sent[i].describe()));
        continue;
      end
      if (cause == CAUSE_NONE) begin
        forwards++;
        if (!env.scoreboard.matched.exists(sent[i].id))
          env.scoreboard.fail($sformatf("main output lost %s while the punt port stalled", sent[i].describe()));
        continue;
      end
      punts++;
      intend(cause);
      if (!env.scoreboard.matched.exists(sent[i].id)) begin
        lost++;
        env.frame_moved(sent[i], CAUSE_PUNT_OVERFLOW);
        intended[cause]--;
        intend(CAUSE_PUNT_OVERFLOW);
      end
    end
    intend(COUNT_FORWARD, forwards);
    $display("%s: %0d forwarded, %0d punted of which %0d lost to the stalled punt port", env.test_name,
             forwards, punts, lost);
    if (lost == 0) env.scoreboard.fail("the punt queue never overflowed");
    if (env.scoreboard.partial_seen != 0) env.scoreboard.fail("main output cut while the punt port stalled");
    check_counters(case_name, 1);
  endtask
endclass

// PUNT QUEUE CAPACITY
// The punt port is stalled before the first frame, and punted frames of several beats arrive back to
// back. A frame of n segments takes ceil(n/4) of the queue's 128 beats, so every frame of the longest
// run from the first whose beats add up to 128 or fewer must leave once the port is released, and a
// later frame may be lost only when the frames kept before it leave it no room. Lost frames are moved
// to PUNT_OVERFLOW in the model, and then every counter and STICKY must agree exactly. The fill test
// sends 27 frames of 256 bytes and one of 9,216 bytes, 126 beats in all. The sizes test sends more
// frames than the queue holds: one size starting in segment 0, in another segment, or right behind
// the previous frame, two sizes in turn, and pairs of frames starting in one beat.
class cal_tb_exc_punt_capacity_test extends cal_tb_exc_test;
  localparam int PUNT_QUEUE_BEATS = 128;
  localparam int PUNT_QUEUE_LOG2 = 7;
  localparam int STALL_TAIL = 200;      // idle cycles before the port is released
  localparam int EXCESS_BEATS = 40;     // beats sent past the queue in the sizes test
  localparam int FILL_LABEL = 5;

  bit sweep;

  function new(cal_tb_env env, bit sweep);
    super.new(env);
    this.sweep = sweep;
  endfunction

  virtual function void configure();
    quiet_bus();
    env.main_ready.ready_percent = 100;
  endfunction

  // FRAMES

  // RESERVED_LABEL, the top label with S set; a start segment of -1 follows the previous frame
  function cal_tb_frame punted(int len, int segment, int label = -1);
    cal_tb_frame frame;
    if (label < 0) label = $urandom_range(15);
    frame = mpls(len, label, $urandom_range(255, 2), $urandom_range(2), 1, 'h45, KIND_RESERVED);
    frame.start_segment = segment;
    return frame;
  endfunction

  function int beats_of(cal_tb_frame frame);
    return (segments_of(frame) + SEGMENTS - 1) / SEGMENTS;
  endfunction

  // Frames of one size until the queue is exceeded by the excess
  function void add_size(ref cal_tb_frame frames[$], input int len, int segment);
    int beats = 0;
    while (beats < PUNT_QUEUE_BEATS + EXCESS_BEATS) begin
      frames.push_back(punted(len, segment));
      beats += beats_of(frames[$]);
    end
  endfunction

  // Two sizes in turn
  function void add_mix(ref cal_tb_frame frames[$], input int first_len, int second_len, int segment);
    int beats = 0;
    while (beats < PUNT_QUEUE_BEATS + EXCESS_BEATS) begin
      frames.push_back(punted(frames.size() % 2 == 0 ? first_len : second_len, segment));
      beats += beats_of(frames[$]);
    end
  endfunction

  // A frame of two segments and a longer one starting after it in the same beat
  function void add_pairs(ref cal_tb_frame frames[$], input int first_segment, int second_segment,
                          int second_len);
    int beats = 0;
    while (beats < PUNT_QUEUE_BEATS + EXCESS_BEATS) begin
      frames.push_back(punted($urandom_range(64, 33), first_segment));
      frames.push_back(punted(second_len, second_segment));
      beats += beats_of(frames[$ - 1]) + beats_of(frames[$]);
    end
  endfunction

  // CHECKS

  task check_queue_size();
    bit [31:0] value;
    env.axi.read_ok(REG_CONFIG, value);
    if (value[23:16] != PUNT_QUEUE_LOG2)
      env.scoreboard.fail($sformatf("CONFIG gives 2**%0d punt queue beats, the specification %0d",
                                    value[23:16], PUNT_QUEUE_BEATS));
  endtask

  // The input carried the frames without an idle beat between them, and pairs in one beat
  function void check_placement(cal_tb_frame frames[$], bit paired);
    longint end_cycle;
    foreach (frames[i]) begin
      if (!frames[i].started) continue;
      if (frames[i].start_segment >= 0 && frames[i].sent_segment != frames[i].start_segment)
        env.scoreboard.fail($sformatf("%s: %s started in segment %0d, not %0d", case_name,
                                      frames[i].describe(), frames[i].sent_segment, frames[i].start_segment));
      if (i == 0) continue;
      end_cycle = frames[i - 1].start_cycle
          + (frames[i - 1].sent_segment + segments_of(frames[i - 1]) - 1) / SEGMENTS;
      if (frames[i].start_cycle > end_cycle + 1)
        env.scoreboard.fail($sformatf("%s: idle beat before %s", case_name, frames[i].describe()));
      if (paired && i % 2 == 1 && frames[i].start_cycle != frames[i - 1].start_cycle)
        env.scoreboard.fail($sformatf("%s: %s did not start in the beat of the frame before it", case_name,
                                      frames[i].describe()));
    end
  endfunction

  // CASE

  // Send with the punt port stalled, release it, and hold what left against the queue's beats
  task stalled_case(string name, cal_tb_frame frames[$], bit paired = 0);
    longint punt_beats;
    int bound = 0;
    int bound_beats = 0;
    int sent_beats = 0;
    int kept = 0;
    int kept_beats = 0;
    int lost = 0;
    int lost_with_room = 0;
    string first_with_room;
    longint last_out = -1;

    begin_case(name);
    env.scoreboard.lossy = 1;
    env.punt_ready.ready_percent = 0;
    wait_cycles(4);
    punt_beats = env.punt_monitor.beats;
    foreach (frames[i]) env.driver.pending.push_back(frames[i]);
    env.wait_sent();
    wait_cycles(STALL_TAIL);
    if (env.punt_monitor.beats != punt_beats)
      env.scoreboard.fail($sformatf("%s: the punt port took %0d beats while stalled", name,
                                    env.punt_monitor.beats - punt_beats));
    env.punt_ready.ready_percent = 100;
    settle();
    env.scoreboard.step(env.cycle);
    env.scoreboard.drain_end();
    check_placement(frames, paired);

    // Longest run from the first frame that fits the queue's beats
    foreach (frames[i]) begin
      sent_beats += beats_of(frames[i]);
      if (bound == i && bound_beats + beats_of(frames[i]) <= PUNT_QUEUE_BEATS) begin
        bound++;
        bound_beats += beats_of(frames[i]);
      end
    end

    // Frames out in order, two of them may start in one beat, and a frame lost only where the frames
    // kept before it leave no room
    foreach (frames[i]) begin
      if (!frames[i].admitted) begin
        env.scoreboard.fail($sformatf("%s: %s was refused at the input", name, frames[i].describe()));
        continue;
      end
      if (env.scoreboard.matched.exists(frames[i].id)) begin
        if (frames[i].out_cycle < last_out)
          env.scoreboard.fail($sformatf("%s: %s left the punt port out of order", name, frames[i].describe()));
        last_out = frames[i].out_cycle;
        kept++;
        kept_beats += beats_of(frames[i]);
        continue;
      end
      lost++;
      env.frame_moved(frames[i], CAUSE_PUNT_OVERFLOW);
      if (kept_beats + beats_of(frames[i]) <= PUNT_QUEUE_BEATS) begin
        if (lost_with_room == 0)
          first_with_room = $sformatf("frame %0d of %0d bytes, %0d beats, with %0d beats kept before it", i,
                                      frames[i].data.size(), beats_of(frames[i]), kept_beats);
        lost_with_room++;
      end
    end

    $display("%s: case %s: %0d frames sent (%0d queue beats), %0d out (%0d beats), %0d expected at least (%0d beats), %0d lost as PUNT_OVERFLOW",
             env.test_name, name, frames.size(), sent_beats, kept, kept_beats, bound, bound_beats, lost);
    if (kept < bound)
      env.scoreboard.fail($sformatf("%s: %0d frames left the punt port, %0d expected at least in %0d of %0d queue beats",
                                    name, kept, bound, bound_beats, PUNT_QUEUE_BEATS));
    if (lost_with_room > 0)
      env.scoreboard.fail($sformatf("%s: frames lost with room in the queue: %0d, the first %s", name,
                                    lost_with_room, first_with_room));
    if (sent_beats >= PUNT_QUEUE_BEATS + EXCESS_BEATS && lost == 0)
      env.scoreboard.fail($sformatf("%s: %0d queue beats sent and the punt queue never overflowed", name,
                                    sent_beats));
    intend(CAUSE_RESERVED_LABEL, kept);
    intend(CAUSE_PUNT_OVERFLOW, lost);
    check_counters(name, 1);
    check_sticky(name);

    // Every lost frame is now in the model, so the end of the test compares exactly
    env.scoreboard.lossy = 0;
  endtask

  // TESTS

  task fill();
    cal_tb_frame frames[$];
    for (int i = 0; i < 27; i++) frames.push_back(punted(256, 0, FILL_LABEL));
    frames.push_back(punted(MAX_FRAME, 0, FILL_LABEL));
    stalled_case("27 x 256 bytes and 9,216 bytes", frames);
  endtask

  task sizes();
    int from_zero[$] = '{160, 192, 224, 256, 384, 512, 640, 1024, 4096, 9216};
    int lengths[$] = '{256, 256, 256, 224, 384, 512, 640, 1024};
    int segments[$] = '{1, 2, 3, 1, 2, 3, 3, 1};
    int behind[$] = '{192, 224, 288, 416, 1000};
    cal_tb_frame frames[$];

    foreach (from_zero[i]) begin
      frames.delete();
      add_size(frames, from_zero[i], 0);
      stalled_case($sformatf("%0d bytes from segment 0", from_zero[i]), frames);
    end
    foreach (lengths[i]) begin
      frames.delete();
      add_size(frames, lengths[i], segments[i]);
      stalled_case($sformatf("%0d bytes from segment %0d", lengths[i], segments[i]), frames);
    end
    foreach (behind[i]) begin
      frames.delete();
      add_size(frames, behind[i], -1);
      stalled_case($sformatf("%0d bytes behind each other", behind[i]), frames);
    end

    frames.delete();
    add_mix(frames, 256, 640, 0);
    stalled_case("256 and 640 bytes in turn from segment 0", frames);
    frames.delete();
    add_mix(frames, 192, 1024, -1);
    stalled_case("192 and 1,024 bytes in turn behind each other", frames);
    frames.delete();
    add_mix(frames, 4096, 224, -1);
    stalled_case("4,096 and 224 bytes in turn behind each other", frames);

    frames.delete();
    add_pairs(frames, 0, 2, 256);
    stalled_case("pairs from segments 0 and 2, 256 bytes second", frames, 1);
    frames.delete();
    add_pairs(frames, 0, 2, 384);
    stalled_case("pairs from segments 0 and 2, 384 bytes second", frames, 1);
    frames.delete();
    add_pairs(frames, 0, 3, 512);
    stalled_case("pairs from segments 0 and 3, 512 bytes second", frames, 1);
    frames.delete();
    add_pairs(frames, 1, 3, 224);
    stalled_case("pairs from segments 1 and 3, 224 bytes second", frames, 1);
    frames.delete();
    add_pairs(frames, 1, 3, 640);
    stalled_case("pairs from segments 1 and 3, 640 bytes second", frames, 1);
  endtask

  virtual task body();
    env.wait_sweep();
    check_queue_size();
    if (sweep) sizes();
    else fill();
  endtask
endclass

// REGISTER ACCESS
// Reset values in the first cycles after reset, read-only and unmapped addresses, byte strobes,
// write-one-to-clear flags, the CMD3 push, counter halves, STICKY and irq.
class cal_tb_exc_registers_test extends cal_tb_exc_test;
  bit [11:0] read_write[$];
  bit [31:0] field_mask[$];  // bits of each read-write register that hold a field
  bit [11:0] read_only[$];
  bit [11:0] unmapped[$];

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    quiet_bus();
    read_write = '{REG_ETYPE, REG_TAG_TYPES, REG_PIPE_TTL, REG_CMD0, REG_CMD1, REG_CMD2, REG_IRQ_ENABLE};
    field_mask = '{32'h0000_FFFF, 32'hFFFF_FFFF, 32'h0000_00FF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                   32'h0000_0001};
    read_only = '{REG_ID, REG_CONFIG, REG_CMD_STATUS, REG_OPEN_ID, REG_OPEN_STATUS, REG_LAST_ID,
                  REG_LAST_BOUNDARY, REG_LAST_STATE, REG_BASE, REG_SEQ_NEXT};
    for (int i = 0; i < COUNTERS; i++) begin
      read_only.push_back(12'(REG_COUNTER + 8 * i));
      read_only.push_back(12'(REG_COUNTER + 8 * i + 4));
    end
    unmapped = '{12'h008, 12'h00C, 12'h01C, 12'h038, 12'h03C, 12'h05C, 12'h068, 12'h0FC, 12'h180, 12'h184,
                 12'h200, 12'h7FC, 12'hFFC};
  endfunction

  task expect_read(bit [11:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    bit [1:0] resp;
    env.axi.read(address, value, resp);
    if (resp != RESP_OKAY || value != expected)
      env.scoreboard.fail($sformatf("%s: 0x%03h read 0x%08h response %0d, expected 0x%08h", what, address,
                                    value, resp, expected));
  endtask

  function bit parser_register(bit [11:0] address);
    return address == REG_ETYPE || address == REG_TAG_TYPES || address == REG_PIPE_TTL;
  endfunction

  // Sampled just after an edge, then back on the edge, because the AXI master drives its valid
  // through a clocking block and loses the drive when called between edges
  task expect_irq(bit expected, string what);
    wait_cycles(4);
    #2;
    if (env.ctl.irq !== expected) env.scoreboard.fail($sformatf("irq %b %s", env.ctl.irq, what));
    @(env.ctl.cb);
  endtask

  // A write whose address and data channels are raised apart, in either order
  task write_split(bit [11:0] address, bit [31:0] data, bit data_first, int gap, output bit [1:0] resp);
    virtual cal_tb_axi_if vif = env.axi.vif;
    bit address_sent;
    bit data_sent;
    bit address_done;
    bit data_done;
    int waited = 0;
    env.axi.lock.get();
    while (!(address_done && data_done)) begin
      if (!address_sent && (!data_first || waited >= gap)) begin
        vif.master_cb.awvalid <= 1'b1;
        vif.master_cb.awaddr <= address;
        address_sent = 1;
      end
      if (!data_sent && (data_first || waited >= gap)) begin
        vif.master_cb.wvalid <= 1'b1;
        vif.master_cb.wdata <= data;
        vif.master_cb.wstrb <= 4'hF;
        data_sent = 1;
      end
      @(vif.master_cb);
      if (address_sent && !address_done && vif.master_cb.awvalid && vif.master_cb.awready) begin
        address_done = 1;
        vif.master_cb.awvalid <= 1'b0;
      end
      if (data_sent && !data_done && vif.master_cb.wvalid && vif.master_cb.wready) begin
        data_done = 1;
        vif.master_cb.wvalid <= 1'b0;
      end
      if (++waited > env.axi.timeout) env.axi.hang($sformatf("split write of 0x%03h", address));
    end
    vif.master_cb.bready <= 1'b1;
    do @(vif.master_cb); while (!(vif.master_cb.bvalid && vif.master_cb.bready));
    resp = vif.master_cb.bresp;
    vif.master_cb.bready <= 1'b0;
    env.axi.lock.put();
  endtask

  // One dropped frame, so STICKY holds ILM_MISS
  task drop_one();
    env.driver.pending.push_back(miss_frame());
    settle();
  endtask

  virtual task body();
    bit [31:0] value;
    bit [31:0] previous[$];
    bit [31:0] written;
    bit [31:0] expected;
    bit [3:0] strobe;
    bit [1:0] resp;
    longint unsigned counter;

    // Reset values, while the clear sweep runs
    expect_read(REG_ID, ID_VALUE, "reset value");
    expect_read(REG_CONFIG, {8'd8, 8'd7, 8'd4, 8'($clog2(env.ilm_entries))}, "reset value");
    expect_read(REG_ETYPE, 32'h8847, "reset value");
    expect_read(REG_TAG_TYPES, 32'h88A8_8100, "reset value");
    expect_read(REG_PIPE_TTL, 255, "reset value");
    expect_read(REG_CMD0, 0, "reset value");
    expect_read(REG_CMD1, 0, "reset value");
    expect_read(REG_CMD2, 0, "reset value");
    expect_read(REG_CMD3, 0, "reset value");
    expect_read(REG_CMD_STATUS, 32'h0001_0000, "reset value, sweep running");
    foreach (read_only[i]) if (read_only[i] >= REG_OPEN_ID) expect_read(read_only[i], 0, "reset value");
    expect_read(REG_ERR_FLAGS, 0, "reset value");
    expect_read(REG_STICKY, 0, "reset value");
    expect_read(REG_IRQ_ENABLE, 0, "reset value");
    expect_irq(0, "after reset");
    env.wait_sweep();
    expect_read(REG_CMD_STATUS, 0, "after the sweep");

    // Read-only registers refuse writes and keep their value
    stage_directed();
    env.driver.pending.push_back(forward_frame());
    env.driver.pending.push_back(miss_frame());
    settle();
    foreach (read_only[i]) begin
      env.axi.read_ok(read_only[i], value);
      previous.push_back(value);
    end
    foreach (read_only[i]) begin
      env.axi.write(read_only[i], 32'hFFFF_FFFF, resp);
      if (resp != RESP_SLVERR)
        env.scoreboard.fail($sformatf("write to read-only 0x%03h answered %0d", read_only[i], resp));
      env.axi.write(read_only[i], 32'h0000_0000, resp, 4'h5);
      if (resp != RESP_SLVERR)
        env.scoreboard.fail($sformatf("strobed write to read-only 0x%03h answered %0d", read_only[i], resp));
    end
    foreach (read_only[i]) begin
      // The low half of a counter latches its high half, so read the pair in order
      if (read_only[i] >= REG_COUNTER && read_only[i][2] == 1) continue;
      if (read_only[i] >= REG_COUNTER) begin
        env.axi.read_counter((read_only[i] - REG_COUNTER) / 8, counter);
        value = counter[31:0];
        if (counter[63:32] != previous[i + 1])
          env.scoreboard.fail($sformatf("counter high half at 0x%03h changed to 0x%08h", read_only[i] + 4,
                                        counter[63:32]));
      end else begin
        env.axi.read_ok(read_only[i], value);
      end
      if (value != previous[i])
        env.scoreboard.fail($sformatf("read-only 0x%03h changed from 0x%08h to 0x%08h by a write", read_only[i],
                                      previous[i], value));
    end

    // Unmapped addresses answer SLVERR and change nothing
    previous.delete();
    foreach (read_write[i]) begin
      env.axi.read_ok(read_write[i], value);
      previous.push_back(value);
    end
    foreach (unmapped[i]) begin
      env.axi.read(unmapped[i], value, resp);
      if (resp != RESP_SLVERR || value != 0)
        env.scoreboard.fail($sformatf("read of unmapped 0x%03h answered %0d with 0x%08h", unmapped[i], resp, value));
      env.axi.write(unmapped[i], 32'hFFFF_FFFF, resp);
      if (resp != RESP_SLVERR) env.scoreboard.fail($sformatf("write to unmapped 0x%03h answered %0d", unmapped[i], resp));
    end
    foreach (read_write[i]) expect_read(read_write[i], previous[i], "after writes to unmapped addresses");
    expect_read(REG_ERR_FLAGS, 0, "after writes to unmapped addresses");
    expect_read(REG_CMD_STATUS, 0, "after writes to unmapped addresses");

    // Read-write registers, whole and by byte strobes. CMD3 is left out because its write pushes.
    foreach (read_write[i]) begin
      if (parser_register(read_write[i])) continue;
      expected = previous[i];
      for (int round = 0; round < 6; round++) begin
        written = $urandom;
        strobe = round == 0 ? 4'hF : 4'($urandom_range(15, 1));
        env.axi.write(read_write[i], written, resp, strobe);
        if (resp != RESP_OKAY)
          env.scoreboard.fail($sformatf("write to 0x%03h answered %0d", read_write[i], resp));
        for (int b = 0; b < 4; b++) if (strobe[b]) expected[8*b+:8] = written[8*b+:8];
        expected &= field_mask[i];
        expect_read(read_write[i], expected, $sformatf("after a write with strobes %b", strobe));
      end
    end
    env.axi.write_ok(REG_IRQ_ENABLE, 0);

    // Parser registers by strobes, the model following, restored at the end
    foreach (read_write[i]) begin
      if (!parser_register(read_write[i])) continue;
      expected = previous[i];
      for (int round = 0; round < 4; round++) begin
        written = $urandom;
        strobe = 4'($urandom_range(15, 1));
        env.axi.write(read_write[i], written, resp, strobe);
        if (resp != RESP_OKAY)
          env.scoreboard.fail($sformatf("write to 0x%03h answered %0d", read_write[i], resp));
        for (int b = 0; b < 4; b++) if (strobe[b]) expected[8*b+:8] = written[8*b+:8];
        expected &= field_mask[i];
        expect_read(read_write[i], expected, $sformatf("after a write with strobes %b", strobe));
      end
      env.axi.write_ok(read_write[i], previous[i]);
    end
    expect_read(REG_ETYPE, 32'h8847, "restored");
    expect_read(REG_TAG_TYPES, 32'h88A8_8100, "restored");
    expect_read(REG_PIPE_TTL, 255, "restored");

    // CMD3 pushes: an unknown opcode is dropped and flagged, ERR_FLAGS clears by writing ones
    env.axi.write_ok(REG_CMD0, 32'h1234_5678);
    env.axi.write_ok(REG_CMD1, 32'h9ABC_DEF0);
    env.axi.write_ok(REG_CMD2, 32'h0F0F_0F0F);
    env.axi.write(REG_CMD3, 32'hF000_00AA, resp);
    void'(cal_ref_push(32'h1234_5678, 32'h9ABC_DEF0, 32'h0F0F_0F0F, 32'hF000_00AA, 0));
    if (resp != RESP_OKAY) env.scoreboard.fail($sformatf("CMD3 push answered %0d", resp));
    expect_read(REG_CMD3, 32'hF000_00AA, "after the push");
    expect_read(REG_CMD0, 32'h1234_5678, "after the push");
    wait_cycles(64);
    expect_read(REG_ERR_FLAGS, ERR_BAD_OPCODE, "after an unknown opcode");
    env.axi.write_ok(REG_ERR_FLAGS, 32'h0000_0000);
    expect_read(REG_ERR_FLAGS, ERR_BAD_OPCODE, "after writing zeros");
    env.axi.write_ok(REG_ERR_FLAGS, ~ERR_BAD_OPCODE);
    expect_read(REG_ERR_FLAGS, ERR_BAD_OPCODE, "after writing ones elsewhere");
    env.axi.write_ok(REG_ERR_FLAGS, ERR_BAD_OPCODE);
    cal_ref_err_clear(ERR_BAD_OPCODE);
    expect_read(REG_ERR_FLAGS, 0, "after writing one to the flag");
    env.commands.check_status();

    // A COMMIT through the registers publishes an empty transaction
    env.axi.write_ok(REG_CMD0, 0);
    env.axi.write_ok(REG_CMD1, 0);
    env.axi.write_ok(REG_CMD2, 0);
    begin
      int result;
      env.commands.commit(result);
    end
    env.commands.check_status();

    // Opcode 0 is a no-operation, dropped without a flag
    env.axi.write_ok(REG_CMD0, 0);
    env.axi.write_ok(REG_CMD1, 0);
    env.axi.write_ok(REG_CMD2, 0);
    env.axi.write(REG_CMD3, 32'h0000_0000, resp);
    void'(cal_ref_push(0, 0, 0, 0, 0));
    wait_cycles(64);
    expect_read(REG_ERR_FLAGS, 0, "after opcode 0");
    env.commands.check_status();

    // A write-one-to-clear byte without its strobe clears nothing
    env.axi.write(REG_CMD3, 32'hF000_0000, resp);
    void'(cal_ref_push(0, 0, 0, 32'hF000_0000, 0));
    wait_cycles(64);
    expect_read(REG_ERR_FLAGS, ERR_BAD_OPCODE, "after an unknown opcode");
    env.axi.write(REG_ERR_FLAGS, 32'hFFFF_FFFF, resp, 4'b1110);
    expect_read(REG_ERR_FLAGS, ERR_BAD_OPCODE, "after a write without the strobe of its byte");
    env.axi.write(REG_ERR_FLAGS, ERR_BAD_OPCODE, resp, 4'b0001);
    cal_ref_err_clear(ERR_BAD_OPCODE);
    expect_read(REG_ERR_FLAGS, 0, "after a strobed clear");
    drop_one();
    expect_read(REG_STICKY, 32'h8000_0000 | CAUSE_ILM_MISS, "after a miss");
    env.axi.write(REG_STICKY, 32'hFFFF_FFFF, resp, 4'b0111);
    expect_read(REG_STICKY, 32'h8000_0000 | CAUSE_ILM_MISS, "after a write without the strobe of bit 31");

    // Address bits 1:0 and the protection fields are ignored
    for (int i = 0; i < 8; i++) begin
      env.axi.vif.master_cb.awprot <= 3'($urandom);
      env.axi.vif.master_cb.arprot <= 3'($urandom);
      written = 32'($urandom_range(255));
      env.axi.write(12'(REG_PIPE_TTL + (i % 4)), written, resp);
      if (resp != RESP_OKAY) env.scoreboard.fail($sformatf("write to 0x%03h answered %0d", REG_PIPE_TTL + i % 4, resp));
      expect_read(12'(REG_PIPE_TTL + (3 - i % 4)), written, "with address bits 1:0 set");
      expect_read(12'(REG_ID + (i % 4)), ID_VALUE, "with address bits 1:0 set");
    end
    env.axi.vif.master_cb.awprot <= 3'b000;
    env.axi.vif.master_cb.arprot <= 3'b000;
    env.axi.write_ok(REG_PIPE_TTL, 255);

    // Write address and data apart, in either order
    for (int i = 0; i < 8; i++) begin
      written = $urandom;
      write_split(REG_CMD1, written, i % 2, $urandom_range(6), resp);
      if (resp != RESP_OKAY) env.scoreboard.fail($sformatf("split write answered %0d", resp));
      expect_read(REG_CMD1, written, $sformatf("after a write with %s first", i % 2 ? "data" : "address"));
    end
    env.axi.write_ok(REG_CMD1, 0);

    // STICKY and irq
    clear_sticky();
    expect_read(REG_STICKY, 0, "cleared");
    env.axi.write_ok(REG_IRQ_ENABLE, 1);
    expect_irq(0, "enabled with STICKY clear");
    drop_one();
    expect_read(REG_STICKY, 32'h8000_0000 | CAUSE_ILM_MISS, "after a miss");
    expect_irq(1, "enabled with STICKY valid");
    env.axi.write_ok(REG_STICKY, 32'h0000_000F);
    expect_read(REG_STICKY, 32'h8000_0000 | CAUSE_ILM_MISS, "after writing its cause bits");
    env.axi.write_ok(REG_IRQ_ENABLE, 0);
    expect_irq(0, "disabled with STICKY valid");
    env.driver.pending.push_back(punt_frame());
    settle();
    expect_read(REG_STICKY, 32'h8000_0000 | CAUSE_ILM_MISS, "keeps the first cause");
    env.axi.write_ok(REG_IRQ_ENABLE, 1);
    expect_irq(1, "enabled again");
    clear_sticky();
    expect_irq(0, "after STICKY cleared");
    expect_read(REG_STICKY, 0, "cleared");
    env.driver.pending.push_back(punt_frame());
    settle();
    expect_read(REG_STICKY, 32'h8000_0000 | CAUSE_TTL_EXPIRED, "first cause after the clear");
    expect_irq(1, "on the next cause");
    env.axi.write_ok(REG_IRQ_ENABLE, 0);
    expect_irq(0, "disabled");

    // Counter halves: a high read returns what the last low read latched
    begin_case("counter halves");
    for (int i = 0; i < 6; i++) add(forward_frame(), COUNT_FORWARD);
    end_case();
    env.axi.read_ok(REG_COUNTER + 8 * COUNT_FORWARD, value);
    for (int i = 0; i < COUNTERS; i++) begin
      env.axi.read_ok(12'(REG_COUNTER + 8 * i + 4), value);
      if (value != cal_ref_counter_hi(COUNT_FORWARD))
        env.scoreboard.fail($sformatf("COUNTER_HI(%0d) 0x%08h after the low read of counter %0d", i, value,
                                      COUNT_FORWARD));
    end
    expect_read(REG_SEQ_NEXT, env.scoreboard.next_seq, "after the frames");
  endtask
endclass

// PARSER REGISTERS IN USE
// ETYPE and TAG_TYPES are changed between bursts of frames, which the parser must follow; PIPE_TTL
// sets the TTL of pushed labels in pipe mode.
class cal_tb_exc_parse_config_test extends cal_tb_exc_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    quiet_bus();
  endfunction

  task configure_parser(int unsigned etype, int unsigned tag0, int unsigned tag1, int unsigned pipe_ttl);
    settle();
    env.axi.write_ok(REG_ETYPE, etype);
    env.axi.write_ok(REG_TAG_TYPES, {tag1[15:0], tag0[15:0]});
    env.axi.write_ok(REG_PIPE_TTL, pipe_ttl);
    env.etype = etype;
    env.tag_types = {tag1[15:0], tag0[15:0]};
    env.pipe_ttl = pipe_ttl;
    cal_ref_config(etype, tag0, tag1, pipe_ttl);
    wait_cycles(16);
  endtask

  // Frames with every mix of the given tag types and the given EtherType
  task burst(string name, int unsigned types[$], int unsigned etype, int counter);
    int unsigned tags[$];
    bit [31:0] words[$];
    begin_case(name);
    for (int i = 0; i < 24; i++) begin
      tags.delete();
      for (int t = 0; t < i % 3; t++) tags.push_back(types[$urandom_range(types.size() - 1)]);
      words.delete();
      words.push_back(label_word(base + (i % 2 == 0 ? LABEL_PUSH : LABEL_SWAP), $urandom_range(255, 2), 0));
      words.push_back(label_word($urandom_range(32'hFFFFF, 16), $urandom_range(255), 1));
        add(craft($urandom_range(200, 64), tags, etype, words), counter);
    end
    end_case();
  endtask

  virtual task body();
    int unsigned three_tags[$];
    bit [31:0] words[$];
    env.wait_sweep();
    stage_directed();

    burst("reset types", '{32'h8100, 32'h88A8}, 32'h8847, COUNT_FORWARD);
    configure_parser(32'h8848, 32'h9100, 32'h8100, 37);
    burst("new types", '{32'h9100, 32'h8100}, 32'h8848, COUNT_FORWARD);
    burst("old EtherType", '{32'h9100}, 32'h8847, CAUSE_NOT_MPLS);
    begin_case("old tag type");
    words = '{label_word(base + LABEL_SWAP, 64, 1)};
    for (int i = 0; i < 6; i++) add(craft(90, '{32'h88A8}, 32'h8848, words), CAUSE_NOT_MPLS);
    end_case();
    begin_case("three new tags");
    three_tags = '{32'h9100, 32'h8100, 32'h9100};
    for (int i = 0; i < 4; i++) add(craft(90, three_tags, 32'h8848, words), CAUSE_TAG_DEPTH);
    end_case();

    configure_parser(32'h8847, 32'h8100, 32'h88A8, 1);
    burst("pipe TTL of 1", '{32'h8100, 32'h88A8}, 32'h8847, COUNT_FORWARD);
    configure_parser(32'h8847, 32'h8100, 32'h88A8, 255);
    burst("types restored", '{32'h8100, 32'h88A8}, 32'h8847, COUNT_FORWARD);
  endtask
endclass

// COMMAND FIFO FULL
// Commands wait in the FIFO during the clear sweep, so sixteen pushes fill it. The seventeenth is
// refused and sets ERR_PUSH_FULL; every later push is refused until the flag is cleared, and the
// transaction open after the FIFO's last command is poisoned, so its COMMIT aborts. Once with a
// COMMIT last in the FIFO and once with sixteen STAGEs.
class cal_tb_exc_push_full_test extends cal_tb_exc_test;
  bit [31:0] words[4];
  bit [31:0] accepted_word3;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    quiet_bus();
  endfunction

  // A push by the CMD3 write alone, CMD0 to CMD2 holding what was written last
  task push_fast(bit [31:0] word3, output bit [1:0] resp);
    int result;
    words[3] = word3;
    env.axi.write(REG_CMD3, word3, resp);
    if (resp == RESP_OKAY) accepted_word3 = word3;
    result = cal_ref_push(words[0], words[1], words[2], words[3],
                          resp == RESP_SLVERR && (cal_ref_err_flags() & ERR_PUSH_FULL) == 0);
    if ((resp == RESP_SLVERR) != ((result & REF_PUSH_SLVERR) != 0))
      env.scoreboard.fail($sformatf("push answered %0d, model expects %s", resp,
                                    (result & REF_PUSH_SLVERR) != 0 ? "SLVERR" : "OKAY"));
  endtask

  // Every STAGE but its label is the same, so only CMD0 and CMD3 are written
  task stage_fast(int unsigned label, output bit [1:0] resp);
    cal_tb_entry entry = new();
    bit [127:0] command;
    entry.label = label;
    entry.op = OP_SWAP;
    entry.swap_label = 32'h4_0077;
    entry.nh = 16'h01A3;
    command = entry.command();
    words[0] = command[31:0];
    env.axi.write_ok(REG_CMD0, words[0]);
    if (command[63:32] != words[1] || command[95:64] != words[2]) begin
      words[1] = command[63:32];
      words[2] = command[95:64];
      env.axi.write_ok(REG_CMD1, words[1]);
      env.axi.write_ok(REG_CMD2, words[2]);
    end
    push_fast(command[127:96], resp);
  endtask

  task wait_fifo_empty();
    bit [31:0] status;
    int waited = 0;
    forever begin
      env.axi.read_ok(REG_CMD_STATUS, status);
      if (status[4:0] == 0 && !status[16]) return;
      wait_cycles(8);
      if ((waited += 12) > env.ilm_entries / 8 + 4000) begin
        env.scoreboard.fail("command FIFO does not drain");
        return;
      end
    end
  endtask

  task fill(bit commit_last, int unsigned labels[$]);
    bit [31:0] status;
    bit [1:0] resp;
    words = '{default: 0};
    env.axi.read_ok(REG_CMD_STATUS, status);
    if (!status[16]) env.scoreboard.fail("clear sweep over before the FIFO could be filled");
    foreach (labels[i]) begin
      stage_fast(labels[i], resp);
      if (resp != RESP_OKAY) env.scoreboard.fail($sformatf("push %0d answered %0d", i, resp));
    end
    if (commit_last) push_fast(32'(OPCODE_COMMIT) << 28, resp);
    env.axi.read_ok(REG_CMD_STATUS, status);
    if (status[4:0] != COMMAND_FIFO_DEPTH || !status[8] || !status[16])
      env.scoreboard.fail($sformatf("CMD_STATUS 0x%08h with sixteen commands waiting for the sweep", status));

    // Refused while full, and after the FIFO drained until the flag is cleared. A refused write leaves
    // CMD3 as it was.
    push_fast(commit_last ? 32'(OPCODE_ABORT) << 28 : 32'(OPCODE_COMMIT) << 28, resp);
    if (resp != RESP_SLVERR) env.scoreboard.fail("push into a full FIFO accepted");
    env.axi.read_ok(REG_CMD3, status);
    if (status != accepted_word3) env.scoreboard.fail($sformatf("CMD3 0x%08h after the refused push", status));
    env.axi.read_ok(REG_CMD_STATUS, status);
    if (!status[16]) env.scoreboard.fail("clear sweep over before the refused push, the case was not reached");
    expect_flags(ERR_PUSH_FULL, "after the refused push");
    push_fast(32'(OPCODE_ABORT) << 28, resp);
    wait_fifo_empty();
    stage_fast(labels[0] + 1, resp);
    if (resp != RESP_SLVERR) env.scoreboard.fail("push accepted with ERR_PUSH_FULL set");
    env.axi.read_ok(REG_CMD3, status);
    if (status != accepted_word3) env.scoreboard.fail($sformatf("CMD3 0x%08h after a push refused by the flag", status));

    // The model learns the boundary of the COMMIT that was in the FIFO
    if (commit_last) begin
      env.axi.read_ok(REG_LAST_BOUNDARY, status);
      if (cal_ref_boundary(cal_ref_last_id(), status) != 0)
        env.scoreboard.fail($sformatf("model refuses boundary %0d", status));
      env.scoreboard.boundary_updates++;
    end
    env.commands.check_status();
    env.commands.clear_errors(ERR_PUSH_FULL);
  endtask

  task expect_flags(int unsigned flags, string what);
    bit [31:0] value;
    env.axi.read_ok(REG_ERR_FLAGS, value);
    if (value != flags) env.scoreboard.fail($sformatf("ERR_FLAGS 0x%02h %s, expected 0x%02h", value, what, flags));
  endtask

  // Frames to the labels: forwarded when visible, dropped as misses when not
  task look_up(string name, int unsigned labels[$], bit visible);
    begin_case(name);
    foreach (labels[i])
      add(mpls($urandom_range(200, 64), labels[i], 64, 0, 1), visible ? COUNT_FORWARD : CAUSE_ILM_MISS);
    end_case();
  endtask

  virtual task body();
    int unsigned labels[$];
    int unsigned second[$];
    int result;
    bit [31:0] value;
    for (int i = 0; i < 15; i++) labels.push_back(500 + 3 * i);

    // A COMMIT last: the first transaction commits, the empty one after it is poisoned
    fill(1, labels);
    env.axi.read_ok(REG_OPEN_STATUS, value);
    if (!value[16]) env.scoreboard.fail($sformatf("OPEN_STATUS 0x%08h, the transaction after the COMMIT is not poisoned", value));
    env.commands.stage(env.random_entry(700, '{OP_SWAP}, 16'hC100), result);
    if ((result & ERR_ALL) != ERR_REFUSED_POISONED)
      env.scoreboard.fail("model does not refuse a STAGE into the poisoned transaction");
    env.commands.commit(result);
    if ((result & REF_PUSH_ABORTS) == 0) env.scoreboard.fail("model commits the poisoned transaction");
    env.commands.check_status();
    env.commands.clear_errors(ERR_ALL);
    look_up("first transaction committed", labels, 1);
    look_up("poisoned transaction aborted", '{700}, 0);

    // Sixteen STAGEs: their own transaction is poisoned after them
    env.reset(8);
    for (int i = 0; i < 16; i++) second.push_back(600 + 5 * i);
    fill(0, second);
    env.axi.read_ok(REG_OPEN_STATUS, value);
    if (value != (32'd16 | 32'h1_0000))
      env.scoreboard.fail($sformatf("OPEN_STATUS 0x%08h after sixteen STAGEs and a refused push", value));
    env.commands.commit(result);
    env.commands.check_status();
    look_up("STAGEs before the refused push aborted", second, 0);

    // A clean transaction after it
    env.commands.clear_errors(ERR_ALL);
    env.stage_and_commit(second, swap_ops, 3);
    look_up("clean transaction after the abort", second, 1);
  endtask
endclass

// RESET IN MID-TRAFFIC
// Reset arrives with a frame on the input and frames held on both outputs. In the first cycle after
// it an AXI access and an input beat are made: a frame start, or the rest of the cut frame, which is
// one contract event. Counters are checked against the model after each round.
class cal_tb_exc_reset_test extends cal_tb_exc_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 600;
    env.generator.reserved_percent = 10;
    env.generator.ttl_percent = 10;
    env.generator.max_len = 2000;
    env.generator.jumbo_percent = 5;
    env.main_ready.ready_percent = 40;
    env.punt_ready.ready_percent = 30;
  endfunction

  // Wait for a frame open on the input and on both outputs, or give up after a while
  task wait_busy_everywhere(output bit found);
    found = 0;
    for (int waited = 0; waited < 4000; waited++) begin
      @(env.ctl.cb);
      if (env.driver.current != null && env.main_monitor.open != null && env.punt_monitor.open != null) begin
        found = 1;
        return;
      end
    end
  endtask

  virtual task body();
    bit [31:0] value;
    bit [1:0] resp;
    bit found;
    bit tail;
    bit cut_input;
    int reset_cycles;
    longint unsigned cut_main;
    longint unsigned cut_punt;
    longint access_cycle;
    cal_tb_frame first;
    int rounds_busy;
    for (int round = 0; round < 6; round++) begin
      tail = round % 2 == 0;
      env.build_pool(48, all_ops);
      env.send(frames);
      wait_cycles($urandom_range(600, 200));
      wait_busy_everywhere(found);
      rounds_busy += found;

      // A frame ready to start in the first beat after reset, which fills every segment
      first = env.generator.make(KIND_FORWARD, $urandom_range(300, 64));
      env.driver.pending.push_front(first);
      env.driver.rate_gbps = 0.0;
      cut_main = env.main_monitor.cut_by_reset;
      cut_punt = env.punt_monitor.cut_by_reset;
      env.frames_to_send = 0;
      cut_input = env.driver.current != null;
      reset_cycles = $urandom_range(12, 2);
      env.reset(reset_cycles, tail);

      // First cycle after reset
      access_cycle = env.cycle;
      case (round % 3)
        0: env.axi.read(REG_ID, value, resp);
        1: begin
          env.axi.write(REG_IRQ_ENABLE, 1, resp);
          env.axi.read(REG_IRQ_ENABLE, value, resp);
          if (value != 1) env.scoreboard.fail($sformatf("IRQ_ENABLE 0x%08h after the write in the first cycle", value));
          env.axi.write_ok(REG_IRQ_ENABLE, 0);
        end
        default: env.axi.read(REG_SEQ_NEXT, value, resp);
      endcase
      if (resp != RESP_OKAY) env.scoreboard.fail($sformatf("round %0d: first access after reset answered %0d", round, resp));
      if (round % 3 == 0 && value != ID_VALUE) env.scoreboard.fail($sformatf("ID read 0x%08h after reset", value));
      if (access_cycle + 1 != env.reset_release)
        env.scoreboard.fail($sformatf("access issued in cycle %0d, reset released in %0d", access_cycle, env.reset_release));
      if (!tail && first.start_cycle + 1 != env.reset_release)
        env.scoreboard.fail($sformatf("first frame started in cycle %0d, reset released in %0d", first.start_cycle,
                                      env.reset_release));
      wait_cycles(20);
      env.driver.rate_gbps = 400.0;
      $display("%s: round %0d, %0d cycles of reset at %0d %s the tail, outputs cut: main %0d punt %0d, input frame cut %0d",
               env.test_name, round, reset_cycles - 1, env.reset_release - reset_cycles, tail ? "with" : "without",
               env.main_monitor.cut_by_reset - cut_main,
               env.punt_monitor.cut_by_reset - cut_punt, cut_input);

      // Everything since the reset against the model, a tail being one contract event
      settle();
      foreach (device_before[i]) begin
        device_before[i] = 0;
        model_before[i] = 0;
      end
      foreach (intended[i]) intended[i] = 0;
      check_counters($sformatf("round %0d", round), 0);
      if (cal_ref_counter_lo(COUNT_CONTRACT_EVENT) != 32'(tail && cut_input))
        env.scoreboard.fail($sformatf("round %0d: model counts %0d contract events, tail %0d of a cut frame %0d",
                                      round, cal_ref_counter_lo(COUNT_CONTRACT_EVENT), tail, cut_input));
    end
    if (rounds_busy == 0) env.scoreboard.fail("reset never met frames open on the input and both outputs");
  endtask
endclass

function automatic cal_tb_test cal_tb_create_exc_test(string name, cal_tb_env env);
  cal_tb_exc_attribution_test attribution;
  cal_tb_exc_sticky_order_test sticky_order;
  cal_tb_exc_contract_test contract;
  cal_tb_exc_mac_error_test mac_error;
  cal_tb_exc_punt_overflow_test punt_overflow;
  cal_tb_exc_punt_stall_test punt_stall;
  cal_tb_exc_punt_capacity_test punt_capacity;
  cal_tb_exc_registers_test registers;
  cal_tb_exc_parse_config_test parse_config;
  cal_tb_exc_push_full_test push_full;
  cal_tb_exc_reset_test reset;
  case (name)
    "exc_attribution": begin attribution = new(env); return attribution; end
    "exc_sticky_order": begin sticky_order = new(env); return sticky_order; end
    "exc_contract": begin contract = new(env); return contract; end
    "exc_mac_error": begin mac_error = new(env); return mac_error; end
    "exc_punt_overflow": begin punt_overflow = new(env); return punt_overflow; end
    "exc_punt_stall": begin punt_stall = new(env); return punt_stall; end
    "exc_punt_fill": begin punt_capacity = new(env, 0); return punt_capacity; end
    "exc_punt_sizes": begin punt_capacity = new(env, 1); return punt_capacity; end
    "exc_registers": begin registers = new(env); return registers; end
    "exc_parse_config": begin parse_config = new(env); return parse_config; end
    "exc_push_full": begin push_full = new(env); return push_full; end
    "exc_reset": begin reset = new(env); return reset; end
    default: return null;
  endcase
endfunction
