// Descriptors from the ingress to the lookup scheduler, and the credits returned.
interface cal_desc_if;
  import cal_pkg::*;

  logic [PIPES-1:0] valid;  // valid[1] only with valid[0]
  cal_desc_t [PIPES-1:0] desc;  // desc[0] is the older
  logic [PIPES-1:0] key_release;  // per pipe, a key FIFO place freed
  logic [PIPE_COUNT_W-1:0] frame_release;  // results taken by the editor this cycle, 0 to 2

  modport src(output valid, output desc, input key_release, input frame_release);
  modport snk(input valid, input desc, output key_release, output frame_release);
  modport mon(input valid, input desc, input key_release, input frame_release);
endinterface
