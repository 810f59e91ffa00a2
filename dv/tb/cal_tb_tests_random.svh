// PUNT LOAD AND MIXED RANDOM TESTS

// PUNT LOAD
// Frames of 33 to 40 bytes at 400 Gb/s with nothing between them, most punted under five causes and
// the rest forwarded, so frames start in every segment and two to a beat wherever the rate allows.
// With both outputs ready no frame may be lost. With punt_ready random a punted frame may be lost,
// and only as PUNT_OVERFLOW: the scoreboard moves each missing punted frame to that cause in the
// model, fails on any other missing frame, and every counter and SEQ_NEXT are then compared exactly.
class cal_tb_punt_load_test extends cal_tb_exc_test;
  bit random_ready;
  int forward_percent = 15;
  int min_two_start_percent = 50;

  // Per kind, for the summary
  int kind_frames[frame_kind_e];

  function new(cal_tb_env env, bit random_ready);
    super.new(env);
    this.random_ready = random_ready;
  endfunction

  virtual function void configure();
    frames = 8000;
    env.driver.rate_gbps = 400.0;
    env.driver.gap_percent = 0;
    env.driver.idle_percent = 0;
    env.main_ready.ready_percent = 100;
    env.punt_ready.ready_percent = 100;
    env.scoreboard.punt_may_overflow = random_ready;
  endfunction

  function int odd_nibble();
    int nibble;
    do nibble = $urandom_range(15);
    while (nibble == 4 || nibble == 6);
    return nibble;
  endfunction

  function int unsigned pool_label();
    return env.generator.pool[$urandom_range(env.generator.pool.size() - 1)];
  endfunction

  // A frame of the given kind and length whose tags and labels leave room for the payload byte and
  // the id, 19 bytes and four for every tag or label
  function cal_tb_frame short_frame(frame_kind_e kind, int len);
    int room = (len - 19) / 4;
    int tags = $urandom_range(room - 1 < 2 ? room - 1 : 2);
    int labels = $urandom_range(room - tags < 4 ? room - tags : 4, 1);
    int ttl = $urandom_range(255, 2);
    int payload = $urandom_range(1) == 0 ? 'h45 : 'h60;
    int unsigned types[$];
    bit [31:0] words[$];
    int unsigned label;
    case (kind)
      KIND_NOT_MPLS: begin
        for (int t = 0; t < tags; t++) types.push_back(t % 2 == 0 ? env.tag_types[15:0] : env.tag_types[31:16]);
        for (int l = 0; l < labels; l++) words.push_back($urandom);
        return craft(len, types, $urandom_range(1) == 0 ? 'h0800 : 'h86DD, words, payload, kind);
      end
      KIND_RESERVED: return mpls(len, $urandom_range(15), ttl, tags, labels, payload, kind);
      KIND_TTL_EXPIRED: return mpls(len, pool_label(), $urandom_range(1), tags, labels, payload, kind);
      KIND_OUT_OF_BLOCK: begin
        if ($urandom_range(1) == 0) label = $urandom_range(base - 1, 16);
        else label = $urandom_range(32'hFFFFF, base + env.ilm_entries);
        return mpls(len, label, ttl, tags, labels, payload, kind);
      end
      KIND_PAYLOAD: return mpls(len, base + LABEL_POP, ttl, tags, 1, {4'(odd_nibble()), 4'($urandom)}, kind);
      default: begin
        case ($urandom_range(3))
          0: label = base + LABEL_SWAP;
          1: label = base + LABEL_PUSH;
          2: label = base + LABEL_POP;
          default: label = pool_label();
        endcase
        return mpls(len, label, ttl, tags, labels, payload, kind);
      end
    endcase
  endfunction

  function frame_kind_e pick_kind();
    frame_kind_e punts[5] = '{KIND_NOT_MPLS, KIND_RESERVED, KIND_TTL_EXPIRED, KIND_OUT_OF_BLOCK, KIND_PAYLOAD};
    if ($urandom_range(99) < forward_percent) return KIND_FORWARD;
    return punts[$urandom_range(4)];
  endfunction

  // One phase of back-to-back frames, with the punt port's ready as given
  task phase(string name, int count, int ready_percent, int stall_per_mille, int mac_error_percent);
    cal_tb_frame frame;
    longint beats = env.driver.beats;
    longint two_starts = env.driver.two_start_beats;
    longint started = env.driver.frames_started;
    longint punted = env.scoreboard.punted;
    longint lost = env.scoreboard.lost_punt_overflow;
    longint first_cycle = env.cycle;
    env.punt_ready.ready_percent = ready_percent;
    env.punt_ready.stall_per_mille = stall_per_mille;
    env.punt_ready.stall_min = 20;
    env.punt_ready.stall_max = 400;
    for (int i = 0; i < count; i++) begin
      frame = short_frame(pick_kind(), $urandom_range(40, 33));
      frame.mac_error = $urandom_range(99) < mac_error_percent;
      kind_frames[frame.kind]++;
      batch.push_back(frame);
      env.driver.pending.push_back(frame);
    end
    env.wait_sent();
    $display("%s: phase %s: %0d frames in %0d cycles, %0.2f a cycle, %0d of %0d beats with two starts",
             env.test_name, name, env.driver.frames_started - started, env.cycle - first_cycle,
             real'(env.driver.frames_started - started) / (env.cycle - first_cycle),
             env.driver.two_start_beats - two_starts, env.driver.beats - beats);
    if (100 * (env.driver.two_start_beats - two_starts) < min_two_start_percent * (env.driver.beats - beats))
      env.scoreboard.fail($sformatf("phase %s: two starts in only %0d of %0d beats", name,
                                    env.driver.two_start_beats - two_starts, env.driver.beats - beats));
    env.punt_ready.release_all();
    settle();
    env.scoreboard.step(env.cycle);
    env.scoreboard.drain_end();
    $display("%s: phase %s: %0d punted frames out, %0d lost as PUNT_OVERFLOW", env.test_name, name,
             env.scoreboard.punted - punted, env.scoreboard.lost_punt_overflow - lost);
  endtask

  // Every segment filled, two starts in every beat, which is above 400 Gb/s for these lengths. The
  // input may refuse frames as OVERFLOW here, and the punt port, which drains at the input rate,
  // may lose none, so every missing frame must be OVERFLOW and the numbering follows SEQ_NEXT.
  task full_bus(int count);
    bit [31:0] value;
    int overflow_before = env.scoreboard.lost_overflow;
    env.driver.rate_gbps = 0.0;
    env.scoreboard.may_overflow = 1;
    phase("every segment", count, 100, 0, 0);
    env.axi.read_ok(REG_SEQ_NEXT, value);
    env.scoreboard.resync(value, env.scoreboard.lost_overflow - overflow_before);
    env.scoreboard.may_overflow = 0;
    env.driver.rate_gbps = 400.0;
    $display("%s: phase every segment: %0d frames refused at the input", env.test_name,
             env.scoreboard.lost_overflow - overflow_before);
  endtask

  virtual task body();
    longint starts = 0;
    env.wait_sweep();
    stage_directed();
    if (!random_ready) begin
      phase("both ready", frames / 3, 100, 0, 0);
      phase("both ready, MAC errors", frames / 3, 100, 0, 3);
      full_bus(frames / 3);
    end else begin
      phase("punt ready 70%", frames / 4, 70, 0, 0);
      phase("punt ready 40%", frames / 4, 40, 0, 0);
      phase("punt stalls", frames / 4, 95, 10, 0);
      phase("punt ready 70%, MAC errors", frames / 4, 70, 2, 3);
    end

    // Every frame was admitted, frames started in every segment, and only allowed losses happened
    foreach (batch[i])
      if (!batch[i].admitted) env.scoreboard.fail($sformatf("frame not admitted: %s", batch[i].describe()));
    for (int s = 0; s < SEGMENTS; s++) starts += env.driver.segment_starts[s];
    for (int s = 0; s < SEGMENTS; s++)
      if (10 * env.driver.segment_starts[s] < starts)
        env.scoreboard.fail($sformatf("only %0d of %0d frames started in segment %0d", env.driver.segment_starts[s],
                                      starts, s));
    $display("%s: starts by segment %0d %0d %0d %0d", env.test_name, env.driver.segment_starts[0],
             env.driver.segment_starts[1], env.driver.segment_starts[2], env.driver.segment_starts[3]);
    foreach (kind_frames[kind]) $display("%s: %0d frames of kind %s", env.test_name, kind_frames[kind], kind.name());
    if (random_ready && env.scoreboard.lost_punt_overflow == 0)
      env.scoreboard.fail("the punt queue never overflowed");
    foreach (env.scoreboard.lost_frames[i])
      if (!random_ready && env.scoreboard.lost_causes[i] != CAUSE_OVERFLOW
          || random_ready && (env.scoreboard.lost_causes[i] != CAUSE_PUNT_OVERFLOW
                              || env.scoreboard.lost_frames[i].kind == KIND_FORWARD))
        env.scoreboard.fail($sformatf("%s lost as cause %0d", env.scoreboard.lost_frames[i].describe(),
                                      env.scoreboard.lost_causes[i]));
  endtask
endclass

function automatic cal_tb_test cal_tb_create_random_test(string name, cal_tb_env env);
  cal_tb_punt_load_test punt_load;
  case (name)
    "exc_punt_load": begin punt_load = new(env, 0); return punt_load; end
    "exc_punt_load_ready": begin punt_load = new(env, 1); return punt_load; end
    default: return null;
  endcase
endfunction
