// AXI4-Lite register block: configuration, command words, status and counters.
module cal_regs
  import cal_pkg::*;
  import cal_regs_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = 65536
) (
    input  logic                        clk,
    input  logic                        rst,
           cal_axil_if.slv              axi,
           cal_cfg_if.regs              cfg,
           cal_cmd_if.regs              cmd,
           cal_stat_if.regs             stat,
    input  logic            [SEQ_W-1:0] seq_next,
    output logic                        irq
);

  localparam int unsigned ADDR_W = AXI_ADDR_W;
  localparam int unsigned DATA_W = AXI_DATA_W;
  localparam int unsigned CMD_WORDS = 4;
  localparam int unsigned COUNTER_SEL_LSB = $clog2(COUNTER_STRIDE);
  localparam int unsigned COUNTER_SEL_W = $clog2(NUM_COUNTERS);
  localparam logic [ADDR_W-1:0] COUNTER_END =
      REG_COUNTER_BASE + ADDR_W'(NUM_COUNTERS * COUNTER_STRIDE);

  localparam logic [CONFIG_FIELD_W-1:0] ILM_LOG2 = CONFIG_FIELD_W'($clog2(ILM_ENTRIES));
  localparam logic [CONFIG_FIELD_W-1:0] CMD_FIFO_LOG2 = CONFIG_FIELD_W'($clog2(CMD_FIFO_DEPTH));
  localparam logic [CONFIG_FIELD_W-1:0] PUNT_LOG2 = CONFIG_FIELD_W'($clog2(PUNT_BEATS));
  localparam logic [CONFIG_FIELD_W-1:0] TXN_LOG2 = CONFIG_FIELD_W'($clog2(TXN_MAX_ENTRIES));
  localparam logic [DATA_W-1:0] CONFIG_VALUE =
      (DATA_W'(ILM_LOG2) << CONFIG_ILM_LOG2_LSB)
      | (DATA_W'(CMD_FIFO_LOG2) << CONFIG_CMD_FIFO_LOG2_LSB)
      | (DATA_W'(PUNT_LOG2) << CONFIG_PUNT_LOG2_LSB)
      | (DATA_W'(TXN_LOG2) << CONFIG_TXN_LOG2_LSB);

  // WRITE CHANNEL
  logic                               write_exec;
  logic [     ADDR_W-1:0]             write_addr;
  logic [     DATA_W-1:0]             strobe_mask;
  logic [     DATA_W-1:0]             write_bits;
  logic                               write_slverr;
  logic                               push_refuse;
  logic                               sticky_clear;
  logic [     DATA_W-1:0]             write_old;
  logic [     DATA_W-1:0]             write_new;

  // READ CHANNEL
  logic [     ADDR_W-1:0]             ar_addr_q;
  logic                               read_capture;
  logic [     DATA_W-1:0]             read_data;
  logic                               read_slverr;
  logic                               capture_high;
  logic                               in_counters;
  logic [     DATA_W-1:0]             counter_high_q;

  // REGISTERS
  logic [    ETYPE_W-1:0]             etype_q;
  logic [    ETYPE_W-1:0]             tag_type0_q;
  logic [    ETYPE_W-1:0]             tag_type1_q;
  logic [      TTL_W-1:0]             pipe_ttl_q;
  logic [  CMD_WORDS-1:0]             write_word;
  logic                               write_err;
  logic [  CMD_WORDS-1:0][DATA_W-1:0] cmd_word;
  logic [ERR_FLAGS_W-1:0]             err_flags_q;
  logic                               sticky_clear_q;
  logic                               irq_enable_q;
  logic                               irq_q;
  logic [     DATA_W-1:0]             read_view_tag_types;
  logic [     DATA_W-1:0]             read_view_irq_enable;

  // AXI4-LITE SLAVE
  cal_axil_slave u_slave (
      .clk         (clk),
      .rst         (rst),
      .axi         (axi),
      .write_exec  (write_exec),
      .write_addr  (write_addr),
      .strobe_mask (strobe_mask),
      .write_bits  (write_bits),
      .write_slverr(write_slverr),
      .read_addr   (ar_addr_q),
      .read_capture(read_capture),
      .read_data   (read_data),
      .read_slverr (read_slverr)
  );

  // WRITE DECODE
  always_comb begin
    write_slverr = 1'b0;
    sticky_clear = 1'b0;
    case (write_addr)
      REG_ETYPE, REG_TAG_TYPES, REG_PIPE_TTL, REG_CMD0, REG_CMD1, REG_CMD2, REG_IRQ_ENABLE,
          REG_ERR_FLAGS: begin
      end
      REG_CMD3: begin
        write_slverr = push_refuse;
      end
      REG_STICKY: begin
        sticky_clear = write_bits[STICKY_VALID_BIT];
      end
      default: begin
        write_slverr = 1'b1;
      end
    endcase
  end

  // CONFIGURATION AND OPERANDS
  // Only the strobed bytes of the addressed register change
  always_comb begin
    case (write_addr)
      REG_ETYPE: write_old = DATA_W'(etype_q);
      REG_TAG_TYPES: write_old = read_view_tag_types;
      REG_PIPE_TTL: write_old = DATA_W'(pipe_ttl_q);
      REG_IRQ_ENABLE: write_old = read_view_irq_enable;
      default: write_old = '0;
    endcase
  end

  assign write_new = (write_old & ~strobe_mask) | write_bits;

  always_ff @(posedge clk) begin
    if (rst) begin
      etype_q      <= ETYPE_MPLS_DEFAULT;
      tag_type0_q  <= TAG_TYPE0_DEFAULT;
      tag_type1_q  <= TAG_TYPE1_DEFAULT;
      pipe_ttl_q   <= PIPE_TTL_DEFAULT;
      irq_enable_q <= 1'b0;
    end else if (write_exec) begin
      case (write_addr)
        REG_ETYPE: etype_q <= write_new[ETYPE_W-1:0];
        REG_TAG_TYPES: begin
          tag_type0_q <= write_new[TAG_TYPES_TYPE0_LSB+:ETYPE_W];
          tag_type1_q <= write_new[TAG_TYPES_TYPE1_LSB+:ETYPE_W];
        end
        REG_PIPE_TTL: pipe_ttl_q <= write_new[TTL_W-1:0];
        REG_IRQ_ENABLE: irq_enable_q <= write_new[IRQ_ENABLE_STICKY_BIT];
        default: begin
        end
      endcase
    end
  end

  assign cfg.etype_mpls = etype_q;
  assign cfg.tag_type0 = tag_type0_q;
  assign cfg.tag_type1 = tag_type1_q;
  assign cfg.pipe_ttl = pipe_ttl_q;

  // COMMAND WORDS AND ERROR FLAGS
  assign write_word = {
    write_addr == REG_CMD3, write_addr == REG_CMD2, write_addr == REG_CMD1, write_addr == REG_CMD0
  };
  assign write_err = write_addr == REG_ERR_FLAGS;

  cal_cmd_words #(
      .ERR_W        (ERR_FLAGS_W),
      .PUSH_FULL_BIT(ERR_PUSH_FULL)
  ) u_cmd_words (
      .clk        (clk),
      .rst        (rst),
      .write_exec (write_exec),
      .write_word (write_word),
      .write_err  (write_err),
      .strobe_mask(strobe_mask),
      .write_bits (write_bits),
      .push_refuse(push_refuse),
      .words      (cmd_word),
      .err_flags  (err_flags_q),
      .full       (cmd.full),
      .err_set    (cmd.err_set),
      .push       (cmd.push),
      .refused    (cmd.refused),
      .command    (cmd.cmd)
  );

  // STICKY CLEAR AND INTERRUPT
  always_ff @(posedge clk) begin
    if (rst) begin
      sticky_clear_q <= 1'b0;
      irq_q          <= 1'b0;
    end else begin
      sticky_clear_q <= write_exec && sticky_clear;
      irq_q          <= irq_enable_q && stat.sticky_valid;
    end
  end

  assign stat.sticky_clear = sticky_clear_q;
  assign irq               = irq_q;

  // COUNTER HIGH WORD
  always_ff @(posedge clk) begin
    if (rst) begin
      counter_high_q <= '0;
    end else if (read_capture && capture_high) begin
      counter_high_q <= stat.cnt_value[2*DATA_W-1:DATA_W];
    end
  end

  assign stat.cnt_sel = ar_addr_q[COUNTER_SEL_LSB+:COUNTER_SEL_W];

  // READ DECODE
  always_comb begin
    read_view_tag_types = '0;
    read_view_tag_types[TAG_TYPES_TYPE0_LSB+:ETYPE_W] = tag_type0_q;
    read_view_tag_types[TAG_TYPES_TYPE1_LSB+:ETYPE_W] = tag_type1_q;
    read_view_irq_enable = '0;
    read_view_irq_enable[IRQ_ENABLE_STICKY_BIT] = irq_enable_q;
  end

  assign in_counters = (ar_addr_q >= REG_COUNTER_BASE) && (ar_addr_q < COUNTER_END);

  always_comb begin
    read_data = '0;
    read_slverr = 1'b0;
    capture_high = 1'b0;
    if (in_counters) begin
      if (ar_addr_q[$clog2(COUNTER_HIGH_OFFSET)]) begin
        read_data = counter_high_q;
      end else begin
        read_data = stat.cnt_value[DATA_W-1:0];
        capture_high = 1'b1;
      end
    end else begin
      case ({
        ar_addr_q[ADDR_W-1:2], 2'b00
      })
        REG_ID:            read_data = ID_VALUE;
        REG_CONFIG:        read_data = CONFIG_VALUE;
        REG_ETYPE:         read_data = DATA_W'(etype_q);
        REG_TAG_TYPES:     read_data = read_view_tag_types;
        REG_PIPE_TTL:      read_data = DATA_W'(pipe_ttl_q);
        REG_CMD0:          read_data = cmd_word[0];
        REG_CMD1:          read_data = cmd_word[1];
        REG_CMD2:          read_data = cmd_word[2];
        REG_CMD3:          read_data = cmd_word[3];
        REG_CMD_STATUS: begin
          read_data[CMD_STATUS_LEVEL_LSB+:CMD_LEVEL_W] = cmd.level;
          read_data[CMD_STATUS_FULL_BIT]               = cmd.full;
          read_data[CMD_STATUS_SWEEP_BIT]              = cmd.sweep_busy;
        end
        REG_ERR_FLAGS:     read_data = DATA_W'(err_flags_q);
        REG_OPEN_ID:       read_data = cmd.open_id;
        REG_OPEN_STATUS: begin
          read_data[OPEN_STATUS_COUNT_LSB+:TXN_COUNT_W] = cmd.open_count;
          read_data[OPEN_STATUS_POISONED_BIT]           = cmd.open_poisoned;
          read_data[OPEN_STATUS_BLOCK_BIT]              = cmd.open_block;
        end
        REG_LAST_ID:       read_data = cmd.last_id;
        REG_LAST_BOUNDARY: read_data = cmd.last_boundary;
        REG_LAST_STATE:    read_data = DATA_W'(cmd.last_state);
        REG_BASE:          read_data = DATA_W'(cmd.base);
        REG_SEQ_NEXT:      read_data = seq_next;
        REG_STICKY: begin
          read_data[STICKY_CAUSE_LSB+:CAUSE_W] = stat.sticky_cause;
          read_data[STICKY_VALID_BIT]    = stat.sticky_valid;
        end
        REG_IRQ_ENABLE:    read_data = read_view_irq_enable;
        default:           read_slverr = 1'b1;
      endcase
    end
  end

endmodule
