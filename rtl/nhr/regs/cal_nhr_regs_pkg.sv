// Field positions and reset values of the resolver's registers, shared with the software header.
package cal_nhr_regs_pkg;

  // CONFIG AND SIZES
  localparam int unsigned NCONFIG_FIELD_W = cal_regs_pkg::CONFIG_FIELD_W;
  localparam int unsigned NCONFIG_NH_LOG2_LSB = 0;
  localparam int unsigned NCONFIG_CMD_FIFO_LOG2_LSB = 8;
  localparam int unsigned NCONFIG_DFIFO_LOG2_LSB = 16;
  localparam int unsigned NCONFIG_TXN_LOG2_LSB = 24;
  localparam int unsigned NSIZES_BUCKETS_LOG2_LSB = 0;
  localparam int unsigned NSIZES_PATHS_LOG2_LSB = 8;
  localparam int unsigned NSIZES_GROUPS_LOG2_LSB = 16;

  // CONFIGURATION REGISTERS
  localparam int unsigned NTAG_TYPES_TYPE0_LSB = cal_regs_pkg::TAG_TYPES_TYPE0_LSB;
  localparam int unsigned NTAG_TYPES_TYPE1_LSB = cal_regs_pkg::TAG_TYPES_TYPE1_LSB;
  localparam logic [15:0] NETYPE_DEFAULT = cal_pkg::ETYPE_MPLS_DEFAULT;
  localparam logic [15:0] NTAG_TYPE0_DEFAULT = cal_pkg::TAG_TYPE0_DEFAULT;
  localparam logic [15:0] NTAG_TYPE1_DEFAULT = cal_pkg::TAG_TYPE1_DEFAULT;
  localparam logic [4:0] NHASH_FIELDS_DEFAULT = 5'h1F;  // every field group
  localparam logic [31:0] NHASH_SEED_DEFAULT = 32'h0;

  // STATUS
  localparam int unsigned NCMD_STATUS_LEVEL_LSB = cal_regs_pkg::CMD_STATUS_LEVEL_LSB;
  localparam int unsigned NCMD_STATUS_FULL_BIT = cal_regs_pkg::CMD_STATUS_FULL_BIT;
  localparam int unsigned NCMD_STATUS_SWEEP_BIT = cal_regs_pkg::CMD_STATUS_SWEEP_BIT;
  localparam int unsigned NOPEN_STATUS_COUNT_LSB = cal_regs_pkg::OPEN_STATUS_COUNT_LSB;
  localparam int unsigned NOPEN_STATUS_POISONED_BIT = cal_regs_pkg::OPEN_STATUS_POISONED_BIT;

  // STICKY AND INTERRUPT
  localparam int unsigned NSTICKY_CAUSE_LSB = cal_regs_pkg::STICKY_CAUSE_LSB;
  localparam int unsigned NSTICKY_VALID_BIT = cal_regs_pkg::STICKY_VALID_BIT;
  localparam int unsigned NIRQ_ENABLE_STICKY_BIT = cal_regs_pkg::IRQ_ENABLE_STICKY_BIT;
  localparam int unsigned NIRQ_ENABLE_FLAGS_BIT = 1;
  localparam int unsigned NIRQ_ENABLE_W = 2;

  // COUNTERS AND PROTECTION WINDOWS
  localparam int unsigned NCOUNTER_STRIDE = cal_regs_pkg::COUNTER_STRIDE;
  localparam int unsigned NCOUNTER_HIGH_OFFSET = cal_regs_pkg::COUNTER_HIGH_OFFSET;
  localparam int unsigned NPROT_WINDOW_STRIDE = 4;
  localparam int unsigned NPROT_WINDOW_GROUPS = 32;

endpackage
