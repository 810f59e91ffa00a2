// Protection state towards the pipes, the update engine and the registers.
interface cal_nhr_prot_if;
  import cal_nhr_pkg::*;

  // pipes
  logic [              GROUPS-1:0] down;  // registered, read in the select stage

  // update engine, one command a cycle
  logic                            cmd_valid;
  logic                            cmd_up;  // UP when set, DOWN when clear
  logic [             GROUP_W-1:0] cmd_group;
  logic                            cmd_refused;  // same cycle, an UP that found the event flag set

  // registers
  logic [              GROUPS-1:0] flags;
  logic                            clear_valid;
  logic [$clog2(PROT_WINDOWS)-1:0] clear_window;
  logic [                    31:0] clear_mask;
  logic [$clog2(PROT_LANES+1)-1:0] events;  // events taken this cycle, for the counter

  // One port per line, which the formatter would pack
  // verilog_format: off
  modport prot(
      output down,
      input cmd_valid,
      input cmd_up,
      input cmd_group,
      output cmd_refused,
      output flags,
      input clear_valid,
      input clear_window,
      input clear_mask,
      output events
  );
  modport pipe(input down);
  modport eng(
      output cmd_valid,
      output cmd_up,
      output cmd_group,
      input cmd_refused
  );
  modport regs(
      input down,
      input flags,
      output clear_valid,
      output clear_window,
      output clear_mask,
      input events
  );
  modport mon(
      input down,
      input cmd_valid,
      input cmd_up,
      input cmd_group,
      input cmd_refused,
      input flags,
      input clear_valid,
      input clear_window,
      input clear_mask,
      input events
  );
  // verilog_format: on
endinterface
