// Counter reads and the sticky cause between the exception unit and the registers.
interface cal_stat_if;
  import cal_pkg::*;

  logic       [$clog2(NUM_COUNTERS)-1:0] cnt_sel;
  logic       [           COUNTER_W-1:0] cnt_value;  // counter cnt_sel, one cycle after it is set
  logic                                  sticky_valid;
  cal_cause_e                            sticky_cause;
  logic                                  sticky_clear;

  modport regs(
      output cnt_sel,
      input cnt_value,
      input sticky_valid,
      input sticky_cause,
      output sticky_clear
  );
  modport exc(
      input cnt_sel,
      output cnt_value,
      output sticky_valid,
      output sticky_cause,
      input sticky_clear
  );
endinterface
