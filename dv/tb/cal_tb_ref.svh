// REFERENCE MODEL
// Frames cross byte by byte because Verilator takes no open arrays over DPI.
import "DPI-C" function int cal_ref_init(int unsigned ilm_entries);
import "DPI-C" function void cal_ref_config(int unsigned etype, int unsigned tag0, int unsigned tag1,
                                           int unsigned pipe_ttl);
import "DPI-C" function int cal_ref_push(int unsigned w0, int unsigned w1, int unsigned w2,
                                        int unsigned w3, int refused_full);
import "DPI-C" function int cal_ref_boundary(int unsigned txn_id, int unsigned boundary);
import "DPI-C" function void cal_ref_err_clear(int unsigned mask);
import "DPI-C" function int unsigned cal_ref_err_flags();
import "DPI-C" function int unsigned cal_ref_open_id();
import "DPI-C" function int unsigned cal_ref_open_status();
import "DPI-C" function int unsigned cal_ref_last_id();
import "DPI-C" function int unsigned cal_ref_last_boundary();
import "DPI-C" function int unsigned cal_ref_last_state();
import "DPI-C" function int unsigned cal_ref_base();
import "DPI-C" function int unsigned cal_ref_beat(int unsigned valid, int unsigned start,
                                                  int unsigned end_, int unsigned empty);
import "DPI-C" function void cal_ref_refused(int unsigned cause);
import "DPI-C" function void cal_ref_in_byte(int index, int value);
import "DPI-C" function int cal_ref_frame_staged(int unsigned seq, int in_len, int flags,
                                                 output int out_len, output int nh, output int ttl,
                                                 output int ttl_valid, output int cause);
import "DPI-C" function int cal_ref_out_byte(int index);
import "DPI-C" function string cal_ref_expect_line();
import "DPI-C" function int unsigned cal_ref_counter_lo(int index);
import "DPI-C" function int unsigned cal_ref_counter_hi(int index);
import "DPI-C" function int unsigned cal_ref_sticky();
import "DPI-C" function int unsigned cal_ref_sticky_seen();
import "DPI-C" function int unsigned cal_ref_sticky_named_first();
import "DPI-C" function int unsigned cal_ref_sticky_input_first();
import "DPI-C" function void cal_ref_sticky_clear();
import "DPI-C" function int unsigned cal_ref_sticky_allowed();
import "DPI-C" function int cal_ref_sticky_exact();
import "DPI-C" function void cal_ref_sticky_clear_in_flight();
import "DPI-C" function int cal_ref_moved(int unsigned from, int unsigned to);
import "DPI-C" function int cal_ref_frame_moved(int unsigned seq, int unsigned to);

// Frame flags and results
localparam int REF_FRAME_MAC_ERROR = 'h1;
localparam int REF_FRAME_ABORT = 'h2;
localparam int REF_FRAME_OVERFLOW = 'h4;
localparam int REF_FRAME_PUNT_OVERFLOW = 'h8;
localparam int REF_ACT_FORWARD = 0;
localparam int REF_ACT_PUNT = 1;
localparam int REF_ACT_DROP = 2;
localparam int REF_ACT_MASK = 'h3;
localparam int REF_ACT_PARTIAL = 'h10;
localparam int REF_ACT_UNSURE = 'h20;
localparam int REF_E_BOUNDARY = -1;

// Beat events, eight bits a segment
localparam int REF_SEG_START = 'h01;
localparam int REF_SEG_END = 'h02;
localparam int REF_SEG_REFUSE = 'h04;
localparam int REF_SEG_ABORT = 'h08;
localparam int REF_SEG_DISCARD = 'h10;
localparam int REF_SEG_RUN = 'h20;

// Push results
localparam int REF_PUSH_SLVERR = 'h100;
localparam int REF_PUSH_COMMITS = 'h200;
localparam int REF_PUSH_ABORTS = 'h400;
localparam int REF_PUSH_POISONS = 'h800;
