// Shared widths, formats and codes of the label-switching engine.
package cal_pkg;

  // BUS
  localparam int unsigned SEGS = 4;
  localparam int unsigned SEG_BYTES = 32;
  localparam int unsigned SEG_W = SEG_BYTES * 8;
  localparam int unsigned BUS_W = SEGS * SEG_W;
  localparam int unsigned EMPTY_W = 5;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned CAUSE_W = 4;

  // PIPES AND EVENTS A CYCLE
  localparam int unsigned PIPES = 2;  // lookup pipes, each with its own ILM replica
  localparam int unsigned PIPE_COUNT_W = $clog2(PIPES + 1);
  localparam int unsigned EVENTS = 3;  // frame ends the editor reports
  localparam int unsigned REFUSED_W = $clog2(SEGS + 1);  // starts refused in a beat
  localparam int unsigned RUNS_W = 2;  // discard runs in a beat, 0 to 2

  // MPLS AND HEADER FIELDS
  localparam int unsigned LABEL_W = 20;
  localparam int unsigned TTL_W = 8;
  localparam int unsigned TC_W = 3;
  localparam int unsigned NH_W = 16;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned ETYPE_W = 16;
  localparam int unsigned MAX_TAGS = 2;
  localparam int unsigned TAG_COUNT_W = $clog2(MAX_TAGS + 1);
  localparam int unsigned MAX_LABELS = 4;
  localparam int unsigned RESERVED_LABELS = 16;
  localparam logic [ETYPE_W-1:0] ETYPE_MPLS_DEFAULT = 16'h8847;
  localparam logic [ETYPE_W-1:0] TAG_TYPE0_DEFAULT = 16'h8100;
  localparam logic [ETYPE_W-1:0] TAG_TYPE1_DEFAULT = 16'h88A8;
  localparam logic [ETYPE_W-1:0] ETYPE_IPV4 = 16'h0800;
  localparam logic [ETYPE_W-1:0] ETYPE_IPV6 = 16'h86DD;
  localparam logic [TTL_W-1:0] PIPE_TTL_DEFAULT = 8'd255;

  // ILM
  localparam int unsigned ILM_ENTRIES_MAX = 65536;
  localparam int unsigned ILM_IDX_W = 16;
  localparam int unsigned CTRL_PER_WORD = 8;
  localparam int unsigned CTRL_WORD_W = 32;

  // QUEUE SIZES
  localparam int unsigned DBUF_BEATS = 256;
  localparam int unsigned DBUF_LEVEL_W = 9;
  localparam int unsigned MAX_IN_FLIGHT = 512;
  localparam int unsigned IN_FLIGHT_W = 10;
  localparam int unsigned KEY_FIFO_DEPTH = 32;
  localparam int unsigned RESULT_FIFO_DEPTH = 256;
  localparam int unsigned WRITE_QUEUE_DEPTH = 2;
  localparam int unsigned WRITE_SLOT_PERIOD = 16;
  localparam int unsigned CMD_FIFO_DEPTH = 16;
  localparam int unsigned CMD_LEVEL_W = 5;
  localparam int unsigned TXN_MAX_ENTRIES = 256;
  localparam int unsigned TXN_COUNT_W = 9;
  localparam int unsigned TXN_ID_W = 32;
  localparam int unsigned PUNT_BEATS = 128;
  localparam int unsigned NUM_COUNTERS = 16;
  localparam int unsigned COUNTER_W = 64;

  // SEGMENT FORMATS
  typedef struct packed {
    logic               valid;
    logic               start;
    logic               eop;    // end of frame
    logic [EMPTY_W-1:0] empty;
    logic               error;
    logic [PORT_W-1:0]  port;
    logic [SEG_W-1:0]   data;
  } cal_seg_t;

  // Per start segment sideband on the outputs
  typedef struct packed {
    logic [NH_W-1:0]    nh;
    logic [TTL_W-1:0]   ttl;        // IP TTL after pop of the bottom label
    logic               ttl_valid;
    logic [CAUSE_W-1:0] cause;      // punt port only
  } cal_meta_t;

  typedef enum logic [1:0] {
    ABORT_NONE     = 2'd0,
    ABORT_CONTRACT = 2'd1,
    ABORT_OVERFLOW = 2'd2
  } cal_abort_e;

  // Data buffer segment: abort closes the open frame before this segment
  typedef struct packed {
    cal_abort_e abort;
    cal_seg_t   seg;
  } cal_dseg_t;

  // CAUSES
  typedef enum logic [CAUSE_W-1:0] {
    CAUSE_NONE           = 4'd0,
    CAUSE_TRUNCATED      = 4'd1,
    CAUSE_TAG_DEPTH      = 4'd2,
    CAUSE_NOT_MPLS       = 4'd3,
    CAUSE_STACK_DEPTH    = 4'd4,
    CAUSE_RESERVED_LABEL = 4'd5,
    CAUSE_TTL_EXPIRED    = 4'd6,
    CAUSE_OUT_OF_BLOCK   = 4'd7,
    CAUSE_ILM_MISS       = 4'd8,
    CAUSE_POP_PAYLOAD    = 4'd9,
    CAUSE_CONTRACT       = 4'd10,
    CAUSE_OVERFLOW       = 4'd11,
    CAUSE_MAC_ERROR      = 4'd12,
    CAUSE_PUNT_OVERFLOW  = 4'd13
  } cal_cause_e;

  typedef enum logic [1:0] {
    ACT_FORWARD = 2'd0,
    ACT_PUNT    = 2'd1,
    ACT_DROP    = 2'd2
  } cal_action_e;

  // Action of a start cause; end causes are handled by the exception unit
  function automatic cal_action_e cause_action(cal_cause_e cause);
    case (cause)
      CAUSE_NONE: return ACT_FORWARD;
      CAUSE_NOT_MPLS, CAUSE_RESERVED_LABEL, CAUSE_TTL_EXPIRED, CAUSE_OUT_OF_BLOCK,
      CAUSE_POP_PAYLOAD:
      return ACT_PUNT;
      default: return ACT_DROP;
    endcase
  endfunction

  // Counter indices; 1 to 13 are the causes
  localparam int unsigned CNT_FORWARDED = 0;
  localparam int unsigned CNT_UPSTREAM_ERROR = 14;
  localparam int unsigned CNT_CONTRACT_EVENT = 15;

  // ILM ENTRY
  typedef enum logic [2:0] {
    OP_INVALID    = 3'd0,
    OP_POP        = 3'd1,
    OP_SWAP       = 3'd2,
    OP_SWAP_PUSH1 = 3'd3,
    OP_SWAP_PUSH2 = 3'd4
  } cal_op_e;

  typedef struct packed {
    cal_op_e            op;
    logic [LABEL_W-1:0] swap_label;
    logic [LABEL_W-1:0] push_label1;  // directly above the swapped label
    logic [LABEL_W-1:0] push_label2;  // outermost
    logic [NH_W-1:0]    nh;
    logic               ttl_pipe;
    logic               tc_set;
    logic [TC_W-1:0]    tc;
  } cal_slot_t;

  localparam int unsigned SLOT_W = $bits(cal_slot_t);

  typedef struct packed {
    logic live;
    logic tag;
    logic pend;
    logic sel;
  } cal_ctrl_t;

  typedef cal_ctrl_t [CTRL_PER_WORD-1:0] cal_ctrl_word_t;

  // One write to both slot and control columns of a replica
  typedef struct packed {
    logic [ILM_IDX_W-1:0] index;
    logic                 ctrl_we;
    cal_ctrl_word_t       ctrl;      // whole word at index / 8
    logic                 slot_we;
    logic                 slot_num;
    cal_slot_t            slot;
  } cal_ilm_wr_t;

  // PARSED HEADER
  typedef struct packed {
    logic [TAG_COUNT_W-1:0] ntags;
    logic [LABEL_W-1:0]     label;     // top label
    logic [TC_W-1:0]        tc;
    logic                   bos;
    logic [TTL_W-1:0]       ttl;
    logic [TC_W-1:0]        next_tc;   // label below the top, when not bottom
    logic [TTL_W-1:0]       next_ttl;
    logic [3:0]             ip_ver;    // first payload nibble when the top is bottom
  } cal_hdr_t;

  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic               epoch;
    logic [LABEL_W-1:0] base;
    cal_cause_e         cause;  // parse cause or CAUSE_NONE
    cal_hdr_t           hdr;
  } cal_desc_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    cal_cause_e       cause;     // final start cause
    logic             slot_num;  // slot read, for checkers
    cal_slot_t        slot;
    cal_hdr_t         hdr;
  } cal_result_t;

  // Lookup request and response between a pipe and its replica
  typedef struct packed {
    logic [SEQ_W-1:0]     seq;
    logic                 read;   // clear for a token that skips the RAM
    logic                 epoch;
    logic [ILM_IDX_W-1:0] index;
  } cal_lookup_req_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             read;
    logic             hit;
    logic             slot_num;
    cal_slot_t        slot;
  } cal_lookup_rsp_t;

  // Frame end as seen by the editor
  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] seq;
    cal_action_e      action;
    cal_cause_e       cause;      // start cause
    cal_abort_e       abort;
    logic             mac_error;
  } cal_event_t;

  // COMMANDS
  typedef enum logic [3:0] {
    CMD_NOP    = 4'd0,
    CMD_BLOCK  = 4'd1,
    CMD_STAGE  = 4'd2,
    CMD_COMMIT = 4'd3,
    CMD_ABORT  = 4'd4
  } cal_cmd_op_e;

  // 128 bits, word 3 is written last and pushes the command
  typedef struct packed {
    cal_cmd_op_e        opcode;       // 127:124
    logic [19:0]        reserved;     // 123:104
    logic [TC_W-1:0]    tc;           // 103:101
    logic               tc_set;       // 100
    logic               ttl_pipe;     // 99
    cal_op_e            op;           // 98:96
    logic [NH_W-1:0]    nh;           // 95:80
    logic [LABEL_W-1:0] push_label2;  // 79:60
    logic [LABEL_W-1:0] push_label1;  // 59:40
    logic [LABEL_W-1:0] swap_label;   // 39:20
    logic [LABEL_W-1:0] label;        // 19:0, label or block base
  } cal_cmd_t;

  typedef enum logic [1:0] {
    TXN_NONE      = 2'd0,
    TXN_COMMITTED = 2'd1,
    TXN_RETIRED   = 2'd2,
    TXN_ABORTED   = 2'd3
  } cal_txn_state_e;

  // Error flag bits of ERR_FLAGS
  localparam int unsigned ERR_PUSH_FULL = 0;
  localparam int unsigned ERR_STAGE_RESERVED = 1;
  localparam int unsigned ERR_STAGE_OUT_OF_BLOCK = 2;
  localparam int unsigned ERR_STAGE_LIMIT = 3;
  localparam int unsigned ERR_REFUSED_POISONED = 4;
  localparam int unsigned ERR_BLOCK_AFTER_STAGE = 5;
  localparam int unsigned ERR_BAD_OPCODE = 6;
  localparam int unsigned ERR_FLAGS_W = 7;

  // AXI4-LITE PORT
  localparam int unsigned AXI_ADDR_W = 12;
  localparam int unsigned AXI_DATA_W = 32;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned AXI_RESP_W = 2;

  // REGISTER MAP (byte addresses)
  localparam logic [AXI_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXI_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [AXI_ADDR_W-1:0] REG_ETYPE = 12'h010;
  localparam logic [AXI_ADDR_W-1:0] REG_TAG_TYPES = 12'h014;
  localparam logic [AXI_ADDR_W-1:0] REG_PIPE_TTL = 12'h018;
  localparam logic [AXI_ADDR_W-1:0] REG_CMD0 = 12'h020;
  localparam logic [AXI_ADDR_W-1:0] REG_CMD1 = 12'h024;
  localparam logic [AXI_ADDR_W-1:0] REG_CMD2 = 12'h028;
  localparam logic [AXI_ADDR_W-1:0] REG_CMD3 = 12'h02C;
  localparam logic [AXI_ADDR_W-1:0] REG_CMD_STATUS = 12'h030;
  localparam logic [AXI_ADDR_W-1:0] REG_ERR_FLAGS = 12'h034;
  localparam logic [AXI_ADDR_W-1:0] REG_OPEN_ID = 12'h040;
  localparam logic [AXI_ADDR_W-1:0] REG_OPEN_STATUS = 12'h044;
  localparam logic [AXI_ADDR_W-1:0] REG_LAST_ID = 12'h048;
  localparam logic [AXI_ADDR_W-1:0] REG_LAST_BOUNDARY = 12'h04C;
  localparam logic [AXI_ADDR_W-1:0] REG_LAST_STATE = 12'h050;
  localparam logic [AXI_ADDR_W-1:0] REG_BASE = 12'h054;
  localparam logic [AXI_ADDR_W-1:0] REG_SEQ_NEXT = 12'h058;
  localparam logic [AXI_ADDR_W-1:0] REG_STICKY = 12'h060;
  localparam logic [AXI_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h064;
  localparam logic [AXI_ADDR_W-1:0] REG_COUNTER_BASE = 12'h100;
  localparam logic [AXI_DATA_W-1:0] ID_VALUE = 32'hCA15_0100;

endpackage
