// OUTPUT MONITOR

class cal_nhr_tb_monitor;
  virtual cal_nhr_tb_out_if vif;
  cal_nhr_tb_scoreboard scoreboard;

  cal_nhr_tb_out_frame open;
  longint beats;
  longint stalled;            // cycles with a beat held by out_ready low
  longint frames;
  longint cut_by_reset;
  longint last_transfer;
  longint ends_in_beat[5];    // beats by the number of frame ends they carry

  function void rule(string text);
    scoreboard.fail($sformatf("output rule: %s", text));
  endfunction

  function void sample(longint cycle);
    logic [3:0] valid = vif.monitor_cb.valid;
    logic [3:0] start = vif.monitor_cb.start;
    logic [3:0] eop = vif.monitor_cb.eop;
    logic [19:0] empty = vif.monitor_cb.empty;
    logic [3:0] error = vif.monitor_cb.error;
    logic [7:0] port = vif.monitor_cb.port;
    logic [1023:0] data = vif.monitor_cb.data;
    logic [47:0] dest = vif.monitor_cb.dest;
    logic [63:0] adj = vif.monitor_cb.adj;
    logic [3:0] backup = vif.monitor_cb.backup;
    logic [31:0] ttl = vif.monitor_cb.ttl;
    logic [3:0] ttl_valid = vif.monitor_cb.ttl_valid;
    int count;
    int ends = 0;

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

    // Metadata only on start segments
    for (int s = 0; s < SEGMENTS; s++)
      if (!(valid[s] && start[s]) && (dest[12*s+:12] != 0 || adj[16*s+:16] != 0 || backup[s] || ttl[8*s+:8] != 0
                                      || ttl_valid[s]))
        rule($sformatf("metadata on segment %0d, which is not a start", s));

    for (int s = 0; s < SEGMENTS; s++) begin
      if (!valid[s]) continue;
      if (start[s]) begin
        if (open != null) rule($sformatf("start in segment %0d inside an open frame", s));
        open = new();
        open.start_cycle = cycle;
        open.port = port[2*s+:2];
        open.dest = dest[12*s+:12];
        open.adj = adj[16*s+:16];
        open.backup = backup[s];
        open.ttl = ttl[8*s+:8];
        open.ttl_valid = ttl_valid[s];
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
        ends++;
        scoreboard.observe(open);
        open = null;
      end
    end
    ends_in_beat[ends]++;
  endfunction
endclass

// READY DRIVER

class cal_nhr_tb_ready_driver;
  virtual cal_nhr_tb_out_if vif;
  int ready_percent = 100;
  int stall_per_mille;        // chance a cycle starts a long stall
  int stall_min = 200;
  int stall_max = 2000;
  int stall_left;
  bit hold_low;               // a test holds the output back

  task step();
    bit ready;
    if (hold_low) begin
      ready = 0;
    end else if (stall_left > 0) begin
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
    hold_low = 0;
  endfunction
endclass
