// OUTPUT MONITOR

class cal_tb_out_monitor;
  virtual cal_tb_out_if vif;
  cal_tb_scoreboard scoreboard;
  bit punt;
  string name;
  int fd;                     // output frames for the label stack check

  cal_tb_out_frame open;
  longint beats;
  longint stalled;            // cycles with a beat held by ready low
  longint frames;
  longint cut_by_reset;
  longint last_transfer;

  function new(string name, bit punt);
    this.name = name;
    this.punt = punt;
  endfunction

  function void rule(string text);
    scoreboard.fail($sformatf("%s output rule: %s", name, text));
  endfunction

  function void sample(longint cycle);
    logic [3:0] valid = vif.monitor_cb.valid;
    logic [3:0] start = vif.monitor_cb.start;
    logic [3:0] eop = vif.monitor_cb.eop;
    logic [19:0] empty = vif.monitor_cb.empty;
    logic [3:0] error = vif.monitor_cb.error;
    logic [7:0] port = vif.monitor_cb.port;
    logic [1023:0] data = vif.monitor_cb.data;
    int count;

    if (vif.monitor_cb.rst) begin
      if (open != null) cut_by_reset++;
      open = null;
      return;
    end
    if (valid == '0) return;
    if (!vif.monitor_cb.ready) begin
      stalled++;
      return;
    end
    beats++;
    last_transfer = cycle;
    if ($countones(valid & start) > 2) rule($sformatf("%0d starts in one beat", $countones(valid & start)));

    // Metadata only on start segments, and no TTL without ttl_valid
    for (int s = 0; s < SEGMENTS; s++) begin
      if (!(valid[s] && start[s]) && (vif.monitor_cb.nh[16*s+:16] != 0 || vif.monitor_cb.ttl[8*s+:8] != 0
                                      || vif.monitor_cb.ttl_valid[s] || vif.monitor_cb.cause[4*s+:4] != 0))
        rule($sformatf("metadata on segment %0d, which is not a start", s));
      else if (!vif.monitor_cb.ttl_valid[s] && vif.monitor_cb.ttl[8*s+:8] != 0)
        rule($sformatf("ttl %0d in segment %0d without ttl_valid", vif.monitor_cb.ttl[8*s+:8], s));
    end

    for (int s = 0; s < SEGMENTS; s++) begin
      // Invalid segments may sit inside a frame, as on the input
      if (!valid[s]) continue;
      if (start[s]) begin
        if (open != null) rule($sformatf("start in segment %0d inside an open frame", s));
        open = new();
        open.start_cycle = cycle;
        open.port = port[2*s+:2];
        open.nh = vif.monitor_cb.nh[16*s+:16];
        open.ttl = vif.monitor_cb.ttl[8*s+:8];
        open.ttl_valid = vif.monitor_cb.ttl_valid[s];
        open.cause = vif.monitor_cb.cause[4*s+:4];
      end else if (open == null) begin
        rule($sformatf("valid segment %0d without start outside a frame", s));
        continue;
      end
      if (!eop[s] && empty[5*s+:5] != 0) rule($sformatf("nonzero empty without end in segment %0d", s));
      if (!eop[s] && error[s]) rule($sformatf("error without end in segment %0d", s));
      count = eop[s] ? SEGMENT_BYTES - int'(empty[5*s+:5]) : SEGMENT_BYTES;
      for (int i = 0; i < count; i++) open.data.push_back(data[256*s+8*i+:8]);
      if (eop[s]) begin
        open.error = error[s];
        open.end_cycle = cycle;
        frames++;
        scoreboard.observe(open, punt);
        open = null;
      end
    end
  endfunction
endclass

// READY DRIVER

class cal_tb_ready_driver;
  virtual cal_tb_out_if vif;
  int ready_percent = 100;
  int stall_per_mille;        // chance a cycle starts a long stall
  int stall_min = 200;
  int stall_max = 2000;
  int stall_left;

  task step();
    bit ready;
    if (stall_left > 0) begin
      stall_left--;
      ready = 0;
    end else if ($urandom_range(999) < stall_per_mille) begin
      stall_left = $urandom_range(stall_max, stall_min);
      ready = 0;
    end else begin
      ready = $urandom_range(99) < ready_percent;
    end
    vif.ready_cb.ready <= ready;
  endtask

  function void release_all();
    ready_percent = 100;
    stall_per_mille = 0;
    stall_left = 0;
  endfunction
endclass
