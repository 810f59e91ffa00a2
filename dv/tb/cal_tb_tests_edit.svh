// EDITING TESTS

class cal_tb_edit_test extends cal_tb_test;
  localparam int LATENCY_TARGET = 32;
  localparam real LINE_GBPS = 400.0;
  localparam int LINE_OVERHEAD = 20;  // preamble and gap counted per frame by the throughput target
  localparam int MAC_COUNT = 4;
  localparam real MAC_GBPS = 100.0;
  localparam string TARGET_SIZES = "64,65,66,89,90,97,121,128,153,256,257,383,512,1024,1518,2001,4096,9216";

  cal_tb_entry entries[int unsigned];     // committed content by label
  int unsigned labels_by_op[int][$];
  int cover_hits[string];
  int push_two_ops[$] = '{OP_SWAP_PUSH2};
  int settle_limit = 40000;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  // TABLE
  // Operations and modes go round in turn, so the table holds every combination.
  task build_table(int count, int ops[$]);
    bit used[int unsigned];
    int unsigned label;
    int staged = 0;
    int result;
    for (int i = 0; i < count; i++) begin
      cal_tb_entry entry;
      do label = env.generator.base + $urandom_range(env.ilm_entries - 1);
      while (label < 16 || used.exists(label) || entries.exists(label));
      used[label] = 1;
      entry = env.random_entry(label, ops, 32'hE000 + i);
      entry.op = ops[i % ops.size()];
      entry.ttl_pipe = (i / ops.size()) % 2;
      entry.tc_set = (i / (2 * ops.size())) % 2;
      if (staged == TRANSACTION_LIMIT) begin
        env.commands.commit(result);
        staged = 0;
      end
      env.commands.stage(entry, result);
      staged++;
      entries[label] = entry;
      labels_by_op[entry.op].push_back(label);
      env.generator.pool.push_back(label);
    end
    env.commands.commit(result);
  endtask

  function int unsigned label_with(int op);
    return labels_by_op[op][$urandom_range(labels_by_op[op].size() - 1)];
  endfunction

  function int unsigned any_label();
    return env.generator.pool[$urandom_range(env.generator.pool.size() - 1)];
  endfunction

  task set_pipe_ttl(int unsigned value);
    env.axi.write_ok(REG_PIPE_TTL, value);
    env.pipe_ttl = value;
    cal_ref_config(env.etype, env.tag_types[15:0], env.tag_types[31:16], value);
  endtask

  // FRAMES

  function int other_nibble();
    int nibble;
    do nibble = $urandom_range(15);
    while (nibble == 4 || nibble == 6);
    return nibble;
  endfunction

  // A frame with the given tags and labels whose top label and payload nibble are set
  function cal_tb_frame frame_of(int len, int tags, int labels, int unsigned label, int nibble = -1);
    cal_tb_frame frame;
    int top = 14 + 4 * tags;
    byte unsigned low;
    env.generator.force_tags = tags;
    env.generator.force_labels = labels;
    frame = env.generator.make(KIND_FORWARD, len);
    env.generator.force_tags = -1;
    env.generator.force_labels = -1;
    low = frame.data[top+2];
    frame.data[top] = label[19:12];
    frame.data[top+1] = label[11:4];
    frame.data[top+2] = {label[3:0], low[3:0]};
    if (nibble >= 0) begin
      low = frame.data[top+4*labels];
      frame.data[top+4*labels] = {nibble[3:0], low[3:0]};
    end
    if ($urandom_range(99) < 5) frame.data[top+3] = 8'd2;
    tally(frame, tags, labels, label);
    return frame;
  endfunction

  // A frame the parser rejects, three tags or five labels
  function cal_tb_frame rejected_frame(frame_kind_e kind, int len);
    cal_tb_frame frame = env.generator.make(kind, len);
    hit(kind.name());
    return frame;
  endfunction

  function cal_tb_frame random_frame(int len, int unsigned label);
    int tags = $urandom_range(2);
    int labels = $urandom_range(99) < 40 ? 1 : $urandom_range(4, 2);
    int roll = $urandom_range(99);
    return frame_of(len, tags, labels, label, roll < 40 ? 4 : roll < 80 ? 6 : other_nibble());
  endfunction

  // COVER POINTS
  // Operation, bottom-of-stack case, TTL mode and TC mode of each frame built

  function string op_case(cal_tb_entry entry, cal_tb_frame frame, int tags, int labels);
    int nibble = frame.data[14+4*tags+4*labels] >> 4;
    case (entry.op)
      OP_SWAP: return "SWAP";
      OP_SWAP_PUSH1: return "SWAP_PUSH1";
      OP_SWAP_PUSH2: return "SWAP_PUSH2";
      OP_POP: begin
        if (labels > 1) return "POP";
        if (nibble == 4) return "POP_BOTTOM_IPV4";
        if (nibble == 6) return "POP_BOTTOM_IPV6";
        return "POP_BOTTOM_OTHER";
      end
      default: return "INVALID";
    endcase
  endfunction

  // Mode names are picked by if, because a conditional of string literals of different lengths can
  // come out padded in Verilator.
  function void tally(cal_tb_frame frame, int tags, int labels, int unsigned label);
    cal_tb_entry entry;
    string ttl_mode = "uniform";
    string tc_mode = "copy";
    if (!entries.exists(label)) return;
    entry = entries[label];
    if (entry.ttl_pipe) ttl_mode = "pipe";
    if (entry.tc_set) tc_mode = "set";
    hit({op_case(entry, frame, tags, labels), "/", ttl_mode, "/", tc_mode});
  endfunction

  function void check_cover(string names[$]);
    string line = "";
    foreach (names[i]) begin
      int hits = cover_hits.exists(names[i]) ? cover_hits[names[i]] : 0;
      line = {line, $sformatf(" %s=%0d", names[i], hits)};
      if (hits == 0) env.scoreboard.fail($sformatf("cover point %s never hit", names[i]));
    end
    $display("%s: cover%s", env.test_name, line);
  endfunction

  function void edit_cover_names(ref string names[$]);
    string ops[$] = '{"SWAP", "SWAP_PUSH1", "SWAP_PUSH2", "POP", "POP_BOTTOM_IPV4", "POP_BOTTOM_IPV6",
                      "POP_BOTTOM_OTHER"};
    string modes[$] = '{"uniform/copy", "uniform/set", "pipe/copy", "pipe/set"};
    foreach (ops[i]) foreach (modes[j]) names.push_back({ops[i], "/", modes[j]});
  endfunction

  function void hit(string name);
    if (cover_hits.exists(name)) cover_hits[name]++;
    else cover_hits[name] = 1;
  endfunction

  // TRAFFIC

  task feed(cal_tb_frame frame, int depth = 8);
    while (env.driver.pending.size() >= depth) @(env.ctl.cb);
    env.driver.pending.push_back(frame);
  endtask

  // Wait until every frame sent has left or was dropped. Where loss is allowed, a frame still missing
  // when the outputs fall quiet was lost.
  task settle();
    int waited = 0;
    if (env.scoreboard.lossy) begin
      env.drain();
      return;
    end
    while ((env.driver.busy() || !env.scoreboard.idle()) && waited < settle_limit) begin
      @(env.ctl.cb);
      waited++;
    end
    repeat (8) @(env.ctl.cb);
    if (waited >= settle_limit)
      env.scoreboard.fail($sformatf("%0d frames still outstanding after %0d cycles", env.scoreboard.pending(),
                                    settle_limit));
  endtask

  // MEASUREMENT
  // Latency counts clock edges from the one that takes the input start segment to the one that
  // transfers the output start segment. The driver sets the segment one cycle before it is taken.

  function int latency_of(cal_tb_frame frame);
    return int'(frame.out_cycle - frame.start_cycle) - 1;
  endfunction

  function int delivered(cal_tb_frame frames[$]);
    int count = 0;
    foreach (frames[i]) if (frames[i].out_cycle != 0) count++;
    return count;
  endfunction

  function int sent(cal_tb_frame frames[$]);
    int count = 0;
    foreach (frames[i]) if (frames[i].admitted) count++;
    return count;
  endfunction

  function void read_sizes(string name, string fallback, ref int sizes[$]);
    string text;
    int start = 0;
    if (!$value$plusargs({name, "=%s"}, text)) text = fallback;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == ",") begin
        if (i > start) sizes.push_back(text.substr(start, i - 1).atoi());
        start = i + 1;
      end
    end
    foreach (sizes[i])
      if (sizes[i] < 64 || sizes[i] > MAX_FRAME)
        env.scoreboard.fail($sformatf("frame size %0d out of range", sizes[i]));
  endfunction

  // Cycles of one frame at the line rate
  function real line_period(int size);
    return real'(size + LINE_OVERHEAD) * 8.0 / (LINE_GBPS * CLOCK_NS);
  endfunction

  // Device counters against the model's, exactly, with the scoreboard's count of lost frames
  task check_counters_exact();
    longint unsigned device;
    longint model;
    for (int i = 0; i < COUNTERS; i++) begin
      env.axi.read_counter(i, device);
      model = longint'({cal_ref_counter_hi(i), cal_ref_counter_lo(i)}) + env.scoreboard.adjust[i];
      if (device != model)
        env.scoreboard.fail($sformatf("counter %0d is %0d, expected %0d", i, device, model));
    end
  endtask
endclass

// EVERY OPERATION AND MODE
// The table holds every operation with every TTL and TC mode. Frames of random size carry one to
// four labels and an IPv4, IPv6 or other payload nibble, at 400 Gb/s and in short bursts at the full
// bus rate, two starts a beat. PIPE_TTL is changed from its reset value twice while the bus is idle.
// One frame in a hundred carries a MAC error.
class cal_tb_edit_mix_test extends cal_tb_edit_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 1600;
    env.generator.mac_error_percent = 1;
  endfunction

  function int pick_len();
    int roll = $urandom_range(99);
    if (roll < 45) return $urandom_range(128, 33);
    if (roll < 75) return $urandom_range(600, 129);
    if (roll < 96) return $urandom_range(1518, 601);
    return $urandom_range(MAX_FRAME, 1519);
  endfunction

  virtual task body();
    string names[$];
    env.wait_sweep();
    set_pipe_ttl(64);
    build_table(112, all_ops);

    // Line rate
    env.driver.rate_gbps = LINE_GBPS;
    for (int i = 0; i < frames / 2; i++) feed(random_frame(pick_len(), any_label()));
    env.wait_sent();

    // Bursts at the full bus rate, each small enough for the queues
    settle();
    env.driver.rate_gbps = 0.0;
    for (int burst = 0; burst < 24; burst++) begin
      int count = $urandom_range(24, 8);
      for (int i = 0; i < count; i++) begin
        int len = $urandom_range(99) < 70 ? $urandom_range(96, 33) : $urandom_range(256, 97);
        feed(random_frame(len, any_label()));
      end
      env.wait_sent();
      settle();
    end

    // Another PIPE_TTL, written while no frame is in flight
    set_pipe_ttl(0);
    env.driver.rate_gbps = LINE_GBPS;
    for (int i = 0; i < frames / 2; i++) begin
      int len = pick_len();
      feed(random_frame(len > 1518 ? 1518 : len, any_label()));
    end
    env.wait_sent();
    settle();

    edit_cover_names(names);
    check_cover(names);
  endtask
endclass

// CORNER PLACEMENTS
// Rounds of directed beats at the full bus rate: a second header straddling into the next beat or
// the next segment, three tags and five labels next to the deepest legal header, and push of two on
// frames that start in segment 3.
class cal_tb_edit_corners_test extends cal_tb_edit_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 120;
    env.driver.rate_gbps = 0.0;
  endfunction

  // A long header that crosses its start segment
  function cal_tb_frame deep_frame(int len);
    int tags = 2;
    int labels = $urandom_range(4, 3);
    int op;
    if ($urandom_range(2) == 0) begin
      tags = 1;
      labels = 4;
    end
    op = all_ops[$urandom_range(all_ops.size() - 1)];
    return frame_of(len, tags, labels, label_with(op), $urandom_range(1) ? 4 : 6);
  endfunction

  function cal_tb_frame placed(cal_tb_frame frame, int segment);
    frame.start_segment = segment;
    return frame;
  endfunction

  virtual task body();
    string names[$] = '{"KIND_TAG_DEPTH", "KIND_STACK_DEPTH"};
    env.wait_sweep();
    build_table(64, all_ops);
    for (int round = 0; round < frames; round++) begin
      case (round % 4)
        // Second start of the beat in segment 3 with its header in the next beat
        0: begin
          feed(placed(random_frame($urandom_range(96, 33), any_label()), 0));
          feed(placed(deep_frame($urandom_range(400, 40)), 3));
          feed(random_frame($urandom_range(200, 33), any_label()));
        end
        // Second start in segment 2 with its header crossing into segment 3
        1: begin
          feed(placed(random_frame($urandom_range(64, 33), any_label()), 0));
          feed(placed(deep_frame($urandom_range(300, 40)), 2));
          feed(placed(deep_frame($urandom_range(300, 40)), 1));
        end
        // Three tags and five labels around the deepest legal header
        2: begin
          feed(placed(rejected_frame($urandom_range(1) ? KIND_TAG_DEPTH : KIND_STACK_DEPTH,
                                     $urandom_range(200, 40)), $urandom_range(3)));
          feed(placed(frame_of($urandom_range(200, 44), 2, 4, any_label(), 6), 3));
          feed(rejected_frame($urandom_range(1) ? KIND_TAG_DEPTH : KIND_STACK_DEPTH,
                              $urandom_range(100, 33)));
          feed(random_frame($urandom_range(100, 33), any_label()));
        end
        // Push of two on frames in segment 3 behind a frame ending in segment 2
        3: begin
          feed(placed(frame_of($urandom_range(96, 65), $urandom_range(2), 1, label_with(OP_SWAP_PUSH2), 4),
                      0));
          feed(placed(frame_of($urandom_range(128, 33), $urandom_range(2), $urandom_range(4, 1),
                               label_with(OP_SWAP_PUSH2)), 3));
          feed(placed(frame_of($urandom_range(128, 33), $urandom_range(2), $urandom_range(4, 1),
                               label_with(OP_SWAP_PUSH2)), 3));
        end
      endcase
      env.wait_sent();
      wait_cycles($urandom_range(3));
      if (round % 16 == 15) settle();
    end
    settle();
    check_cover(names);
  endtask
endclass

// PUSH OF TWO ON JUMBO FRAMES UNDER BACKPRESSURE
// Two jumbo frames and a few short ones at 400 Gb/s per round, while the main output is ready at
// random and stalls for long stretches. A round holds fewer beats than the data buffer, so nothing
// may be lost.
class cal_tb_edit_jumbo_test extends cal_tb_edit_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 8;
    env.main_ready.ready_percent = 50;
    env.main_ready.stall_per_mille = 2;
    env.main_ready.stall_min = 100;
    env.main_ready.stall_max = 800;
  endfunction

  virtual task body();
    cal_tb_frame frame;
    int percents[$] = '{50, 20, 80, 35};
    env.wait_sweep();
    build_table(32, push_two_ops);
    env.driver.rate_gbps = LINE_GBPS;
    for (int round = 0; round < frames; round++) begin
      env.main_ready.ready_percent = percents[round % percents.size()];
      frame = random_frame(round % 2 == 0 ? MAX_FRAME : $urandom_range(MAX_FRAME, 8000), any_label());
      if (round % 3 == 1) frame.start_segment = 3;
      feed(frame);
      for (int i = 0; i < 3; i++) feed(random_frame($urandom_range(200, 33), any_label()));
      feed(random_frame($urandom_range(MAX_FRAME, 4000), any_label()));
      feed(random_frame($urandom_range(100, 60), any_label()));
      env.wait_sent();
      settle();
    end
  endtask
endclass

// SEVEN SEGMENTS IN ONE CYCLE
// An 89-byte frame starts in segment 3 and the next beat brings its rest and a 64-byte frame, both
// pushing two labels, while the main output ready toggles at random.
class cal_tb_edit_seven_test extends cal_tb_edit_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 90;
    env.driver.rate_gbps = 0.0;
    env.main_ready.ready_percent = 50;
  endfunction

  function cal_tb_frame push_two(int len, int segment);
    cal_tb_frame frame = random_frame(len, label_with(OP_SWAP_PUSH2));
    frame.start_segment = segment;
    return frame;
  endfunction

  virtual task body();
    int percents[$] = '{50, 30, 70, 100, 10};
    env.wait_sweep();
    build_table(32, push_two_ops);
    for (int round = 0; round < frames; round++) begin
      env.main_ready.ready_percent = percents[(round / 10) % percents.size()];
      case (round % 3)
        0: begin
          feed(push_two(89, 3));
          feed(push_two(64, 2));
        end
        1: begin
          feed(push_two(64, 0));
          feed(push_two(89, 3));
          feed(push_two(64, 2));
          feed(push_two(89, 0));
        end
        2: begin
          feed(push_two(89, 3));
          feed(push_two(64, 2));
          feed(push_two(89, 0));
          feed(push_two(64, 3));
          feed(push_two(64, 1));
        end
      endcase
      env.wait_sent();
      wait_cycles($urandom_range(6));
    end
    settle();
  endtask
endclass

// ONE-SEGMENT FRAMES AND OVER-RATE BURSTS
// First, one-segment frames next to straddling frames, each refused as CONTRACT while its
// neighbours pass. Then bursts of 64-byte frames at two a beat while STAGE writes run, once with SWAP
// and once with push of two. Refused frames must count as OVERFLOW and take no number, and every
// frame that leaves must be whole and correct.
class cal_tb_edit_overrate_test extends cal_tb_edit_test;
  bit writing;
  bit writer_done;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 2400;
    env.driver.rate_gbps = 0.0;
  endfunction

  function cal_tb_frame one_segment(int segment);
    cal_tb_frame frame;
    env.generator.min_len = 24;
    frame = frame_of($urandom_range(32, 24), 0, 1, any_label(), 4);
    env.generator.min_len = 33;
    frame.start_segment = segment;
    return frame;
  endfunction

  function cal_tb_frame at(int len, int segment);
    cal_tb_frame frame = random_frame(len, any_label());
    frame.start_segment = segment;
    return frame;
  endfunction

  // Restage the same labels over and over, so writes stay pending in one transaction
  task keep_writing();
    int result;
    int index = 0;
    while (writing) begin
      cal_tb_entry entry = env.random_entry(env.generator.pool[index], all_ops, 32'hF000 + index);
      env.commands.stage(entry, result);
      index = (index + 1) % env.generator.pool.size();
    end
    writer_done = 1;
  endtask

  task burst(int op, string name);
    longint unsigned overflow_start;
    longint unsigned overflow_end;
    env.axi.read_counter(CAUSE_OVERFLOW, overflow_start);
    for (int i = 0; i < frames; i++) feed(random_frame(64, label_with(op)), 16);
    env.wait_sent();
    settle();
    env.axi.read_counter(CAUSE_OVERFLOW, overflow_end);
    $display("%s: %s burst of %0d frames, %0d refused or cut as OVERFLOW", env.test_name, name, frames,
             overflow_end - overflow_start);
    if (op == OP_SWAP_PUSH2 && overflow_end == overflow_start)
      env.scoreboard.fail("a burst that needs six output segments a beat met no OVERFLOW");
  endtask

  virtual task body();
    int result;
    int partial_before;
    int refused_most;
    bit [31:0] value;
    longint unsigned overflow;
    env.wait_sweep();
    build_table(64, all_ops);

    // Straddling frames around one-segment frames
    for (int round = 0; round < 60; round++) begin
      case (round % 3)
        0: begin
          feed(at($urandom_range(64, 33), 3));
          feed(one_segment(1));
          feed(at($urandom_range(200, 33), 2));
        end
        1: begin
          feed(at($urandom_range(96, 65), 3));
          feed(one_segment(2));
          feed(at($urandom_range(300, 40), 3));
          feed(one_segment(1));
        end
        2: begin
          feed(at($urandom_range(64, 33), 0));
          feed(one_segment(2));
          feed(at($urandom_range(200, 40), 3));
          feed(at($urandom_range(64, 33), 2));
        end
      endcase
      env.wait_sent();
      wait_cycles($urandom_range(2));
    end
    settle();

    // Over-rate bursts with writes pending; the transaction is aborted afterwards, so the frame
    // numbers that refusals shift never meet a boundary
    env.scoreboard.lossy = 1;
    partial_before = env.scoreboard.partial_seen;
    writing = 1;
    fork
      keep_writing();
    join_none
    burst(OP_SWAP, "SWAP");
    burst(OP_SWAP_PUSH2, "SWAP_PUSH2");
    writing = 0;
    while (!writer_done) @(env.ctl.cb);
    env.commands.abort(result);
    settle();

    // A frame cut before its header was parsed took a number and may not leave, so only a range of
    // numbers is known
    check_counters_exact();
    env.axi.read_counter(CAUSE_OVERFLOW, overflow);
    env.axi.read_ok(REG_SEQ_NEXT, value);
    refused_most = int'(overflow) - (env.scoreboard.partial_seen - partial_before);
    if (value > env.scoreboard.next_seq || value < env.scoreboard.next_seq - refused_most)
      env.scoreboard.fail($sformatf("SEQ_NEXT %0d with %0d frames started, %0d OVERFLOW and %0d cut", value,
                                    env.scoreboard.next_seq, overflow,
                                    env.scoreboard.partial_seen - partial_before));
  endtask
endclass

// OUTPUT READY AT RANDOM AND IN LONG STALLS
// Rounds of every operation at 400 Gb/s, each round short of the data buffer and the punt queue, while
// both outputs stall. Nothing may be lost, and the monitors check the output rules on every beat.
class cal_tb_edit_stall_test extends cal_tb_edit_test;
  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    frames = 8;
    env.main_ready.ready_percent = 60;
    env.main_ready.stall_per_mille = 3;
    env.main_ready.stall_min = 200;
    env.main_ready.stall_max = 2000;
    env.punt_ready.ready_percent = 70;
    env.punt_ready.stall_per_mille = 1;
  endfunction

  virtual task body();
    longint beats;
    int percents[$] = '{60, 25, 90, 45};
    env.wait_sweep();
    build_table(64, all_ops);
    env.driver.rate_gbps = LINE_GBPS;
    for (int round = 0; round < frames; round++) begin
      env.main_ready.ready_percent = percents[round % percents.size()];
      beats = env.driver.beats;
      while (env.driver.beats - beats < 160) begin
        cal_tb_frame frame;
        int roll = $urandom_range(99);
        if (roll < 3) frame = env.generator.make(KIND_RESERVED, $urandom_range(200, 33));
        else if (roll < 6) frame = env.generator.make(KIND_TTL_EXPIRED, $urandom_range(200, 33));
        else if (roll < 11) frame = random_frame($urandom_range(1518, 600), any_label());
        else frame = random_frame($urandom_range(300, 33), any_label());
        feed(frame, 2);
      end
      env.wait_sent();
      settle();
    end
  endtask
endclass

// THROUGHPUT
// Each size runs at 400 Gb/s counted as bus length plus 20 bytes, every frame pushing two labels.
// The rate is measured over the frames that start in a window after a warm-up: offered from their
// input starts, delivered from their output starts. The output window may be longer by one latency
// target only, because two frames of the window can differ in latency by that much.
class cal_tb_edit_throughput_test extends cal_tb_edit_test;
  int sizes[$];
  int window = 3000;
  int warmup = 300;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("warmup=%d", warmup));
    settle_limit = 200000;
  endfunction

  task run_size(int size);
    cal_tb_frame list[$];
    real period = line_period(size);
    int count = int'((warmup + window) / period) + 8;
    int first = -1;
    int last = -1;
    int in_span;
    int out_span;
    int max_latency = 0;
    real offered;
    real rate;
    int frames_in;
    int frames_out;

    env.driver.rate_gbps = LINE_GBPS;
    if (count < 24) count = 24;
    for (int i = 0; i < count; i++) begin
      list.push_back(random_frame(size, any_label()));
      env.driver.pending.push_back(list[i]);
    end
    env.wait_sent();
    settle();

    foreach (list[i]) begin
      if (first < 0 && list[i].start_cycle >= list[0].start_cycle + warmup) first = i;
      if (first >= 0 && i > first && list[i].start_cycle <= list[first].start_cycle + window) last = i;
      if (list[i].out_cycle != 0 && latency_of(list[i]) > max_latency) max_latency = latency_of(list[i]);
    end
    if (first < 0 || last < 0) begin
      env.scoreboard.fail($sformatf("size %0d: no measurement window", size));
      return;
    end
    in_span = int'(list[last].start_cycle - list[first].start_cycle);
    out_span = list[first].out_cycle != 0 && list[last].out_cycle != 0 ?
        int'(list[last].out_cycle - list[first].out_cycle) : 0;
    offered = real'((last - first) * (size + LINE_OVERHEAD)) * 8.0 / (real'(in_span) * CLOCK_NS);
    rate = 0.0;
    if (out_span > 0) rate = real'((last - first) * (size + LINE_OVERHEAD)) * 8.0 / (real'(out_span) * CLOCK_NS);
    frames_in = sent(list);
    frames_out = delivered(list);
    $display("%s%s", $sformatf("THROUGHPUT size=%0d offered_gbps=%0.2f delivered_gbps=%0.2f frames_in=%0d", size,
                               offered, rate, frames_in),
             $sformatf(" frames_out=%0d lost=%0d window_in_cycles=%0d window_out_cycles=%0d max_latency_cycles=%0d",
                       frames_out, frames_in - frames_out, in_span, out_span, max_latency));
    if (frames_out != frames_in)
      env.scoreboard.fail($sformatf("size %0d: %0d frames lost", size, frames_in - frames_out));
    if (offered < LINE_GBPS - 0.5)
      env.scoreboard.fail($sformatf("size %0d: testbench offered only %0.2f Gb/s", size, offered));
    if (out_span == 0 || out_span > in_span + LATENCY_TARGET)
      env.scoreboard.fail($sformatf("size %0d: delivered %0.2f Gb/s of %0.2f offered", size, rate, offered));
  endtask

  virtual task body();
    read_sizes("sizes", TARGET_SIZES, sizes);
    env.wait_sweep();
    build_table(64, push_two_ops);
    foreach (sizes[i]) run_size(sizes[i]);
  endtask
endclass

// LATENCY WHEN UNBLOCKED
// At every size, frames pushing two labels start one at a time, at most one a beat, at the 400 Gb/s
// frame rate rounded down to whole cycles, so no frame waits for output capacity. Start segments
// are random.
class cal_tb_edit_latency_test extends cal_tb_edit_test;
  int sizes[$];
  int per_size = 160;
  int cycles_per_size = 6000;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.rate_gbps = 0.0;
    void'($value$plusargs("latency_frames=%d", per_size));
    void'($value$plusargs("latency_cycles=%d", cycles_per_size));
  endfunction

  task run_size(int size);
    cal_tb_frame list[$];
    int period = int'($ceil(line_period(size)));
    int count = per_size;
    int max_latency = 0;
    longint total = 0;
    int frames_out;
    longint pushed;
    if (count * period > cycles_per_size) count = cycles_per_size / period;
    if (count < 12) count = 12;
    for (int i = 0; i < count; i++) begin
      cal_tb_frame frame = random_frame(size, any_label());
      frame.start_segment = $urandom_range(3);
      list.push_back(frame);
      env.driver.pending.push_back(frame);
      pushed = env.cycle;
      while (!frame.started || env.cycle < pushed + period) @(env.ctl.cb);
    end
    env.wait_sent();
    settle();

    foreach (list[i]) begin
      if (list[i].out_cycle == 0) continue;
      total += latency_of(list[i]);
      if (latency_of(list[i]) > max_latency) max_latency = latency_of(list[i]);
    end
    frames_out = delivered(list);
    $display("LATENCY size=%0d max_cycles=%0d mean_cycles=%0.1f frames=%0d period_cycles=%0d lost=%0d", size,
             max_latency, frames_out > 0 ? real'(total) / frames_out : 0.0, frames_out, period,
             sent(list) - frames_out);
    if (max_latency > LATENCY_TARGET)
      env.scoreboard.fail($sformatf("size %0d: latency %0d cycles, target %0d", size, max_latency,
                                    LATENCY_TARGET));
  endtask

  virtual task body();
    read_sizes("sizes", TARGET_SIZES, sizes);
    env.wait_sweep();
    build_table(64, push_two_ops);
    foreach (sizes[i]) run_size(sizes[i]);
  endtask
endclass

// SHORT FRAMES AFTER FOUR JUMBO FRAMES
// Four MACs at 100 Gb/s each finish a 9,216-byte frame together and then receive short frames back to
// back. The bus takes each frame once its MAC has received it whole, at up to two starts a beat, so
// the jumbo frames leave one after another and the short frames queued meanwhile follow at the full
// bus rate. Every frame pushes two labels and the output stays ready, so nothing may be lost. The
// wait is the start-to-start latency of the short frames.
class cal_tb_edit_burst_test extends cal_tb_edit_test;
  int sizes[$];
  int burst_cycles = 2400;

  function new(cal_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.driver.rate_gbps = 0.0;
    void'($value$plusargs("burst_cycles=%d", burst_cycles));
    settle_limit = 100000;
  endfunction

  task run_size(int size);
    cal_tb_frame jumbo[$];
    cal_tb_frame short_frames[$];
    real mac_period = real'(size + LINE_OVERHEAD) * 8.0 / (MAC_GBPS * CLOCK_NS);
    int per_mac = int'(burst_cycles / mac_period) + 1;
    longint start = env.cycle + 1;
    int next = 0;
    int max_wait = 0;
    int jumbo_latency = 0;
    longint total = 0;
    int frames_out;

    for (int mac = 0; mac < MAC_COUNT; mac++) begin
      jumbo.push_back(random_frame(MAX_FRAME, any_label()));
      env.driver.pending.push_back(jumbo[mac]);
    end
    for (int k = 0; k < per_mac; k++)
      for (int mac = 0; mac < MAC_COUNT; mac++) short_frames.push_back(random_frame(size, any_label()));

    // The k-th short frame of every MAC is complete k MAC periods after the jumbo frames
    while (next < short_frames.size()) begin
      @(env.ctl.cb);
      while (next < short_frames.size()
             && real'(env.cycle - start) >= real'(next / MAC_COUNT + 1) * mac_period) begin
        env.driver.pending.push_back(short_frames[next]);
        next++;
      end
    end
    env.wait_sent();
    settle();

    foreach (jumbo[i])
      if (jumbo[i].out_cycle != 0 && latency_of(jumbo[i]) > jumbo_latency) jumbo_latency = latency_of(jumbo[i]);
    foreach (short_frames[i]) begin
      if (short_frames[i].out_cycle == 0) continue;
      total += latency_of(short_frames[i]);
      if (latency_of(short_frames[i]) > max_wait) max_wait = latency_of(short_frames[i]);
    end
    frames_out = delivered(short_frames) + delivered(jumbo);
    $display("BURST_WAIT size=%0d max_cycles=%0d mean_cycles=%0.1f lost=%0d frames=%0d jumbo_max_cycles=%0d",
             size, max_wait, delivered(short_frames) > 0 ? real'(total) / delivered(short_frames) : 0.0,
             sent(short_frames) + sent(jumbo) - frames_out, short_frames.size() + jumbo.size(),
             jumbo_latency);
  endtask

  virtual task body();
    read_sizes("burst_sizes", "64,89", sizes);
    env.wait_sweep();
    build_table(64, push_two_ops);
    foreach (sizes[i]) run_size(sizes[i]);
  endtask
endclass

function automatic cal_tb_test cal_tb_create_edit_test(string name, cal_tb_env env);
  cal_tb_edit_mix_test mix;
  cal_tb_edit_corners_test corners;
  cal_tb_edit_jumbo_test jumbo;
  cal_tb_edit_seven_test seven;
  cal_tb_edit_overrate_test overrate;
  cal_tb_edit_stall_test stall;
  cal_tb_edit_throughput_test throughput;
  cal_tb_edit_latency_test latency;
  cal_tb_edit_burst_test burst;
  case (name)
    "edit_mix": begin mix = new(env); return mix; end
    "edit_corners": begin corners = new(env); return corners; end
    "edit_jumbo": begin jumbo = new(env); return jumbo; end
    "edit_seven": begin seven = new(env); return seven; end
    "edit_overrate": begin overrate = new(env); return overrate; end
    "edit_stall": begin stall = new(env); return stall; end
    "edit_throughput": begin throughput = new(env); return throughput; end
    "edit_latency": begin latency = new(env); return latency; end
    "edit_burst": begin burst = new(env); return burst; end
    default: return null;
  endcase
endfunction
