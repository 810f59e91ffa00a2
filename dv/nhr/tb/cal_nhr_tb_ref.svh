// REFERENCE MODEL
// Frames cross byte by byte because Verilator takes no open arrays over DPI.
import "DPI-C" function int cal_nhr_ref_init(int unsigned nh_entries, int unsigned buckets, int unsigned paths);
import "DPI-C" function void cal_nhr_ref_config(int unsigned etype, int unsigned tag0, int unsigned tag1,
                                                int unsigned hash_fields, int unsigned seed);
import "DPI-C" function int unsigned cal_nhr_ref_beat(int unsigned valid, int unsigned start,
                                                      int unsigned end_, int unsigned empty);
import "DPI-C" function int cal_nhr_ref_push(int unsigned w0, int unsigned w1, int unsigned w2,
                                             int unsigned w3, int refused_full, int unsigned cycle);
import "DPI-C" function void cal_nhr_ref_settle(int unsigned cycle);
import "DPI-C" function int unsigned cal_nhr_ref_level_max();
import "DPI-C" function int cal_nhr_ref_boundary(int unsigned txn_id, int unsigned boundary);
import "DPI-C" function int cal_nhr_ref_retired(int unsigned txn_id, int unsigned cycle);
import "DPI-C" function int unsigned cal_nhr_ref_err_flags();
import "DPI-C" function int unsigned cal_nhr_ref_err_unsure();
import "DPI-C" function void cal_nhr_ref_err_clear(int unsigned mask);
import "DPI-C" function int unsigned cal_nhr_ref_open_id();
import "DPI-C" function int unsigned cal_nhr_ref_open_status();
import "DPI-C" function int unsigned cal_nhr_ref_last_id();
import "DPI-C" function int unsigned cal_nhr_ref_last_boundary();
import "DPI-C" function int unsigned cal_nhr_ref_last_state();
import "DPI-C" function void cal_nhr_ref_event(int unsigned group, int unsigned cycle);
import "DPI-C" function void cal_nhr_ref_flag_clear(int unsigned window, int unsigned mask, int unsigned cycle);
import "DPI-C" function int unsigned cal_nhr_ref_prot_down(int unsigned window);
import "DPI-C" function int unsigned cal_nhr_ref_prot_flags(int unsigned window);
import "DPI-C" function int unsigned cal_nhr_ref_prot_unsure(int unsigned window);
import "DPI-C" function void cal_nhr_ref_in_byte(int index, int value);
import "DPI-C" function int unsigned cal_nhr_ref_hash(int len);
import "DPI-C" function string cal_nhr_ref_key(int len);
import "DPI-C" function string cal_nhr_ref_key_line(int len);
import "DPI-C" function int cal_nhr_ref_frame(int unsigned seq, int len, int unsigned nh, int flags,
                                              int unsigned window_cycle, int unsigned out_cycle,
                                              int forwarded, int unsigned dest, int unsigned adj, int backup);
import "DPI-C" function int cal_nhr_ref_expect(output int forwarded, output int dest, output int adj,
                                               output int backup, output int cause);
import "DPI-C" function string cal_nhr_ref_expect_text();
import "DPI-C" function int unsigned cal_nhr_ref_counter_lo(int index);
import "DPI-C" function int unsigned cal_nhr_ref_counter_hi(int index);
import "DPI-C" function int unsigned cal_nhr_ref_counter_spread(int index);
import "DPI-C" function int unsigned cal_nhr_ref_sticky();
import "DPI-C" function int unsigned cal_nhr_ref_sticky_allowed();
import "DPI-C" function void cal_nhr_ref_sticky_clear();
import "DPI-C" function int cal_nhr_ref_plant_control(int unsigned nh, int live, int tag, int pend, int sel);
import "DPI-C" function int cal_nhr_ref_plant_slot(int unsigned nh, int slot, int unsigned kind,
                                                   int unsigned index, int unsigned k);
import "DPI-C" function int cal_nhr_ref_plant_bucket(int unsigned bucket, int valid, int unsigned path);
import "DPI-C" function int cal_nhr_ref_plant_hop(int unsigned path, int backup, int valid, int unsigned group,
                                                  int unsigned adj, int unsigned dest);
import "DPI-C" function int cal_nhr_ref_reg_access(int unsigned addr);
import "DPI-C" function int unsigned cal_nhr_ref_reg_fields(int unsigned addr);
import "DPI-C" function int cal_nhr_ref_reg_known(int unsigned addr, output int unsigned value);
import "DPI-C" function int cal_nhr_ref_reg_write(int unsigned addr, int unsigned data, int unsigned strb);

// Register access types
localparam int REF_REG_UNMAPPED = 0;
localparam int REF_REG_RO = 1;
localparam int REF_REG_RW = 2;
localparam int REF_REG_W1C = 3;

// Causes and counters
localparam int CAUSE_NONE = 0;
localparam int CAUSE_CONTRACT = 1;
localparam int CAUSE_NH_RANGE = 2;
localparam int CAUSE_NH_MISS = 3;
localparam int CAUSE_BUCKET_INVALID = 4;
localparam int CAUSE_PATH_INVALID = 5;
localparam int CAUSE_PATH_DOWN = 6;
localparam int COUNT_FORWARD = 0;
localparam int COUNT_BACKUP = 7;
localparam int COUNT_UPSTREAM_ERROR = 8;
localparam int COUNT_PROT_EVENT = 9;
localparam int COUNT_CONTRACT_EVENT = 10;
localparam int COUNTERS = 11;

// Frame flags
localparam int REF_FRAME_MAC_ERROR = 'h1;
localparam int REF_FRAME_ABORT = 'h2;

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
