// Slot choice of one table entry from its control nibble and the frame's epoch.
module cal_epoch_select
  import cal_pkg::*;
(
    input cal_ctrl_word_t ctrl,
    input logic [$clog2(CTRL_PER_WORD)-1:0] nibble,
    input logic epoch,
    output logic slot_num,
    output logic hit  // the entry holds a slot for this epoch
);

  cal_ctrl_t entry;
  logic use_staged;

  assign entry = ctrl[nibble];
  assign use_staged = entry.pend && (entry.tag == epoch);
  assign slot_num = use_staged ? !entry.sel : entry.sel;
  assign hit = use_staged || entry.live;

endmodule
