// Epoch and block base for admission, sequence and lookup progress for the boundary.
interface cal_epoch_if;
  import cal_pkg::*;

  logic                          tag;  // committed tag, the epoch of new descriptors
  logic [LABEL_W-1:0]            base;  // block base for new descriptors
  logic [  SEQ_W-1:0]            seq_next;  // next number the ingress assigns
  logic [  PIPES-1:0][SEQ_W-1:0] rd_next;  // per pipe, every frame of that parity below it has read

  modport eng(output tag, output base, input seq_next, input rd_next);
  modport ing(input tag, input base, output seq_next);
  modport sched(output rd_next);
  modport mon(input tag, input base, input seq_next, input rd_next);
endinterface
