// Protection state: one down bit and one event flag per protection group.
module cal_nhr_prot
  import cal_nhr_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst,
    input logic                [PROT_LANES-1:0]              prot_valid,
    input logic                [PROT_LANES-1:0][GROUP_W-1:0] prot_group,
          cal_nhr_prot_if.prot                               prot
);

  localparam int unsigned WINDOW_W = $clog2(PROT_WINDOWS);
  localparam int unsigned EVENTS_W = $clog2(PROT_LANES + 1);

  // REQUESTS PER GROUP
  logic [GROUPS-1:0] event_hit;
  logic [GROUPS-1:0] command_hit;
  logic [GROUPS-1:0] clear_hit;
  logic [GROUPS-1:0] up_taken;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      event_hit[g] = 1'b0;
      for (int l = 0; l < PROT_LANES; l++) begin
        event_hit[g] |= prot_valid[l] && (prot_group[l] == GROUP_W'(g));
      end
      command_hit[g] = prot.cmd_valid && (prot.cmd_group == GROUP_W'(g));
      clear_hit[g] = prot.clear_valid && (prot.clear_window == WINDOW_W'(g / 32)) &&
          prot.clear_mask[g%32];
      up_taken[g] = command_hit[g] && prot.cmd_up && !prot.flags[g];
    end
  end

  // UP REFUSAL
  // An event on the command's group in the same cycle counts as a set flag, so the event wins.
  logic command_event;

  always_comb begin
    command_event = 1'b0;
    for (int l = 0; l < PROT_LANES; l++) begin
      command_event |= prot_valid[l] && (prot_group[l] == prot.cmd_group);
    end
  end

  assign prot.cmd_refused = prot.cmd_valid && prot.cmd_up &&
      (prot.flags[prot.cmd_group] || command_event);

  // STATE
  // Every group is down after reset, because a reset of the resolver alone cannot know which links
  // failed before it.
  logic [GROUPS-1:0] down_state;

  always_ff @(posedge clk) begin
    if (rst) begin
      down_state <= '1;
      prot.flags <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        down_state[g] <= event_hit[g] || (command_hit[g] && !prot.cmd_up) ||
            (down_state[g] && !up_taken[g]);
        prot.flags[g] <= event_hit[g] || (prot.flags[g] && !clear_hit[g]);
      end
    end
  end

  // PIPE COPY
  // The pipes read a registered copy, so an event in cycle t reaches the select stage in t + 2.
  always_ff @(posedge clk) begin
    if (rst) begin
      prot.down <= '1;
    end else begin
      prot.down <= down_state;
    end
  end

  // EVENT COUNT
  always_comb begin
    prot.events = '0;
    for (int l = 0; l < PROT_LANES; l++) begin
      prot.events += EVENTS_W'(prot_valid[l]);
    end
  end

endmodule
