// Unit testbench of the resolver lookup and protection state against a table and protection model.
module cal_nhr_lookup_tb
  import cal_nhr_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 4096,
    parameter int unsigned BUCKETS    = 4096,
    parameter int unsigned PATHS      = 2048
);

  localparam int unsigned CTRL_WORDS = NH_ENTRIES / 8;
  localparam int unsigned SWEEP_LENGTH = (CTRL_WORDS > BUCKETS) ?
      ((CTRL_WORDS > PATHS) ? CTRL_WORDS : PATHS) : ((BUCKETS > PATHS) ? BUCKETS : PATHS);
  localparam int unsigned REQ_TO_RESULT = 13;  // request cycle to first visible result
  localparam int unsigned REQ_TO_SELECT = 11;
  localparam int unsigned EVENT_TO_SELECT = 2;
  localparam int unsigned LAND_MAX = 48;  // accepted write to landed in every table
  localparam int unsigned IN_FLIGHT_MAX = NHR_FRAMES_MAX;
  localparam int unsigned HISTORY = 4096;  // cycles of protection and sweep state kept
  // Longest wait in a key FIFO that the tests allow, behind earlier frames and write slots
  localparam int unsigned QUEUE_SLACK = 64;
  localparam int unsigned WORK_NH = 64;
  localparam int unsigned WORK_BUCKETS = 256;
  localparam int unsigned WORK_PATHS = 32;
  localparam int unsigned WORK_GROUPS = 8;

  logic   clk = 1'b0;
  logic   rst;
  longint cycle;

  always #5 clk = !clk;

  always_ff @(posedge clk) begin
    cycle <= (rst === 1'b1) ? 0 : cycle + 1;
  end

  // DUT
  cal_nhr_req_if req_bus ();
  cal_nhr_result_if result_bus ();
  cal_epoch_if epoch_bus ();
  cal_nhr_wr_if wr0_bus ();
  cal_nhr_wr_if wr1_bus ();
  cal_nhr_prot_if prot_bus ();
  logic [PROT_LANES-1:0] prot_valid;
  logic [PROT_LANES-1:0][GROUP_W-1:0] prot_group;

  cal_nhr_lookup #(
      .NH_ENTRIES(NH_ENTRIES),
      .BUCKETS   (BUCKETS),
      .PATHS     (PATHS)
  ) u_lookup (
      .clk   (clk),
      .rst   (rst),
      .req   (req_bus.snk),
      .result(result_bus.src),
      .epoch (epoch_bus.sched),
      .wr0   (wr0_bus.ram),
      .wr1   (wr1_bus.ram),
      .prot  (prot_bus.pipe)
  );

  cal_nhr_prot u_prot (
      .clk       (clk),
      .rst       (rst),
      .prot_valid(prot_valid),
      .prot_group(prot_group),
      .prot      (prot_bus.prot)
  );

  // Write ports as arrays, so that loops can index them
  logic [1:0] wr_valid;
  nhr_wr_t [1:0] wr_data;
  logic wr_sweep;
  logic [1:0] wr_ready;
  logic [1:0] wr_idle;

  assign wr0_bus.valid = wr_valid[0];
  assign wr0_bus.wr = wr_data[0];
  assign wr0_bus.sweep = wr_sweep;
  assign wr1_bus.valid = wr_valid[1];
  assign wr1_bus.wr = wr_data[1];
  assign wr1_bus.sweep = wr_sweep;
  assign wr_ready = {wr1_bus.ready, wr0_bus.ready};
  assign wr_idle = {wr1_bus.idle, wr0_bus.idle};

  // TEST SETTINGS
  string test_name;
  int unsigned frames_target;
  int errors;
  int checked;
  int ambiguous;
  int cause_seen[8];
  int backup_seen;
  int phase_start;  // frames checked before the test's own phase

  // Knobs, changed by the test phases
  int req_rate;  // percent of cycles with requests
  int write_rate;  // percent of cycles with a new write
  int prot_rate;  // percent of cycles with protection traffic
  int pop_rate;  // percent of cycles in which the output pops
  bit exact_latency;  // every result must appear exactly REQ_TO_RESULT cycles after its request
  bit sweep;
  bit traffic_on;

  // TABLE MODEL
  // Each entry keeps every value written to it in one replica, with the cycle the write was taken.
  typedef struct {
    longint      cycle;
    logic [77:0] value;
  } record_t;

  record_t ctrl_hist[2][CTRL_WORDS][$];
  record_t slot_hist[2][2][NH_ENTRIES][$];
  record_t bucket_hist[2][BUCKETS][$];
  record_t path_hist[2][PATHS][$];

  // Values an entry may show to reads made from cycle first to cycle last
  function automatic void candidates(ref record_t hist[$], input longint first, input longint last,
                                     ref logic [77:0] values[$]);
    values.delete();
    if (hist.size() == 0) begin
      values.push_back('0);
      return;
    end
    for (int i = -1; i < hist.size(); i++) begin
      longint taken;
      longint next_taken;
      logic [77:0] value;
      taken = (i < 0) ? -1000000 : hist[i].cycle;
      value = (i < 0) ? '0 : hist[i].value;
      next_taken = (i + 1 < hist.size()) ? hist[i+1].cycle : 64'h7fff_ffff_ffff;
      if (taken <= last && !(next_taken + LAND_MAX <= first)) begin
        values.push_back(value);
      end
    end
  endfunction

  // Drop records that no frame still waiting for its result can see
  longint oldest_request;

  function automatic void prune(ref record_t hist[$], input longint oldest);
    while (hist.size() > 1 && hist[1].cycle + LAND_MAX < oldest) begin
      void'(hist.pop_front());
    end
  endfunction

  // PROTECTION MODEL
  logic [GROUPS-1:0] model_down;
  logic [GROUPS-1:0] model_flags;
  logic [GROUPS-1:0] down_hist[HISTORY];  // state after the events of each cycle
  logic sweep_hist[HISTORY];

  // RESOLUTION MODEL
  typedef struct packed {
    nhr_cause_e        cause;
    logic              backup;
    logic [DEST_W-1:0] dest;
    logic [ADJ_W-1:0]  adj;
  } outcome_t;

  function automatic outcome_t drop(nhr_cause_e cause);
    outcome_t o;
    o = '0;
    o.cause = cause;
    return o;
  endfunction

  // Outcome of one frame for one choice of table contents and protection state
  function automatic outcome_t resolve_path(nhr_path_t path, logic [GROUPS-1:0] down);
    outcome_t o;
    o = '0;
    if (!path.primary.valid) return drop(NCAUSE_PATH_INVALID);
    if (!down[path.primary.group]) begin
      o.dest = path.primary.dest;
      o.adj  = path.primary.adj;
      return o;
    end
    if (path.backup.valid && !down[path.backup.group]) begin
      o.backup = 1'b1;
      o.dest   = path.backup.dest;
      o.adj    = path.backup.adj;
      return o;
    end
    return drop(NCAUSE_PATH_DOWN);
  endfunction

  // Every outcome the specification allows for a frame requested in cycle requested and first
  // visible in cycle visible
  function automatic void expected(input int pipe, input nhr_req_t r, input longint requested,
                                   input longint visible, ref outcome_t allowed[$]);
    logic [77:0] ctrl_values[$];
    logic [77:0] slot_values[$];
    logic [77:0] bucket_values[$];
    logic [77:0] path_values[$];
    longint first;
    longint last;
    longint select_last;
    bit swept;
    bit unswept;
    allowed.delete();
    first = requested + 1;
    last  = visible - (REQ_TO_RESULT - 1);
    if (last > requested + REQ_TO_RESULT + QUEUE_SLACK)
      last = requested + REQ_TO_RESULT + QUEUE_SLACK;
    select_last = visible - 2;
    if (select_last > requested + REQ_TO_SELECT + QUEUE_SLACK) begin
      select_last = requested + REQ_TO_SELECT + QUEUE_SLACK;
    end
    if (32'(r.nh) >= NH_ENTRIES) begin
      allowed.push_back(drop(NCAUSE_NH_RANGE));
      return;
    end
    swept   = 1'b0;
    unswept = 1'b0;
    for (longint c = first; c <= last; c++) begin
      if (sweep_hist[c%HISTORY]) swept = 1'b1;
      else unswept = 1'b1;
    end
    if (swept) allowed.push_back(drop(NCAUSE_NH_MISS));
    if (!unswept) return;
    candidates(ctrl_hist[pipe][r.nh/8], first, last, ctrl_values);
    foreach (ctrl_values[ci]) begin
      cal_pkg::cal_ctrl_t entry;
      logic use_new;
      logic num;
      entry = ctrl_values[ci][4*(r.nh%8)+:4];
      use_new = entry.pend && (entry.tag == r.epoch);
      num = use_new ? !entry.sel : entry.sel;
      if (!use_new && !entry.live) begin
        allowed.push_back(drop(NCAUSE_NH_MISS));
        continue;
      end
      candidates(slot_hist[pipe][num][r.nh], first, last, slot_values);
      foreach (slot_values[si]) begin
        nhr_slot_t   slot;
        int unsigned path_index;
        slot = slot_values[si][NHR_SLOT_W-1:0];
        if (slot.kind == SLOT_PATH) begin
          path_index = slot.index;
          path_values.delete();
          if (path_index >= PATHS) begin
            allowed.push_back(drop(NCAUSE_PATH_INVALID));
            continue;
          end
          candidates(path_hist[pipe][path_index], first, last, path_values);
          foreach (path_values[pi]) begin
            for (longint s = requested + REQ_TO_SELECT; s <= select_last; s++) begin
              allowed.push_back(resolve_path(
                                nhr_path_t'(path_values[pi]), down_hist[(s-EVENT_TO_SELECT)%HISTORY]
                                ));
            end
          end
        end else if (slot.kind == SLOT_GROUP) begin
          int unsigned size;
          int unsigned bucket_index;
          if (slot.k > K_MAX) begin
            allowed.push_back(drop(NCAUSE_BUCKET_INVALID));
            continue;
          end
          size = 1 << slot.k;
          if ((slot.index % size) != 0 || slot.index + size > BUCKETS) begin
            allowed.push_back(drop(NCAUSE_BUCKET_INVALID));
            continue;
          end
          bucket_index = slot.index + (r.hash % size);
          candidates(bucket_hist[pipe][bucket_index], first, last, bucket_values);
          foreach (bucket_values[bi]) begin
            nhr_bucket_t bucket;
            bucket = bucket_values[bi][$bits(nhr_bucket_t)-1:0];
            if (!bucket.valid) begin
              allowed.push_back(drop(NCAUSE_BUCKET_INVALID));
              continue;
            end
            if (bucket.path >= PATHS) begin
              allowed.push_back(drop(NCAUSE_PATH_INVALID));
              continue;
            end
            candidates(path_hist[pipe][bucket.path], first, last, path_values);
            foreach (path_values[pi]) begin
              for (longint s = requested + REQ_TO_SELECT; s <= select_last; s++) begin
                allowed.push_back(
                    resolve_path(
                    nhr_path_t'(path_values[pi]), down_hist[(s-EVENT_TO_SELECT)%HISTORY]));
              end
            end
          end
        end else begin
          allowed.push_back(drop(NCAUSE_NH_MISS));
        end
      end
    end
  endfunction

  // STIMULUS: REQUESTS
  nhr_req_t sent[longint];  // requests not yet checked, by number
  longint sent_cycle[longint];
  longint seen_cycle[longint];
  longint next_seq;
  longint next_result;

  function automatic logic [15:0] random_nh();
    int pick;
    pick = $urandom_range(99);
    if (pick < 88) return 16'($urandom_range(WORK_NH - 1));
    if (pick < 94) return 16'($urandom_range(NH_ENTRIES - 1));
    return 16'($urandom_range(65535, NH_ENTRIES));
  endfunction

  function automatic nhr_req_t random_req(longint seq);
    nhr_req_t r;
    r.seq   = 32'(seq);
    r.epoch = 1'($urandom_range(1));
    r.nh    = random_nh();
    r.hash  = $urandom();
    return r;
  endfunction

  // STIMULUS: WRITES
  nhr_wr_t pending[2][$];

  function automatic nhr_slot_t random_slot();
    nhr_slot_t slot;
    int pick;
    pick = $urandom_range(99);
    slot = '0;
    if (pick < 45) begin
      slot.kind = SLOT_PATH;
      slot.index = ($urandom_range(9) == 0) ? 16'($urandom_range(65535, PATHS)) :
          16'($urandom_range(WORK_PATHS - 1));
      slot.k = 4'($urandom_range(15));
    end else if (pick < 85) begin
      int k;
      slot.kind = SLOT_GROUP;
      k = ($urandom_range(14) == 0) ? $urandom_range(15, 13) : $urandom_range(4);
      slot.k = 4'(k);
      slot.index = 16'(($urandom_range(WORK_BUCKETS - 1) >> k) << k);
      case ($urandom_range(
          19
      ))
        0: slot.index = slot.index | 16'(1);
        1: slot.index = 16'(BUCKETS + (($urandom_range(255) >> k) << k));
        2: slot.index = 16'(BUCKETS - (1 << k) + 1);
        default: ;
      endcase
    end else if (pick < 95) begin
      slot.kind  = SLOT_DROP;
      slot.index = 16'($urandom());
    end else begin
      slot.kind  = 2'd3;
      slot.index = 16'($urandom_range(WORK_PATHS - 1));
    end
    return slot;
  endfunction

  function automatic nhr_hop_t random_hop(int valid_percent);
    nhr_hop_t hop;
    hop.valid = ($urandom_range(99) < valid_percent);
    hop.group = ($urandom_range(19) == 0) ? GROUP_W'($urandom()) :
        GROUP_W'($urandom_range(WORK_GROUPS - 1));
    hop.adj = ADJ_W'($urandom());
    hop.dest = DEST_W'($urandom());
    return hop;
  endfunction

  function automatic nhr_wr_t random_write();
    nhr_wr_t w;
    w = '0;
    while (!(w.ctrl_we || w.slot_we || w.bucket_we || w.path_we)) begin
      w.ctrl_we   = ($urandom_range(3) == 0);
      w.slot_we   = ($urandom_range(2) == 0);
      w.bucket_we = ($urandom_range(2) == 0);
      w.path_we   = ($urandom_range(3) == 0);
    end
    w.nh_index = 16'($urandom_range(WORK_NH - 1));
    for (int n = 0; n < 8; n++) begin
      w.ctrl[n].live = ($urandom_range(9) < 8);
      w.ctrl[n].pend = ($urandom_range(9) < 3);
      w.ctrl[n].tag  = 1'($urandom_range(1));
      w.ctrl[n].sel  = 1'($urandom_range(1));
    end
    w.slot_num = 1'($urandom_range(1));
    w.slot = random_slot();
    w.bucket_index = 16'($urandom_range(WORK_BUCKETS - 1));
    w.bucket.valid = ($urandom_range(99) < 85);
    w.bucket.path = ($urandom_range(19) == 0) ? 16'($urandom_range(65535, PATHS)) :
        16'($urandom_range(WORK_PATHS - 1));
    w.path_index = 16'($urandom_range(WORK_PATHS - 1));
    w.path.primary = random_hop(90);
    w.path.backup = random_hop(60);
    return w;
  endfunction

  function automatic void record_write(int replica, nhr_wr_t w, longint now);
    record_t rec;
    rec.cycle = now;
    if (w.ctrl_we) begin
      rec.value = 78'(w.ctrl);
      ctrl_hist[replica][w.nh_index/8].push_back(rec);
      prune(ctrl_hist[replica][w.nh_index/8], oldest_request);
    end
    if (w.slot_we) begin
      rec.value = 78'(w.slot);
      slot_hist[replica][w.slot_num][w.nh_index].push_back(rec);
      prune(slot_hist[replica][w.slot_num][w.nh_index], oldest_request);
    end
    if (w.bucket_we) begin
      rec.value = 78'(w.bucket);
      bucket_hist[replica][w.bucket_index].push_back(rec);
      prune(bucket_hist[replica][w.bucket_index], oldest_request);
    end
    if (w.path_we) begin
      rec.value = 78'(w.path);
      path_hist[replica][w.path_index].push_back(rec);
      prune(path_hist[replica][w.path_index], oldest_request);
    end
  endfunction

  // Reset the model to the state after reset and sweep: every entry zero
  function automatic void clear_model();
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < CTRL_WORDS; i++) ctrl_hist[r][i].delete();
      for (int i = 0; i < BUCKETS; i++) bucket_hist[r][i].delete();
      for (int i = 0; i < PATHS; i++) path_hist[r][i].delete();
      for (int i = 0; i < NH_ENTRIES; i++) begin
        slot_hist[r][0][i].delete();
        slot_hist[r][1][i].delete();
      end
      pending[r].delete();
    end
    sent.delete();
    sent_cycle.delete();
    seen_cycle.delete();
    next_seq = 0;
    next_result = 0;
  endfunction

  // DRIVE
  // Inputs change one time unit after the edge, outputs are sampled just before it.
  logic cmd_valid;
  logic cmd_up;
  logic [GROUP_W-1:0] cmd_group;
  logic clear_valid;
  logic [$clog2(PROT_WINDOWS)-1:0] clear_window;
  logic [31:0] clear_mask;
  logic [1:0] pop;

  assign prot_bus.cmd_valid = cmd_valid;
  assign prot_bus.cmd_up = cmd_up;
  assign prot_bus.cmd_group = cmd_group;
  assign prot_bus.clear_valid = clear_valid;
  assign prot_bus.clear_window = clear_window;
  assign prot_bus.clear_mask = clear_mask;
  assign result_bus.pop = pop;

  function automatic logic [GROUP_W-1:0] random_group();
    return ($urandom_range(9) == 0) ? GROUP_W'($urandom()) :
        GROUP_W'($urandom_range(WORK_GROUPS - 1));
  endfunction

  task automatic drive_cycle();
    longint in_flight;
    // requests, within the ingress limit on frames in flight
    req_bus.valid = '0;
    in_flight = next_seq - next_result;
    if (traffic_on && $urandom_range(99) < req_rate && in_flight + 2 <= IN_FLIGHT_MAX) begin
      int count;
      count = $urandom_range(2, 1);
      for (int lane = 0; lane < count; lane++) begin
        req_bus.valid[lane] = 1'b1;
        req_bus.req[lane] = random_req(next_seq);
        sent[next_seq] = req_bus.req[lane];
        sent_cycle[next_seq] = cycle;
        next_seq++;
      end
    end
    // writes, each replica on its own, so the two land in different cycles
    if (!sweep && $urandom_range(99) < write_rate) begin
      nhr_wr_t w;
      w = random_write();
      pending[0].push_back(w);
      pending[1].push_back(w);
    end
    wr_sweep = sweep;
    for (int r = 0; r < 2; r++) begin
      wr_valid[r] = 1'b0;
      if (pending[r].size() > 0 && wr_ready[r] && (sweep || $urandom_range(3) != 0)) begin
        wr_valid[r] = 1'b1;
        wr_data[r]  = pending[r][0];
      end
    end
    // protection
    prot_valid  = '0;
    cmd_valid   = 1'b0;
    clear_valid = 1'b0;
    if ($urandom_range(99) < prot_rate) begin
      for (int l = 0; l < PROT_LANES; l++) begin
        prot_valid[l] = ($urandom_range(3) == 0);
        prot_group[l] = random_group();
      end
    end
    if ($urandom_range(99) < prot_rate * 3) begin
      cmd_valid = 1'b1;
      cmd_up = ($urandom_range(3) != 0);
      cmd_group = random_group();
      // an event on the same group in the same cycle now and then
      if ($urandom_range(7) == 0) begin
        prot_valid[0] = 1'b1;
        prot_group[0] = cmd_group;
      end
    end
    if ($urandom_range(99) < prot_rate * 2) begin
      clear_valid  = 1'b1;
      clear_window = ($urandom_range(3) == 0) ? 5'($urandom()) : '0;
      clear_mask   = $urandom();
    end
    // output pops
    pop = '0;
    if ($urandom_range(99) < pop_rate) begin
      pop[0] = result_bus.valid[0];
      pop[1] = result_bus.valid[1] && (exact_latency || $urandom_range(3) != 0);
    end
  endtask

  // SAMPLE AND CHECK, just before the edge
  task automatic check_result(nhr_result_t res);
    outcome_t allowed[$];
    outcome_t got;
    longint seq;
    bit match;
    seq = longint'(res.seq);
    if (!sent.exists(seq)) begin
      $error("result %0d was never requested", seq);
      errors++;
      return;
    end
    if (cycle - sent_cycle[seq] > HISTORY - REQ_TO_SELECT - QUEUE_SLACK) begin
      $error("frame %0d waited %0d cycles, past the history the model keeps", seq,
             cycle - sent_cycle[seq]);
      errors++;
    end
    expected(seq % 2, sent[seq], sent_cycle[seq], seen_cycle[seq], allowed);
    got.cause = res.cause;
    got.backup = res.backup;
    got.dest = res.dest;
    got.adj = res.adj;
    match = 1'b0;
    foreach (allowed[i]) begin
      if (allowed[i].cause == got.cause &&
          (got.cause != NCAUSE_NONE || (allowed[i].backup == got.backup &&
           allowed[i].dest == got.dest && allowed[i].adj == got.adj))) begin
        match = 1'b1;
      end
    end
    if (allowed.size() > 1) ambiguous++;
    if (!match) begin
      $error(
          "frame %0d nh %0h epoch %0d hash %0h: got cause %0d backup %0d dest %0h adj %0h, %0d outcomes allowed, first cause %0d dest %0h",
          seq, sent[seq].nh, sent[seq].epoch, sent[seq].hash, got.cause, got.backup, got.dest,
          got.adj, allowed.size(), allowed.size() ? allowed[0].cause : 0,
          allowed.size() ? allowed[0].dest : 0);
      errors++;
    end
    cause_seen[got.cause]++;
    if (got.cause == NCAUSE_NONE && got.backup) backup_seen++;
    checked++;
    sent.delete(seq);
    sent_cycle.delete(seq);
    seen_cycle.delete(seq);
  endtask

  task automatic sample_cycle();
    logic [GROUPS-1:0] events_now;
    logic expect_refused;
    // results: note when each is first visible, check the popped ones in order
    for (int lane = 0; lane < 2; lane++) begin
      if (result_bus.valid[lane]) begin
        longint seq;
        seq = longint'(result_bus.result[lane].seq);
        if (sent_cycle.exists(seq) && !seen_cycle.exists(seq)) begin
          seen_cycle[seq] = cycle;
          if (cycle - sent_cycle[seq] < REQ_TO_RESULT) begin
            $error("frame %0d visible %0d cycles after its request", seq, cycle - sent_cycle[seq]);
            errors++;
          end
          if (exact_latency && cycle - sent_cycle[seq] != REQ_TO_RESULT) begin
            $error("frame %0d visible %0d cycles after its request, not %0d", seq,
                   cycle - sent_cycle[seq], REQ_TO_RESULT);
            errors++;
          end
        end
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (pop[lane] && result_bus.valid[lane] && (lane == 0 || pop[0])) begin
        if (longint'(result_bus.result[lane].seq) != next_result) begin
          $error("result %0d out of order, expected %0d", result_bus.result[lane].seq, next_result);
          errors++;
        end
        check_result(result_bus.result[lane]);
        next_result++;
      end
    end
    // protection model, written from the event and command rules
    events_now = '0;
    for (int l = 0; l < PROT_LANES; l++) begin
      if (prot_valid[l]) events_now[prot_group[l]] = 1'b1;
    end
    expect_refused = cmd_valid && cmd_up && (model_flags[cmd_group] || events_now[cmd_group]);
    if (prot_bus.cmd_refused !== expect_refused) begin
      $error("cmd_refused %0b, expected %0b for UP %0b on group %0d", prot_bus.cmd_refused,
             expect_refused, cmd_up, cmd_group);
      errors++;
    end
    if (prot_bus.events !== 3'($countones(prot_valid))) begin
      $error("events %0d for %0d lanes", prot_bus.events, $countones(prot_valid));
      errors++;
    end
    if (prot_bus.flags !== model_flags) begin
      $error("event flags differ from the model");
      errors++;
    end
    if (cycle >= 2 && prot_bus.down !== down_hist[(cycle-EVENT_TO_SELECT)%HISTORY]) begin
      $error("down bits at the pipes differ from the model two cycles back");
      errors++;
    end
    if (cmd_valid && !cmd_up) model_down[cmd_group] = 1'b1;
    if (cmd_valid && cmd_up && !expect_refused) model_down[cmd_group] = 1'b0;
    model_down = model_down | events_now;
    if (clear_valid) begin
      for (int b = 0; b < 32; b++) begin
        if (clear_mask[b]) model_flags[clear_window*32+b] = 1'b0;
      end
    end
    model_flags = model_flags | events_now;
    down_hist[cycle%HISTORY] = model_down;
    sweep_hist[cycle%HISTORY] = sweep;
    // writes taken this cycle
    oldest_request = sent_cycle.exists(next_result) ? sent_cycle[next_result] : cycle;
    for (int r = 0; r < 2; r++) begin
      if (wr_valid[r] && wr_ready[r]) begin
        record_write(r, pending[r][0], cycle);
        void'(pending[r].pop_front());
      end
    end
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) begin
      #1;
      drive_cycle();
      @(negedge clk);
      sample_cycle();
      @(posedge clk);
    end
  endtask

  // RESET AND SWEEP
  task automatic reset_and_sweep();
    rst = 1'b1;
    write_rate = 0;
    traffic_on = 1'b0;
    sweep = 1'b1;
    req_bus.valid = '0;
    prot_valid = '0;
    cmd_valid = 1'b0;
    clear_valid = 1'b0;
    pop = '0;
    wr_valid = '0;
    wr_sweep = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    rst = 1'b0;
    clear_model();
    model_down  = '1;
    model_flags = '0;
    for (int i = 0; i < HISTORY; i++) begin
      down_hist[i]  = '1;
      sweep_hist[i] = 1'b1;
    end
    // The sweep zeroes a control word, a bucket and a path in one write, with traffic running
    traffic_on = 1'b1;
    req_rate   = 20;
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < SWEEP_LENGTH; i++) begin
        nhr_wr_t w;
        w = '0;
        w.ctrl_we = (i < CTRL_WORDS);
        w.nh_index = 16'(i * 8);
        w.bucket_we = (i < BUCKETS);
        w.bucket_index = 16'(i);
        w.path_we = (i < PATHS);
        w.path_index = 16'(i);
        pending[r].push_back(w);
      end
    end
    @(posedge clk);
    while (pending[0].size() > 0 || pending[1].size() > 0 || wr_idle != 2'b11) begin
      run_cycles(1);
    end
    // Sweep writes are not recorded: the model starts every entry at zero
    clear_model_tables();
    sweep = 1'b0;
  endtask

  function automatic void clear_model_tables();
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < CTRL_WORDS; i++) ctrl_hist[r][i].delete();
      for (int i = 0; i < BUCKETS; i++) bucket_hist[r][i].delete();
      for (int i = 0; i < PATHS; i++) path_hist[r][i].delete();
      for (int i = 0; i < NH_ENTRIES; i++) begin
        slot_hist[r][0][i].delete();
        slot_hist[r][1][i].delete();
      end
    end
  endfunction

  // Slots first, because the sweep clears only the control words, then buckets and paths, then the
  // control words that make the entries live
  task automatic fill_working_set();
    nhr_wr_t w;
    for (int i = 0; i < WORK_NH; i++) begin
      for (int s = 0; s < 2; s++) begin
        w = random_write();
        w.ctrl_we = 1'b0;
        w.slot_we = 1'b1;
        w.slot_num = 1'(s);
        w.nh_index = 16'(i);
        w.bucket_we = 1'b0;
        w.path_we = 1'b0;
        pending[0].push_back(w);
        pending[1].push_back(w);
      end
    end
    for (int i = 0; i < WORK_BUCKETS; i++) begin
      w = random_write();
      w.ctrl_we = 1'b0;
      w.slot_we = 1'b0;
      w.bucket_we = 1'b1;
      w.bucket_index = 16'(i);
      w.path_we = (i < WORK_PATHS);
      w.path_index = 16'(i);
      pending[0].push_back(w);
      pending[1].push_back(w);
    end
    for (int i = 0; i < WORK_NH; i += 8) begin
      w = random_write();
      w.ctrl_we = 1'b1;
      w.slot_we = 1'b0;
      w.nh_index = 16'(i);
      w.bucket_we = 1'b0;
      w.path_we = 1'b0;
      pending[0].push_back(w);
      pending[1].push_back(w);
    end
  endtask

  task automatic drain();
    int guard;
    req_rate = 0;
    write_rate = 0;
    pop_rate = 100;
    guard = 0;
    while ((next_result != next_seq || pending[0].size() > 0 || pending[1].size() > 0) &&
           guard < 2000) begin
      run_cycles(1);
      guard++;
    end
    if (next_result != next_seq) begin
      $error("%0d frames never returned a result", next_seq - next_result);
      errors++;
    end
  endtask

  // Bring the working groups up, with no events in flight
  task automatic bring_groups_up();
    int saved;
    saved = prot_rate;
    prot_rate = 0;
    run_cycles(2);
    for (int g = 0; g < WORK_GROUPS; g++) begin
      #1;
      drive_cycle();
      clear_valid  = 1'b1;
      clear_window = '0;
      clear_mask   = '1;
      @(negedge clk);
      sample_cycle();
      @(posedge clk);
      #1;
      drive_cycle();
      cmd_valid = 1'b1;
      cmd_up = 1'b1;
      cmd_group = GROUP_W'(g);
      @(negedge clk);
      sample_cycle();
      @(posedge clk);
    end
    prot_rate = saved;
  endtask

  // TESTS
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("frames=%d", frames_target)) frames_target = 20000;
    errors = 0;
    checked = 0;
    ambiguous = 0;
    backup_seen = 0;
    foreach (cause_seen[i]) cause_seen[i] = 0;
    exact_latency = 1'b0;
    req_rate = 60;
    write_rate = 0;
    prot_rate = 0;
    pop_rate = 100;
    rst = 1'b1;
    cycle = 0;

    reset_and_sweep();
    bring_groups_up();

    // Fill the working set, every entry once, while traffic runs
    fill_working_set();
    req_rate = 50;
    while (pending[0].size() > 0 || pending[1].size() > 0) run_cycles(1);
    write_rate = 20;
    run_cycles(1000);
    phase_start = checked;

    case (test_name)
      "latency": begin
        // No writes and no output stall: every result appears exactly on time
        write_rate = 0;
        drain();
        exact_latency = 1'b1;
        req_rate = 80;
        prot_rate = 10;
        pop_rate = 100;
        while (checked < phase_start + frames_target) run_cycles(100);
        drain();
      end
      "protection": begin
        write_rate = 2;
        req_rate   = 70;
        prot_rate  = 15;
        while (checked < phase_start + frames_target) run_cycles(100);
        drain();
      end
      "reset": begin
        write_rate = 10;
        req_rate   = 70;
        prot_rate  = 5;
        pop_rate   = 70;
        run_cycles(1500);
        // reset under traffic, then the sweep clears the tables again
        reset_and_sweep();
        bring_groups_up();
        fill_working_set();
        while (pending[0].size() > 0 || pending[1].size() > 0) run_cycles(1);
        write_rate = 40;
        run_cycles(2000);
        write_rate = 10;
        while (checked < phase_start + frames_target) run_cycles(100);
        drain();
      end
      default: begin
        // Writes, protection traffic and output backpressure mixed, with stalls that fill the FIFOs
        prot_rate = 5;
        while (checked < phase_start + frames_target) begin
          write_rate = $urandom_range(30);
          req_rate   = $urandom_range(100, 30);
          pop_rate   = ($urandom_range(4) == 0) ? 0 : $urandom_range(100, 50);
          run_cycles(200);
        end
        drain();
      end
    endcase

    $display("test %s: %0d frames checked, %0d with more than one allowed outcome", test_name,
             checked, ambiguous);
    $display(
        "causes: none %0d contract %0d nh_range %0d nh_miss %0d bucket_invalid %0d path_invalid %0d path_down %0d, backup %0d",
        cause_seen[0], cause_seen[1], cause_seen[2], cause_seen[3], cause_seen[4], cause_seen[5],
        cause_seen[6], backup_seen);
    if (checked < phase_start + frames_target) begin
      $error("only %0d frames checked", checked);
      errors++;
    end
    for (int c = 0; c <= 6; c++) begin
      if (c != NCAUSE_CONTRACT && cause_seen[c] == 0) begin
        $error("no frame with cause %0d", c);
        errors++;
      end
    end
    if (backup_seen == 0) begin
      $error("no frame took a backup");
      errors++;
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
