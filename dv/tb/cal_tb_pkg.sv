// Classes of the top-level testbench.
package cal_tb_pkg;

  // BUS GEOMETRY
  localparam int SEGMENTS = 4;
  localparam int SEGMENT_BYTES = 32;
  localparam int MAX_FRAME = 9216;
  localparam int WIRE_OVERHEAD = 20;  // preamble and gap a frame, as the throughput figures count
  localparam real CLOCK_NS = 1.876;

  // REGISTERS
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CONFIG = 12'h004;
  localparam bit [11:0] REG_ETYPE = 12'h010;
  localparam bit [11:0] REG_TAG_TYPES = 12'h014;
  localparam bit [11:0] REG_PIPE_TTL = 12'h018;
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
  localparam bit [11:0] REG_BASE = 12'h054;
  localparam bit [11:0] REG_SEQ_NEXT = 12'h058;
  localparam bit [11:0] REG_STICKY = 12'h060;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h064;
  localparam bit [11:0] REG_COUNTER = 12'h100;

  localparam int unsigned ID_VALUE = 32'hCA15_0100;
  localparam int COMMAND_FIFO_DEPTH = 16;
  localparam int TRANSACTION_LIMIT = 256;
  localparam int COUNTERS = 16;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  // LAST_STATE
  localparam int STATE_NONE = 0;
  localparam int STATE_COMMITTED = 1;
  localparam int STATE_RETIRED = 2;
  localparam int STATE_ABORTED = 3;

  // COMMANDS AND SLOT OPERATIONS
  localparam int OPCODE_BLOCK = 1;
  localparam int OPCODE_STAGE = 2;
  localparam int OPCODE_COMMIT = 3;
  localparam int OPCODE_ABORT = 4;

  localparam int OP_INVALID = 0;
  localparam int OP_POP = 1;
  localparam int OP_SWAP = 2;
  localparam int OP_SWAP_PUSH1 = 3;
  localparam int OP_SWAP_PUSH2 = 4;

  // CAUSES
  localparam int CAUSE_NONE = 0;
  localparam int CAUSE_TRUNCATED = 1;
  localparam int CAUSE_NOT_MPLS = 3;
  localparam int CAUSE_RESERVED_LABEL = 5;
  localparam int CAUSE_TTL_EXPIRED = 6;
  localparam int CAUSE_OUT_OF_BLOCK = 7;
  localparam int CAUSE_ILM_MISS = 8;
  localparam int CAUSE_CONTRACT = 10;
  localparam int CAUSE_OVERFLOW = 11;
  localparam int CAUSE_MAC_ERROR = 12;
  localparam int CAUSE_PUNT_OVERFLOW = 13;
  localparam int COUNT_FORWARD = 0;
  localparam int COUNT_FORWARD_MAC_ERROR = 14;
  localparam int COUNT_CONTRACT_EVENT = 15;

  // ERR_FLAGS
  localparam int unsigned ERR_PUSH_FULL = 32'h01;
  localparam int unsigned ERR_STAGE_RESERVED = 32'h02;
  localparam int unsigned ERR_BLOCK_AFTER_STAGE = 32'h20;
  localparam int unsigned ERR_ALL = 32'h7F;

  `include "cal_tb_ref.svh"
  `include "cal_tb_frame.svh"
  `include "cal_tb_frame_gen.svh"
  `include "cal_tb_scoreboard.svh"
  `include "cal_tb_bus_driver.svh"
  `include "cal_tb_out_monitor.svh"
  `include "cal_tb_axi_master.svh"
  `include "cal_tb_cmd_driver.svh"
  `include "cal_tb_env.svh"
  `include "cal_tb_tests.svh"
  `include "cal_tb_tests_exc.svh"
  `include "cal_tb_tests_edit.svh"
  `include "cal_tb_tests_txn.svh"
  `include "cal_tb_tests_random.svh"

endpackage
