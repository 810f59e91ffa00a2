// Register field positions, shared by the register block and the software header.
package cal_regs_pkg;

  // AXI RESPONSES
  localparam logic [cal_pkg::AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [cal_pkg::AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;

  // CONFIG
  localparam int unsigned CONFIG_FIELD_W = 8;
  localparam int unsigned CONFIG_ILM_LOG2_LSB = 0;
  localparam int unsigned CONFIG_CMD_FIFO_LOG2_LSB = 8;
  localparam int unsigned CONFIG_PUNT_LOG2_LSB = 16;
  localparam int unsigned CONFIG_TXN_LOG2_LSB = 24;

  // TAG_TYPES
  localparam int unsigned TAG_TYPES_TYPE0_LSB = 0;
  localparam int unsigned TAG_TYPES_TYPE1_LSB = 16;

  // CMD_STATUS
  localparam int unsigned CMD_STATUS_LEVEL_LSB = 0;
  localparam int unsigned CMD_STATUS_FULL_BIT = 8;
  localparam int unsigned CMD_STATUS_SWEEP_BIT = 16;

  // OPEN_STATUS
  localparam int unsigned OPEN_STATUS_COUNT_LSB = 0;
  localparam int unsigned OPEN_STATUS_POISONED_BIT = 16;
  localparam int unsigned OPEN_STATUS_BLOCK_BIT = 17;

  // STICKY
  localparam int unsigned STICKY_CAUSE_LSB = 0;
  localparam int unsigned STICKY_VALID_BIT = 31;

  // IRQ_ENABLE
  localparam int unsigned IRQ_ENABLE_STICKY_BIT = 0;

  // COUNTERS
  localparam int unsigned COUNTER_STRIDE = 8;
  localparam int unsigned COUNTER_HIGH_OFFSET = 4;

endpackage
