// Shared widths, formats and codes of the next-hop resolver.
package cal_nhr_pkg;
  import cal_pkg::SEGS;
  import cal_pkg::SEG_W;
  import cal_pkg::SEQ_W;
  import cal_pkg::TTL_W;
  import cal_pkg::NH_W;

  // TABLE SIZES
  localparam int unsigned NH_IDX_W = 16;
  localparam int unsigned BUCKET_IDX_W = 16;
  localparam int unsigned PATH_IDX_W = 16;
  localparam int unsigned K_W = 4;
  localparam int unsigned K_MAX = 12;  // largest group, 2^12 buckets
  localparam int unsigned GROUPS = 1024;  // protection groups
  localparam int unsigned GROUP_W = 10;
  localparam int unsigned DEST_W = 12;
  localparam int unsigned ADJ_W = 16;
  localparam int unsigned PROT_LANES = 4;
  localparam int unsigned PROT_WINDOWS = GROUPS / 32;

  // QUEUE SIZES
  localparam int unsigned NHR_DFIFO_BEATS = 64;
  localparam int unsigned NHR_FRAMES_MAX = 120;  // frames from start taken to start sent
  localparam int unsigned NHR_KEY_FIFO_DEPTH = 64;
  localparam int unsigned NHR_RESULT_FIFO_DEPTH = 64;
  localparam int unsigned NHR_WINDOW_SEGS = 3;
  localparam int unsigned NHR_WINDOW_BYTES = 96;
  localparam int unsigned NHR_WINDOW_W = NHR_WINDOW_BYTES * 8;
  localparam int unsigned NHR_WINDOW_LEN_W = 7;  // bytes of the window held, 29 to 96
  localparam int unsigned NHR_ENDS = 3;  // frame ends a cycle at the output

  // LOOKUP PIPE STAGES
  // A replica's write reaches each table in the cycle its issue slot reaches that table's access
  // stage, where no frame reads. The delays must therefore follow the pipe's stages, and the slot
  // select register adds one.
  localparam int unsigned NHR_NH_STAGES = 3;  // access, macro, read data
  localparam int unsigned NHR_BUCKET_STAGES = 3;
  localparam int unsigned NHR_PATH_STAGES = 3;
  localparam int unsigned NHR_BUCKET_DELAY = NHR_NH_STAGES + 1;  // key pop to bucket access
  localparam int unsigned NHR_PATH_DELAY = NHR_BUCKET_DELAY + NHR_BUCKET_STAGES;

  // HASH
  localparam int unsigned HASH_W = 32;
  localparam int unsigned HASH_LABELS = 8;  // label stack depth the hash walks
  localparam int unsigned KEY_W = 512;
  localparam logic [HASH_W-1:0] CRC32_POLY = 32'h04C1_1DB7;
  localparam int unsigned ENTROPY_INDICATOR = 7;
  localparam int unsigned ETYPE_W = 16;
  localparam logic [ETYPE_W-1:0] ETYPE_IPV4 = 16'h0800;
  localparam logic [ETYPE_W-1:0] ETYPE_IPV6 = 16'h86DD;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;

  // Field groups of HASH_FIELDS
  localparam int unsigned HF_LABELS = 0;
  localparam int unsigned HF_ADDRS = 1;
  localparam int unsigned HF_PROTO = 2;  // protocol or next header, and the IPv6 flow label
  localparam int unsigned HF_PORTS = 3;
  localparam int unsigned HF_MACS = 4;
  localparam int unsigned HASH_FIELDS_W = 5;

  typedef enum logic [3:0] {
    KIND_NONE    = 4'd0,
    KIND_IPV4    = 4'd1,
    KIND_IPV6    = 4'd2,
    KIND_MAC     = 4'd3,
    KIND_ENTROPY = 4'd4
  } nhr_key_kind_e;

  // Hash key, fed to the CRC from bit 511 down
  typedef struct packed {
    logic [0:HASH_LABELS-1][19:0] label;      // 511:352, label[0] (top) in 511:492
    logic [127:0]                 src;        // 351:224, IPv4 and MAC in the low bits
    logic [127:0]                 dst;        // 223:96
    logic [19:0]                  flow;       // 95:76
    logic [7:0]                   proto;      // 75:68
    logic [15:0]                  src_port;   // 67:52
    logic [15:0]                  dst_port;   // 51:36
    nhr_key_kind_e                kind;       // 35:32
    logic [31:0]                  zero;       // 31:0
  } nhr_key_t;

  // TABLE ENTRIES
  typedef enum logic [1:0] {
    SLOT_DROP  = 2'd0,
    SLOT_PATH  = 2'd1,
    SLOT_GROUP = 2'd2
  } nhr_slot_type_e;

  typedef struct packed {
    logic [1:0]            kind;   // nhr_slot_type_e, 3 undefined
    logic [PATH_IDX_W-1:0] index;  // path index or bucket base
    logic [K_W-1:0]        k;      // GROUP of 2^k buckets
  } nhr_slot_t;

  localparam int unsigned NHR_SLOT_W = $bits(nhr_slot_t);

  typedef struct packed {
    logic                  valid;
    logic [PATH_IDX_W-1:0] path;
  } nhr_bucket_t;

  localparam int unsigned NHR_BUCKET_W = $bits(nhr_bucket_t);

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    logic [ADJ_W-1:0]   adj;
    logic [DEST_W-1:0]  dest;
  } nhr_hop_t;

  localparam int unsigned NHR_HOP_W = $bits(nhr_hop_t);  // 39, one fakeram7_2048x39 word

  typedef struct packed {
    nhr_hop_t backup;
    nhr_hop_t primary;
  } nhr_path_t;

  // One write to a replica; a sweep write clears all three tables in one cycle
  typedef struct packed {
    logic                      ctrl_we;
    logic                      slot_we;
    logic [NH_IDX_W-1:0]       nh_index;
    cal_pkg::cal_ctrl_word_t   ctrl;      // whole word at nh_index / 8
    logic                      slot_num;
    nhr_slot_t                 slot;
    logic                      bucket_we;
    logic [BUCKET_IDX_W-1:0]   bucket_index;
    nhr_bucket_t               bucket;
    logic                      path_we;
    logic [PATH_IDX_W-1:0]     path_index;
    nhr_path_t                 path;
  } nhr_wr_t;

  // CAUSES
  localparam int unsigned NHR_CAUSE_W = 3;

  typedef enum logic [NHR_CAUSE_W-1:0] {
    NCAUSE_NONE           = 3'd0,
    NCAUSE_CONTRACT       = 3'd1,
    NCAUSE_NH_RANGE       = 3'd2,
    NCAUSE_NH_MISS        = 3'd3,
    NCAUSE_BUCKET_INVALID = 3'd4,
    NCAUSE_PATH_INVALID   = 3'd5,
    NCAUSE_PATH_DOWN      = 3'd6
  } nhr_cause_e;

  // Counter indices; 1 to 6 are the causes
  localparam int unsigned NCNT_FORWARDED = 0;
  localparam int unsigned NCNT_BACKUP = 7;
  localparam int unsigned NCNT_UPSTREAM_ERROR = 8;
  localparam int unsigned NCNT_PROT_EVENT = 9;
  localparam int unsigned NCNT_CONTRACT_EVENT = 10;
  localparam int unsigned NHR_COUNTERS = 11;
  localparam int unsigned NHR_INCREMENT_W = 4;  // counter steps a cycle, at most seven on CONTRACT

  // FRAME RECORDS
  // Header window of one frame, bound to its number when it completes
  typedef struct packed {
    logic [SEQ_W-1:0]            seq;
    logic                        epoch;
    logic [NH_W-1:0]             nh;
    logic                        aborted;  // contract abort before the window completed
    logic [NHR_WINDOW_LEN_W-1:0] len;      // bytes held, fewer than 96 when the frame ended
    logic [NHR_WINDOW_W-1:0]     bytes;    // byte 0 in bits 7:0
  } nhr_window_t;

  // Data FIFO segment: the engine's segment with its abort marker, and the TTL metadata
  typedef struct packed {
    cal_pkg::cal_dseg_t dseg;
    logic [TTL_W-1:0]   ttl;
    logic               ttl_valid;
  } nhr_dseg_t;

  localparam int unsigned NHR_FRAMES_W = $clog2(NHR_FRAMES_MAX + 1);
  localparam int unsigned NHR_RELEASE_W = 2;  // frame starts leaving the output a cycle, 0 to 2
  localparam int unsigned NHR_PLACE_W = 11;  // low bits of places and frame numbers compared

  // Lookup request into a pipe
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic              epoch;
    logic [NH_W-1:0]   nh;
    logic [HASH_W-1:0] hash;
  } nhr_req_t;

  // Resolution of one frame, in number order at the merge
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    nhr_cause_e       cause;
    logic             backup;
    logic [DEST_W-1:0] dest;
    logic [ADJ_W-1:0]  adj;
  } nhr_result_t;

  // Per start segment sideband on the output
  typedef struct packed {
    logic [DEST_W-1:0] dest;
    logic [ADJ_W-1:0]  adj;
    logic              backup;
    logic [TTL_W-1:0]  ttl;
    logic              ttl_valid;
  } nhr_meta_t;

  // Frame end as seen by the output, in frame order
  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] seq;        // the frame's number, its place for STICKY
    nhr_cause_e       cause;      // NCAUSE_NONE when forwarded
    logic             backup;
    logic             mac_error;
  } nhr_end_t;

  // COMMANDS
  typedef enum logic [3:0] {
    NCMD_NOP    = 4'd0,
    NCMD_STAGE  = 4'd2,
    NCMD_COMMIT = 4'd3,
    NCMD_ABORT  = 4'd4,
    NCMD_BUCKET = 4'd5,
    NCMD_PATH   = 4'd6,
    NCMD_DOWN   = 4'd7,
    NCMD_UP     = 4'd8
  } nhr_cmd_op_e;

  // 128 bits, word 3 is written last and pushes the command. The layouts share the opcode.
  typedef struct packed {
    nhr_cmd_op_e          opcode;     // 127:124
    logic [69:0]          reserved1;  // 123:54
    logic [1:0]           kind;       // 53:52
    logic [K_W-1:0]       k;          // 51:48
    logic [PATH_IDX_W-1:0] index;     // 47:32, path index or bucket base
    logic [15:0]          reserved0;  // 31:16
    logic [NH_IDX_W-1:0]  nh;         // 15:0
  } nhr_cmd_stage_t;

  typedef struct packed {
    nhr_cmd_op_e                     opcode;    // 127:124
    logic [27:0]                     reserved1; // 123:96
    logic [3:0][PATH_IDX_W-1:0]      path;      // 95:32, entry 0 in 47:32
    logic [7:0]                      reserved0; // 31:24
    logic [3:0]                      valid;     // 23:20, entry 0 in bit 20
    logic [1:0]                      reserved2; // 19:18
    logic [1:0]                      count;     // 17:16, entries written minus one
    logic [BUCKET_IDX_W-1:0]         first;     // 15:0
  } nhr_cmd_bucket_t;

  typedef struct packed {
    logic               valid;
    logic [ADJ_W-1:0]   adj;
    logic [DEST_W-1:0]  dest;
  } nhr_cmd_hop_t;  // 29 bits at the bottom of CMD1 or CMD2

  typedef struct packed {
    nhr_cmd_op_e           opcode;         // 127:124
    logic [7:0]            reserved3;      // 123:116
    logic [GROUP_W-1:0]    backup_group;   // 115:106
    logic [GROUP_W-1:0]    primary_group;  // 105:96
    logic [2:0]            reserved2;      // 95:93
    nhr_cmd_hop_t          backup;         // 92:64
    logic [2:0]            reserved1;      // 63:61
    nhr_cmd_hop_t          primary;        // 60:32
    logic [15:0]           reserved0;      // 31:16
    logic [PATH_IDX_W-1:0] index;          // 15:0
  } nhr_cmd_path_t;

  typedef struct packed {
    nhr_cmd_op_e        opcode;    // 127:124
    logic [113:0]       reserved;  // 123:10
    logic [GROUP_W-1:0] group;     // 9:0
  } nhr_cmd_group_t;

  typedef logic [127:0] nhr_cmd_t;

  // Error flag bits of ERR_FLAGS. The shared sequencer sets the engine's bits.
  localparam int unsigned NERR_PUSH_FULL = cal_pkg::ERR_PUSH_FULL;
  localparam int unsigned NERR_STAGE_RANGE = 1;
  localparam int unsigned NERR_STAGE_SLOT = 2;
  localparam int unsigned NERR_STAGE_LIMIT = cal_pkg::ERR_STAGE_LIMIT;
  localparam int unsigned NERR_REFUSED_POISONED = cal_pkg::ERR_REFUSED_POISONED;
  localparam int unsigned NERR_WRITE_RANGE = 5;
  localparam int unsigned NERR_BAD_OPCODE = cal_pkg::ERR_BAD_OPCODE;
  localparam int unsigned NERR_UP_REFUSED = 7;
  localparam int unsigned NHR_ERR_FLAGS_W = 8;

  // REGISTER MAP (byte addresses, 12-bit space)
  localparam logic [11:0] NREG_ID = 12'h000;
  localparam logic [11:0] NREG_CONFIG = 12'h004;
  localparam logic [11:0] NREG_SIZES = 12'h008;
  localparam logic [11:0] NREG_ETYPE = 12'h010;
  localparam logic [11:0] NREG_TAG_TYPES = 12'h014;
  localparam logic [11:0] NREG_HASH_FIELDS = 12'h018;
  localparam logic [11:0] NREG_HASH_SEED = 12'h01C;
  localparam logic [11:0] NREG_CMD0 = 12'h020;
  localparam logic [11:0] NREG_CMD1 = 12'h024;
  localparam logic [11:0] NREG_CMD2 = 12'h028;
  localparam logic [11:0] NREG_CMD3 = 12'h02C;
  localparam logic [11:0] NREG_CMD_STATUS = 12'h030;
  localparam logic [11:0] NREG_ERR_FLAGS = 12'h034;
  localparam logic [11:0] NREG_OPEN_ID = 12'h040;
  localparam logic [11:0] NREG_OPEN_STATUS = 12'h044;
  localparam logic [11:0] NREG_LAST_ID = 12'h048;
  localparam logic [11:0] NREG_LAST_BOUNDARY = 12'h04C;
  localparam logic [11:0] NREG_LAST_STATE = 12'h050;
  localparam logic [11:0] NREG_SEQ_NEXT = 12'h058;
  localparam logic [11:0] NREG_STICKY = 12'h060;
  localparam logic [11:0] NREG_IRQ_ENABLE = 12'h064;
  localparam logic [11:0] NREG_COUNTER_BASE = 12'h100;
  localparam logic [11:0] NREG_PROT_DOWN_BASE = 12'h400;
  localparam logic [11:0] NREG_PROT_FLAGS_BASE = 12'h480;
  localparam logic [31:0] NHR_ID_VALUE = 32'hCA15_4E01;

endpackage
