// Show-ahead read side of the resolver's data FIFO, and frame credits back to the ingress.
interface cal_nhr_data_if;
  import cal_pkg::SEGS;
  import cal_nhr_pkg::*;

  logic                          valid;
  nhr_dseg_t [         SEGS-1:0] seg;  // one input beat as the contract checker wrote it
  logic                          pop;
  logic      [NHR_RELEASE_W-1:0] frame_release;  // frame starts sent or dropped this cycle

  // One port per line, which the formatter would pack
  // verilog_format: off
  modport wr(
      output valid,
      output seg,
      input pop,
      input frame_release
  );
  modport rd(
      input valid,
      input seg,
      output pop,
      output frame_release
  );
  modport mon(
      input valid,
      input seg,
      input pop,
      input frame_release
  );
  // verilog_format: on
endinterface
