// PROTECTION EVENT DRIVER

class cal_nhr_tb_prot_driver;
  virtual cal_nhr_tb_prot_if vif;

  // Knobs
  int event_per_mille;        // chance a lane fires in a cycle
  int groups[$];              // groups random events name, any group when empty

  // Events put on the lanes for the next edge
  bit [EVENT_LANES-1:0] lane_valid;
  int lane_group[EVENT_LANES];
  int queued_groups[$][$];    // events a test asks for, one list a cycle
  longint events;
  longint last_event_cycle;   // edge that took the latest event
  longint cycles_with_four;

  // Tell the model about the events the design took at this edge, then drive the next ones
  function void step(longint cycle, bit report, bit drive);
    bit [EVENT_LANES-1:0] valid = '0;
    logic [39:0] group = '0;
    int asked[$];
    if (report) begin
      for (int lane = 0; lane < EVENT_LANES; lane++)
        if (lane_valid[lane]) begin
          cal_nhr_ref_event(32'(lane_group[lane]), 32'(cycle));
          events++;
          last_event_cycle = cycle;
        end
      if (lane_valid == '1) cycles_with_four++;
    end
    lane_valid = '0;

    if (drive && queued_groups.size() > 0) begin
      asked = queued_groups.pop_front();
      foreach (asked[i]) if (i < EVENT_LANES && asked[i] >= 0) begin
        valid[i] = 1'b1;
        lane_group[i] = asked[i];
      end
    end else if (drive && event_per_mille > 0) begin
      for (int lane = 0; lane < EVENT_LANES; lane++)
        if ($urandom_range(999) < event_per_mille) begin
          valid[lane] = 1'b1;
          lane_group[lane] = groups.size() > 0 ? groups[$urandom_range(groups.size() - 1)] :
                                                 $urandom_range(PROT_GROUPS - 1);
        end
    end
    for (int lane = 0; lane < EVENT_LANES; lane++) group[10*lane+:10] = 10'(lane_group[lane]);
    lane_valid = valid;
    vif.driver_cb.valid <= valid;
    vif.driver_cb.group <= group;
  endfunction

  // Events in the next cycle, one group a lane, -1 for an idle lane
  function void fire(int lanes[$]);
    queued_groups.push_back(lanes);
  endfunction

  function bit busy();
    return queued_groups.size() > 0 || lane_valid != '0;
  endfunction
endclass
