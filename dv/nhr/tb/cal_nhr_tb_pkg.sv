// Classes of the resolver's top-level testbench.
package cal_nhr_tb_pkg;

  // BUS GEOMETRY
  localparam int SEGMENTS = 4;
  localparam int SEGMENT_BYTES = 32;
  localparam int WINDOW_SEGMENTS = 3;
  localparam int MAX_FRAME = 9216;
  localparam int WIRE_OVERHEAD = 20;  // preamble and gap a frame, as the throughput figures count
  localparam real CLOCK_NS = 1.876;

  // REGISTERS
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CONFIG = 12'h004;
  localparam bit [11:0] REG_SIZES = 12'h008;
  localparam bit [11:0] REG_ETYPE = 12'h010;
  localparam bit [11:0] REG_TAG_TYPES = 12'h014;
  localparam bit [11:0] REG_HASH_FIELDS = 12'h018;
  localparam bit [11:0] REG_HASH_SEED = 12'h01C;
  localparam bit [11:0] REG_CMD0 = 12'h020;
  localparam bit [11:0] REG_CMD1 = 12'h024;
  localparam bit [11:0] REG_CMD2 = 12'h028;
  localparam bit [11:0] REG_CMD3 = 12'h02C;
  localparam bit [11:0] REG_CMD_STATUS = 12'h030;
  localparam bit [11:0] REG_ERR_FLAGS = 12'h034;
  localparam bit [11:0] REG_OPEN_ID = 12'h040;
  localparam bit [11:0] REG_OPEN_STATUS = 12'h044;
  localparam bit [11:0] REG_LAST_ID = 12'h048;
  localparam bit [11:0] REG_LAST_BOUNDARY = 12'h04C;
  localparam bit [11:0] REG_LAST_STATE = 12'h050;
  localparam bit [11:0] REG_SEQ_NEXT = 12'h058;
  localparam bit [11:0] REG_STICKY = 12'h060;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h064;
  localparam bit [11:0] REG_COUNTER = 12'h100;
  localparam bit [11:0] REG_PROT_DOWN = 12'h400;
  localparam bit [11:0] REG_PROT_FLAGS = 12'h480;

  localparam int unsigned ID_VALUE = 32'hCA15_4E01;
  localparam int COMMAND_FIFO_DEPTH = 16;
  localparam int TRANSACTION_LIMIT = 256;
  localparam int PROT_GROUPS = 1024;
  localparam int PROT_WINDOWS = PROT_GROUPS / 32;
  localparam int EVENT_LANES = 4;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  // LAST_STATE
  localparam int STATE_NONE = 0;
  localparam int STATE_COMMITTED = 1;
  localparam int STATE_RETIRED = 2;
  localparam int STATE_ABORTED = 3;

  // COMMANDS
  localparam int OPCODE_NOP = 0;
  localparam int OPCODE_STAGE = 2;
  localparam int OPCODE_COMMIT = 3;
  localparam int OPCODE_ABORT = 4;
  localparam int OPCODE_BUCKET = 5;
  localparam int OPCODE_PATH = 6;
  localparam int OPCODE_DOWN = 7;
  localparam int OPCODE_UP = 8;

  localparam int SLOT_DROP = 0;
  localparam int SLOT_PATH = 1;
  localparam int SLOT_GROUP = 2;
  localparam int SLOT_UNDEFINED = 3;

  // TABLES OF THE BACKDOOR
  localparam int TABLE_CONTROL = 0;
  localparam int TABLE_SLOT0 = 1;
  localparam int TABLE_SLOT1 = 2;
  localparam int TABLE_BUCKET = 3;
  localparam int TABLE_PRIMARY = 4;
  localparam int TABLE_BACKUP = 5;
  localparam int TABLE_SHADOW = 6;

  // ERR_FLAGS
  localparam int unsigned ERR_PUSH_FULL = 32'h01;
  localparam int unsigned ERR_STAGE_RANGE = 32'h02;
  localparam int unsigned ERR_STAGE_SLOT = 32'h04;
  localparam int unsigned ERR_STAGE_LIMIT = 32'h08;
  localparam int unsigned ERR_REFUSED_POISONED = 32'h10;
  localparam int unsigned ERR_WRITE_RANGE = 32'h20;
  localparam int unsigned ERR_BAD_OPCODE = 32'h40;
  localparam int unsigned ERR_UP_REFUSED = 32'h80;
  localparam int unsigned ERR_ALL = 32'hFF;

  `include "cal_nhr_tb_ref.svh"
  `include "cal_nhr_tb_frame.svh"
  `include "cal_nhr_tb_frame_gen.svh"
  `include "cal_nhr_tb_scoreboard.svh"
  `include "cal_nhr_tb_driver.svh"
  `include "cal_nhr_tb_monitor.svh"
  `include "cal_nhr_tb_prot_driver.svh"
  `include "cal_nhr_tb_axi_master.svh"
  `include "cal_nhr_tb_cmd_driver.svh"
  `include "cal_nhr_tb_env.svh"
  `include "cal_nhr_tb_tests.svh"
  `include "cal_nhr_tb_tests_txn.svh"
  `include "cal_nhr_tb_tests_prot.svh"
  `include "cal_nhr_tb_tests_bus.svh"
  `include "cal_nhr_tb_tests_measure.svh"
  `include "cal_nhr_tb_tests_regs.svh"
  `include "cal_nhr_tb_tests_limits.svh"
  `include "cal_nhr_tb_tests_random.svh"

endpackage
