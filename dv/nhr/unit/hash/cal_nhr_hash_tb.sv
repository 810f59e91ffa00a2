// Unit testbench of the flow hash against the reference key and CRC.
module cal_nhr_hash_tb;
  import cal_nhr_pkg::*;
  import cal_nhr_hash_ref_pkg::*;

  localparam int LATENCY = 4;
  localparam int LANES = 2;
  localparam bit [15:0] ETYPE_MPLS = 16'h8847;
  localparam bit [15:0] TAG_CVLAN = 16'h8100;
  localparam bit [15:0] TAG_SVLAN = 16'h88a8;

  logic clk;
  logic rst;

  cal_nhr_cfg_if cfg ();
  cal_nhr_window_if window ();
  cal_nhr_req_if req ();

  cal_nhr_hash dut (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg),
      .window(window),
      .req   (req)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SCOREBOARD
  // Requests due in each cycle, four cycles after their windows.
  typedef struct {
    bit [1:0] valid;
    nhr_req_t req[LANES];
    string    label[LANES];
  } due_t;

  due_t            due       [longint];
  longint          cycle;
  int              checks;
  int              failures;
  int              frames;
  bit       [31:0] seq_next;
  ref_cfg_t        model_cfg;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    failures++;
    $error("%s", text);
  endtask

  // Compares the outputs of the current cycle, then forgets the cycle
  task automatic check_outputs();
    due_t expected;
    expected.valid = 2'b00;
    if (due.exists(cycle)) begin
      expected = due[cycle];
      due.delete(cycle);
    end
    for (int l = 0; l < LANES; l++) begin
      checks++;
      if (req.valid[l] !== expected.valid[l]) begin
        fail($sformatf(
             "cycle %0d lane %0d: valid %b, expected %b", cycle, l, req.valid[l], expected.valid[l]
             ));
      end else if (expected.valid[l] && req.req[l] !== expected.req[l]) begin
        fail($sformatf(
             "cycle %0d lane %0d (%s): seq %0h hash %08h, expected seq %0h hash %08h",
             cycle,
             l,
             expected.label[l],
             req.req[l].seq,
             req.req[l].hash,
             expected.req[l].seq,
             expected.req[l].hash
             ));
      end
    end
  endtask

  // FRAMES
  typedef byte unsigned frame_t[$];

  function automatic void push_word(ref frame_t f, input bit [31:0] value, input int size);
    for (int i = size - 1; i >= 0; i--) f.push_back(8'(value >> (8 * i)));
  endfunction

  function automatic void push_random(ref frame_t f, input int count);
    for (int i = 0; i < count; i++) f.push_back(8'($urandom));
  endfunction

  function automatic bit [31:0] label_entry(bit [19:0] label, bit bottom);
    return {label, 3'($urandom), bottom, 8'($urandom)};
  endfunction

  function automatic bit [19:0] random_label();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 15) return 20'($urandom_range(0, 15));
    if (pick < 20) return 20'd16;
    if (pick < 25) return 20'hfffff;
    return 20'($urandom_range(16, 20'hfffff));
  endfunction

  function automatic void push_ipv4(ref frame_t f);
    int ihl;
    int pick;
    bit [7:0] protocol;
    bit [15:0] flags;
    pick = $urandom_range(0, 99);
    if (pick < 60) ihl = 5;
    else if (pick < 92) ihl = $urandom_range(6, 15);
    else ihl = $urandom_range(0, 4);
    pick = $urandom_range(0, 99);
    if (pick < 40) protocol = 8'd6;
    else if (pick < 80) protocol = 8'd17;
    else protocol = 8'($urandom);
    pick = $urandom_range(0, 99);
    if (pick < 70) flags = {1'b0, 1'($urandom), 14'd0};
    else if (pick < 80) flags = {2'b00, 1'b1, 13'd0};
    else if (pick < 90) flags = {3'($urandom & 3'b010), 13'($urandom_range(1, 8191))};
    else flags = 16'($urandom);
    f.push_back({4'd4, 4'(ihl)});
    push_random(f, 5);
    push_word(f, flags, 2);
    f.push_back(8'($urandom));
    f.push_back(protocol);
    push_random(f, 2);
    push_random(f, 8);
    push_random(f, ihl > 5 ? 4 * (ihl - 5) : 0);
    push_random(f, 8);
  endfunction

  function automatic void push_ipv6(ref frame_t f);
    int pick;
    bit [7:0] next;
    pick = $urandom_range(0, 99);
    if (pick < 40) next = 8'd6;
    else if (pick < 80) next = 8'd17;
    else next = 8'($urandom);
    push_word(f, {4'd6, 28'($urandom)}, 4);
    push_random(f, 2);
    f.push_back(next);
    f.push_back(8'($urandom));
    push_random(f, 32);
    push_random(f, 8);
  endfunction

  function automatic void push_payload(ref frame_t f);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 40) push_ipv4(f);
    else if (pick < 80) push_ipv6(f);
    else push_random(f, 20);
  endfunction

  // Random frame of every layout the parse meets, cut at a random length
  function automatic void random_frame(output frame_t f, output string layout);
    int tags;
    int pick;
    int depth;
    int target;
    bit [15:0] ether_type;
    bit [19:0] labels[$];
    f = {};
    push_random(f, 12);
    pick = $urandom_range(0, 99);
    if (pick < 40) tags = 0;
    else if (pick < 65) tags = 1;
    else if (pick < 92) tags = 2;
    else tags = 3;
    for (int t = 0; t < tags; t++) begin
      push_word(f, $urandom_range(0, 1) ? model_cfg.tag_type0 : model_cfg.tag_type1, 2);
      push_random(f, 2);
    end

    pick = $urandom_range(0, 99);
    if (pick < 55) begin
      ether_type = model_cfg.etype;
      push_word(f, ether_type, 2);
      pick = $urandom_range(0, 99);
      if (pick < 85) depth = $urandom_range(1, 8);
      else depth = $urandom_range(9, 11);
      for (int i = 0; i < depth; i++) labels.push_back(random_label());
      // entropy label indicator at a random place, sometimes with S or at position 7
      pick = $urandom_range(0, 99);
      if (pick < 35 && depth > 1) labels[$urandom_range(0, depth-2)] = 20'd7;
      else if (pick < 45) labels[$urandom_range(0, depth-1)] = 20'd7;
      for (int i = 0; i < depth; i++) begin
        push_word(f, label_entry(labels[i], i == depth - 1 && depth <= 8), 4);
      end
      push_payload(f);
      layout = $sformatf("tags %0d mpls %0d", tags, depth);
    end else if (pick < 70) begin
      push_word(f, 16'h0800, 2);
      push_ipv4(f);
      layout = $sformatf("tags %0d ipv4", tags);
    end else if (pick < 85) begin
      push_word(f, 16'h86dd, 2);
      push_ipv6(f);
      layout = $sformatf("tags %0d ipv6", tags);
    end else begin
      push_word(f, 16'($urandom), 2);
      push_random(f, 20);
      layout = $sformatf("tags %0d other", tags);
    end
    push_random(f, $urandom_range(0, 64));

    // frame length, often cutting a field
    pick = $urandom_range(0, 99);
    if (pick < 45) begin
      target = $urandom_range(29, 110);
    end else if (pick < 48) begin
      target = $urandom_range(1, 28);
    end else begin
      target = $urandom_range(96, 140);
    end
    while (f.size() > target) void'(f.pop_back());
    while (f.size() < target) f.push_back(8'($urandom));
  endfunction

  // WINDOWS
  function automatic nhr_window_t make_window(const ref frame_t f, input bit [31:0] seq,
                                              input bit [15:0] etype);
    nhr_window_t w;
    int held;
    bit filler;
    held = f.size() < NHR_WINDOW_BYTES ? f.size() : NHR_WINDOW_BYTES;
    w.seq = seq;
    w.epoch = 1'($urandom);
    w.nh = 16'($urandom);
    w.aborted = held < 29;
    w.len = NHR_WINDOW_LEN_W'(held);
    // Bytes past the frame are not defined. They are random, or repeat the MPLS EtherType and a
    // label, so that a field read past the frame changes the key.
    filler = $urandom_range(0, 3) == 0;
    for (int b = 0; b < NHR_WINDOW_BYTES; b++) begin
      if (b < held) begin
        w.bytes[8*b+:8] = f[b];
      end else if (filler) begin
        w.bytes[8*b+:8] = b % 2 == 0 ? etype[15:8] : etype[7:0];
      end else begin
        w.bytes[8*b+:8] = 8'($urandom);
      end
    end
    return w;
  endfunction

  // Keys of each kind, and those with ports, show what the random traffic reached
  int kinds [5];
  int ported[5];

  function automatic bit [31:0] expected_hash(nhr_window_t w);
    window_t bytes;
    bit [511:0] key;
    for (int b = 0; b < NHR_WINDOW_BYTES; b++) bytes[b] = w.bytes[8*b+:8];
    key = ref_key(bytes, int'(w.len), model_cfg);
    if (key[35:32] < 5) begin
      kinds[key[35:32]]++;
      if (key[51:36] != 0) ported[key[35:32]]++;
    end
    return ref_crc(model_cfg.seed, key);
  endfunction

  // Drives up to two windows for the next edge and books their requests
  task automatic drive(int count, frame_t f0, frame_t f1, string label0, string label1);
    nhr_window_t w[LANES];
    frame_t f[LANES];
    string label[LANES];
    f[0] = f0;
    f[1] = f1;
    label[0] = label0;
    label[1] = label1;
    window.valid = '0;
    for (int l = 0; l < LANES; l++) begin
      if (l < count) begin
        w[l] = make_window(f[l], seq_next, model_cfg.etype);
        seq_next++;
        window.valid[l] = 1'b1;
      end else begin
        w[l] = make_window(f[l], 32'($urandom), model_cfg.etype);
      end
      window.window[l] = w[l];
    end
    if (!rst && count > 0) begin
      due_t booked;
      booked.valid = 2'b00;
      for (int l = 0; l < count; l++) begin
        booked.valid[l] = 1'b1;
        booked.req[l].seq = w[l].seq;
        booked.req[l].epoch = w[l].epoch;
        booked.req[l].nh = w[l].nh;
        booked.req[l].hash = expected_hash(w[l]);
        booked.label[l] = label[l];
        frames++;
      end
      due[cycle+LATENCY] = booked;
    end
  endtask

  task automatic step();
    @(negedge clk);
    check_outputs();
  endtask

  task automatic idle(int cycles);
    frame_t none;
    for (int i = 0; i < cycles; i++) begin
      drive(0, none, none, "", "");
      step();
    end
  endtask

  task automatic apply_cfg(ref_cfg_t next);
    model_cfg = next;
    cfg.etype = next.etype;
    cfg.tag_type = {next.tag_type1, next.tag_type0};
    cfg.hash_fields = next.fields;
    cfg.hash_seed = next.seed;
  endtask

  function automatic ref_cfg_t default_cfg();
    ref_cfg_t c;
    c.etype = ETYPE_MPLS;
    c.tag_type0 = TAG_CVLAN;
    c.tag_type1 = TAG_SVLAN;
    c.fields = 5'h1f;
    c.seed = 32'd0;
    return c;
  endfunction

  // DIRECTED CRC CHECKS
  // The expected values were computed outside the simulator from the CRC recurrence, with each
  // key written out field by field.
  task automatic directed_one(string name, frame_t f, bit [31:0] seed, bit [31:0] want);
    ref_cfg_t c;
    nhr_window_t w;
    window_t bytes;
    frame_t none;
    c = default_cfg();
    c.seed = seed;
    apply_cfg(c);
    w = make_window(f, seq_next, c.etype);
    for (int b = 0; b < NHR_WINDOW_BYTES; b++) bytes[b] = w.bytes[8*b+:8];
    checks++;
    if (ref_crc(seed, ref_key(bytes, int'(w.len), c)) !== want) begin
      fail($sformatf(
           "%s: reference gives %08h, expected %08h",
           name,
           ref_crc(
               seed, ref_key(bytes, int'(w.len), c)
           ),
           want
           ));
    end
    drive(1, f, none, name, "");
    step();
    for (int i = 0; i < LATENCY - 1; i++) begin
      drive(0, none, none, "", "");
      step();
    end
    checks++;
    if (req.valid[0] !== 1'b1 || req.req[0].hash !== want) begin
      fail($sformatf("%s: hash %08h, expected %08h", name, req.req[0].hash, want));
    end
    idle(2);
  endtask

  task automatic directed_checks();
    frame_t f;

    // one label 0x12345 with S, then a payload of neither version
    f = {};
    push_word(f, 32'h0011_2233, 4);
    push_word(f, 32'h4455_6677, 4);
    push_word(f, 32'h8899_aabb, 4);
    push_word(f, ETYPE_MPLS, 2);
    push_word(f, 32'h1234_5140, 4);
    push_word(f, 32'h0000_0000, 4);
    while (f.size() < 64) f.push_back(8'h00);
    directed_one("one label", f, 32'h0000_0000, 32'hc61f_586b);
    directed_one("one label, seed ones", f, 32'hffff_ffff, 32'h5526_163a);

    // popped IPv4 TCP 10.0.0.1:1234 to 192.168.1.2:80
    f = {};
    push_word(f, 32'h0011_2233, 4);
    push_word(f, 32'h4455_6677, 4);
    push_word(f, 32'h8899_aabb, 4);
    push_word(f, 16'h0800, 2);
    push_word(f, 32'h4500_0028, 4);
    push_word(f, 32'h0001_4000, 4);
    push_word(f, 32'h4006_0000, 4);
    push_word(f, 32'h0a00_0001, 4);
    push_word(f, 32'hc0a8_0102, 4);
    push_word(f, {16'd1234, 16'd80}, 4);
    while (f.size() < 64) f.push_back(8'h00);
    directed_one("ipv4 tcp", f, 32'h0000_0000, 32'hc576_8f7a);
    directed_one("ipv4 tcp, seed", f, 32'h1234_abcd, 32'h85ce_34e6);

    // ARP frame, MAC addresses only
    f = {};
    push_word(f, 32'h0011_2233, 4);
    push_word(f, 32'h4455_6677, 4);
    push_word(f, 32'h8899_aabb, 4);
    push_word(f, 16'h0806, 2);
    while (f.size() < 64) f.push_back(8'h5a);
    directed_one("mac", f, 32'h0000_0000, 32'h4dbc_338b);

    // labels 100, indicator 7, entropy label 0xabcde with S, then IPv4
    f = {};
    push_random(f, 12);
    push_word(f, ETYPE_MPLS, 2);
    push_word(f, {20'd100, 3'd0, 1'b0, 8'd64}, 4);
    push_word(f, {20'd7, 3'd0, 1'b0, 8'd0}, 4);
    push_word(f, {20'habcde, 3'd0, 1'b1, 8'd0}, 4);
    push_ipv4(f);
    while (f.size() < 96) f.push_back(8'h00);
    directed_one("entropy", f, 32'h0000_0000, 32'ha2a0_4e7d);

    // one VLAN tag, labels 0x100 and 0x23456, IPv6 UDP 2001:db8::1:5000 to 2001:db8::ff:53
    f = {};
    push_word(f, 32'h0011_2233, 4);
    push_word(f, 32'h4455_6677, 4);
    push_word(f, 32'h8899_aabb, 4);
    push_word(f, {TAG_CVLAN, 16'h0064}, 4);
    push_word(f, ETYPE_MPLS, 2);
    push_word(f, {20'h00100, 3'd0, 1'b0, 8'd64}, 4);
    push_word(f, {20'h23456, 3'd0, 1'b1, 8'd64}, 4);
    push_word(f, 32'h600b_eef5, 4);
    push_word(f, {16'd8, 8'd17, 8'd64}, 4);
    push_word(f, 32'h2001_0db8, 4);
    push_word(f, 32'h0, 4);
    push_word(f, 32'h0, 4);
    push_word(f, 32'h1, 4);
    push_word(f, 32'h2001_0db8, 4);
    push_word(f, 32'h0, 4);
    push_word(f, 32'h0, 4);
    push_word(f, 32'hff, 4);
    push_word(f, {16'd5000, 16'd53}, 4);
    push_word(f, 32'h0008_0000, 4);
    directed_one("ipv6 udp over mpls", f, 32'h0000_0000, 32'heb09_9ca4);
  endtask

  // RANDOM TRAFFIC
  // Each cycle carries zero, one or two windows. Configuration changes only while the pipe is
  // empty, as software is asked to do.
  task automatic random_traffic(int cycles, int idle_percent, int pair_percent, int reset_percent);
    frame_t f0;
    frame_t f1;
    string label0;
    string label1;
    int count;
    int pick;
    for (int i = 0; i < cycles; i++) begin
      random_frame(f0, label0);
      random_frame(f1, label1);
      pick  = $urandom_range(0, 99);
      count = pick < idle_percent ? 0 : (pick < idle_percent + pair_percent ? 2 : 1);
      if ($urandom_range(0, 999) < reset_percent * 10) begin
        reset_under_traffic($urandom_range(1, 3));
      end
      drive(count, f0, f1, label0, label1);
      step();
    end
  endtask

  // Reset with windows offered. Requests of windows still in the pipe are lost, and windows
  // offered during reset are not taken.
  task automatic reset_under_traffic(int cycles);
    frame_t f0;
    frame_t f1;
    string  label0;
    string  label1;
    rst = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      for (longint c = cycle + 1; c <= cycle + LATENCY; c++) due.delete(c);
      random_frame(f0, label0);
      random_frame(f1, label1);
      drive(2, f0, f1, label0, label1);
      step();
    end
    for (longint c = cycle + 1; c <= cycle + LATENCY; c++) due.delete(c);
    rst = 1'b0;
  endtask

  function automatic ref_cfg_t random_cfg();
    ref_cfg_t c;
    bit [15:0] tags[4] = '{16'h8100, 16'h88a8, 16'h9100, 16'h9200};
    int pick;
    c = default_cfg();
    c.seed = $urandom;
    c.fields = 5'($urandom);
    if ($urandom_range(0, 3) == 0) c.fields = 5'h1f;
    pick = $urandom_range(0, 3);
    c.tag_type0 = tags[pick];
    c.tag_type1 = tags[$urandom_range(0, 3)];
    if ($urandom_range(0, 3) == 0) c.etype = 16'h8848;
    return c;
  endfunction

  // MAIN
  int seed;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cycle = 0;
    checks = 0;
    failures = 0;
    frames = 0;
    seq_next = 0;
    rst = 1'b1;
    apply_cfg(default_cfg());
    window.valid  = '0;
    window.window = '0;
    repeat (3) @(negedge clk);
    due.delete();
    rst = 1'b0;

    // windows in the first cycle after reset
    random_traffic(20, 0, 100, 0);
    idle(LATENCY + 1);

    directed_checks();

    apply_cfg(default_cfg());
    random_traffic(3000, 10, 45, 0);
    idle(LATENCY + 1);

    for (int phase = 0; phase < 12; phase++) begin
      apply_cfg(random_cfg());
      random_traffic(600, 20, 40, phase % 3 == 2 ? 2 : 0);
      idle(LATENCY + 1);
    end

    apply_cfg(default_cfg());
    random_traffic(2000, 0, 100, 1);
    idle(LATENCY + 1);

    checks++;
    if (due.size() != 0) fail($sformatf("%0d cycles of requests never checked", due.size()));
    for (int k = 0; k < 5; k++) begin
      $display("cal_nhr_hash_tb: kind %0d, %0d keys, %0d with a destination port", k, kinds[k],
               ported[k]);
      checks++;
      if (kinds[k] < 100) fail($sformatf("only %0d keys of kind %0d", kinds[k], k));
    end
    checks++;
    if (ported[1] < 100 || ported[2] < 100) fail("too few keys with ports");

    $display("cal_nhr_hash_tb: %s, %0d checks, %0d failed, %0d windows hashed",
             failures == 0 ? "PASS" : "FAIL", checks, failures, frames);
    if (failures != 0) $fatal(1, "hash unit test failed");
    $finish;
  end

endmodule
