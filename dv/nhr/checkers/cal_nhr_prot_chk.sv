// Bound checker for the protection state: event and command rules, flags and the pipe copy.
module cal_nhr_prot_chk
  import cal_nhr_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst,
    input logic [          PROT_LANES-1:0]              prot_valid,
    input logic [          PROT_LANES-1:0][GROUP_W-1:0] prot_group,
    input logic [              GROUPS-1:0]              down_state,
    input logic [              GROUPS-1:0]              down,
    input logic [              GROUPS-1:0]              flags,
    input logic                                         clear_valid,
    input logic [$clog2(PROT_WINDOWS)-1:0]              clear_window,
    input logic [                    31:0]              clear_mask,
    input logic                                         cmd_valid,
    input logic                                         cmd_up,
    input logic [             GROUP_W-1:0]              cmd_group,
    input logic                                         cmd_refused,
    input logic [$clog2(PROT_LANES+1)-1:0]              events
);

  // Cycles from an event on the port to the copy that the select stages read
  localparam int unsigned EVENT_TO_SELECT = 2;

  // RESET
  // Both reset checks start from rst itself, because $past(rst) has no defined value at the first
  // edge and Verilator then fires them at random.
  reset_all_down :
  assert property (@(posedge clk) rst |=> (down_state == '1) && (down == '1))
  else $error("a group is up after reset");

  reset_flags_clear :
  assert property (@(posedge clk) rst |=> flags == '0)
  else $error("an event flag is set after reset");

  // EVENTS
  logic command_event;

  always_comb begin
    command_event = 1'b0;
    for (int l = 0; l < PROT_LANES; l++) begin
      command_event |= prot_valid[l] && (prot_group[l] == cmd_group);
    end
  end

  for (genvar l = 0; l < PROT_LANES; l++) begin : g_lane
    event_sets_state :
    assert property (@(posedge clk) disable iff (rst) prot_valid[l] |=> down_state[$past(
        prot_group[l]
    )] && flags[$past(
        prot_group[l]
    )])
    else $error("event on lane %0d did not set group %0d", l, $past(prot_group[l]));

    event_reaches_select :
    assert property (@(posedge clk) disable iff (rst)
        prot_valid[l] |-> ##EVENT_TO_SELECT down[$past(
        prot_group[l], EVENT_TO_SELECT
    )])
    else $error("event on lane %0d not seen two cycles later", l);
  end

  event_count :
  assert property (@(posedge clk) disable iff (rst) events == $countones(prot_valid))
  else $error("event count %0d for %0d lanes", events, $countones(prot_valid));

  // COMMANDS
  up_refusal :
  assert property (@(posedge clk) disable iff (rst)
      cmd_refused == (cmd_valid && cmd_up && (flags[cmd_group] || command_event)))
  else $error("UP on group %0d refused wrongly", cmd_group);

  down_command :
  assert property (@(posedge clk) disable iff (rst) cmd_valid && !cmd_up |=> down_state[$past(
      cmd_group
  )])
  else $error("DOWN on group %0d not taken", $past(cmd_group));

  up_command :
  assert property (@(posedge clk) disable iff (rst)
      cmd_valid && cmd_up && !cmd_refused |=> !down_state[$past(
      cmd_group
  )])
  else $error("UP on group %0d not taken", $past(cmd_group));

  up_refused_keeps_down :
  assert property (@(posedge clk) disable iff (rst)
      cmd_valid && cmd_up && cmd_refused |=> down_state[$past(
      cmd_group
  )])
  else $error("refused UP brought group %0d up", $past(cmd_group));

  // Only an accepted UP brings a group up
  up_only_by_command :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> ($past(
      down_state
  ) & ~down_state & ~(GROUPS'($past(
      cmd_valid && cmd_up && !cmd_refused
  )) << $past(
      cmd_group
  ))) == '0)
  else $error("a group came up without an UP");

  // FLAGS
  logic [GROUPS-1:0] event_vector;
  logic [GROUPS-1:0] clear_vector;

  always_comb begin
    event_vector = '0;
    for (int l = 0; l < PROT_LANES; l++) begin
      if (prot_valid[l]) begin
        event_vector[prot_group[l]] = 1'b1;
      end
    end
    clear_vector = '0;
    if (clear_valid) begin
      clear_vector[clear_window*32+:32] = clear_mask;
    end
  end

  flag_cleared_by_write :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> (flags & $past(
      clear_vector
  ) & ~$past(
      event_vector
  )) == '0)
  else $error("a written flag stayed set without an event");

  flags_only_cleared_by_write :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> ($past(
      flags
  ) & ~$past(
      clear_vector
  ) & ~flags) == '0)
  else $error("an event flag cleared without a write");

  // COVER
  c_four_events :
  cover property (@(posedge clk) disable iff (rst) &prot_valid);

  c_event_meets_command :
  cover property (@(posedge clk) disable iff (rst) cmd_valid && command_event);

  c_clear_meets_event :
  cover property (@(posedge clk) disable iff (rst) (clear_vector & event_vector) != '0);

  // PIPE COPY
  copy_follows_state :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> down == $past(down_state))
  else $error("pipe copy of the down bits is not the state one cycle later");

endmodule
