// Resolver registers: configuration, command words, status, counters, STICKY and protection views.
module cal_nhr_regs
  import cal_pkg::*;
  import cal_nhr_pkg::*;
  import cal_nhr_regs_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 16384,
    parameter int unsigned BUCKETS = 16384,
    parameter int unsigned PATHS = 4096
) (
    input  logic                            clk,
    input  logic                            rst,
           cal_axil_if.slv                  axi,
           cal_nhr_cmd_if.regs              cmd,
           cal_nhr_cfg_if.regs              cfg,
           cal_nhr_prot_if.regs             prot,
           cal_nhr_event_if.cnt             events,
    input  logic                [SEQ_W-1:0] seq_next,
    output logic                            irq
);

  localparam int unsigned ADDR_W = AXI_ADDR_W;
  localparam int unsigned DATA_W = AXI_DATA_W;
  localparam int unsigned CMD_WORDS = 4;
  localparam int unsigned COUNTER_SEL_LSB = $clog2(NCOUNTER_STRIDE);
  localparam int unsigned COUNTER_SEL_W = $clog2(NHR_COUNTERS);
  localparam int unsigned WINDOW_SEL_LSB = $clog2(NPROT_WINDOW_STRIDE);
  localparam int unsigned WINDOW_SEL_W = $clog2(PROT_WINDOWS);
  localparam int unsigned PROT_EVENTS_W = $clog2(PROT_LANES + 1);

  localparam logic [ADDR_W-1:0] COUNTER_END =
      NREG_COUNTER_BASE + ADDR_W'(NHR_COUNTERS * NCOUNTER_STRIDE);
  localparam logic [ADDR_W-1:0] PROT_DOWN_END =
      NREG_PROT_DOWN_BASE + ADDR_W'(PROT_WINDOWS * NPROT_WINDOW_STRIDE);
  localparam logic [ADDR_W-1:0] PROT_FLAGS_END =
      NREG_PROT_FLAGS_BASE + ADDR_W'(PROT_WINDOWS * NPROT_WINDOW_STRIDE);

  localparam int unsigned FIELD_W = NCONFIG_FIELD_W;
  localparam logic [FIELD_W-1:0] NH_LOG2 = FIELD_W'($clog2(NH_ENTRIES));
  localparam logic [FIELD_W-1:0] CMD_FIFO_LOG2 = FIELD_W'($clog2(CMD_FIFO_DEPTH));
  localparam logic [FIELD_W-1:0] DFIFO_LOG2 = FIELD_W'($clog2(NHR_DFIFO_BEATS));
  localparam logic [FIELD_W-1:0] TXN_LOG2 = FIELD_W'($clog2(TXN_MAX_ENTRIES));
  localparam logic [FIELD_W-1:0] BUCKETS_LOG2 = FIELD_W'($clog2(BUCKETS));
  localparam logic [FIELD_W-1:0] PATHS_LOG2 = FIELD_W'($clog2(PATHS));
  localparam logic [FIELD_W-1:0] GROUPS_LOG2 = FIELD_W'($clog2(GROUPS));
  localparam logic [DATA_W-1:0] CONFIG_VALUE =
      (DATA_W'(NH_LOG2) << NCONFIG_NH_LOG2_LSB)
      | (DATA_W'(CMD_FIFO_LOG2) << NCONFIG_CMD_FIFO_LOG2_LSB)
      | (DATA_W'(DFIFO_LOG2) << NCONFIG_DFIFO_LOG2_LSB)
      | (DATA_W'(TXN_LOG2) << NCONFIG_TXN_LOG2_LSB);
  localparam logic [DATA_W-1:0] SIZES_VALUE =
      (DATA_W'(BUCKETS_LOG2) << NSIZES_BUCKETS_LOG2_LSB)
      | (DATA_W'(PATHS_LOG2) << NSIZES_PATHS_LOG2_LSB)
      | (DATA_W'(GROUPS_LOG2) << NSIZES_GROUPS_LOG2_LSB);

  // Places and frame numbers are compared on their low bits. A pending input cause is ahead of the
  // frames ended by at most the frames the resolver holds and those in the event stages.
  typedef logic [NHR_PLACE_W-1:0] place_t;

  // WRITE CHANNEL
  logic                                                write_exec;
  logic     [         ADDR_W-1:0]                      write_addr;
  logic     [         DATA_W-1:0]                      strobe_mask;
  logic     [         DATA_W-1:0]                      write_bits;
  logic                                                write_slverr;
  logic                                                write_prot_flags;
  logic                                                push_refuse;
  logic                                                sticky_clear;
  logic     [         DATA_W-1:0]                      write_old;
  logic     [         DATA_W-1:0]                      write_new;

  // READ CHANNEL
  logic     [         ADDR_W-1:0]                      read_addr;
  logic                                                read_capture;
  logic     [         DATA_W-1:0]                      read_data;
  logic                                                read_slverr;
  logic                                                in_counters;
  logic                                                in_prot_down;
  logic                                                in_prot_flags;
  logic                                                capture_high;
  logic     [  COUNTER_SEL_W-1:0]                      counter_sel;
  logic     [      COUNTER_W-1:0]                      counter_value;
  logic     [         DATA_W-1:0]                      counter_high_q;
  logic     [   WINDOW_SEL_W-1:0]                      read_window;
  logic     [         DATA_W-1:0]                      prot_word_q;

  // REGISTERS
  logic     [               15:0]                      etype_q;
  logic     [               15:0]                      tag_type0_q;
  logic     [               15:0]                      tag_type1_q;
  logic     [  HASH_FIELDS_W-1:0]                      hash_fields_q;
  logic     [         HASH_W-1:0]                      hash_seed_q;
  logic     [      CMD_WORDS-1:0]                      write_word;
  logic                                                write_err;
  logic     [      CMD_WORDS-1:0][         DATA_W-1:0] cmd_word;
  logic     [NHR_ERR_FLAGS_W-1:0]                      err_flags_q;
  logic                                                sticky_clear_q;
  logic     [  NIRQ_ENABLE_W-1:0]                      irq_enable_q;
  logic                                                any_flag_q;
  logic                                                irq_q;
  logic                                                prot_clear_q;
  logic     [   WINDOW_SEL_W-1:0]                      prot_window_q;
  logic     [         DATA_W-1:0]                      prot_mask_q;
  logic     [         DATA_W-1:0]                      read_view_tag_types;

  // EVENT STAGE
  // verilator lint_off UNUSEDSIGNAL
  // Only the low bits of a place are compared
  logic     [          SEQ_W-1:0]                      input_place;
  // verilator lint_on UNUSEDSIGNAL
  nhr_end_t [       NHR_ENDS-1:0]                      ends_q;
  logic     [      REFUSED_W-1:0]                      refused_contract_q;
  logic     [         RUNS_W-1:0]                      contract_events_q;
  logic                                                input_valid_q;
  place_t                                              input_place_q;
  logic     [  PROT_EVENTS_W-1:0]                      prot_events_q;

  // COUNTERS AND STICKY
  logic     [   NHR_COUNTERS-1:0][NHR_INCREMENT_W-1:0] increment;
  logic     [   NHR_COUNTERS-1:0][NHR_INCREMENT_W-1:0] increment_q;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic     [   NHR_COUNTERS-1:0][      COUNTER_W-1:0] counter;
  place_t                                              ended;
  logic                                                pend_valid;
  place_t                                              pend_place;
  logic                                                edit_first;
  logic                                                take_input;
  // verilator lint_on UNUSEDSIGNAL
  logic     [       NHR_ENDS-1:0]                      end_valid;
  logic     [       NHR_ENDS-1:0]                      end_named;
  logic     [       NHR_ENDS-1:0][    NHR_CAUSE_W-1:0] end_cause;
  logic                                                sticky_valid;
  logic     [    NHR_CAUSE_W-1:0]                      sticky_cause;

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
      .read_addr   (read_addr),
      .read_capture(read_capture),
      .read_data   (read_data),
      .read_slverr (read_slverr)
  );

  // WRITE DECODE
  assign write_prot_flags = (write_addr >= NREG_PROT_FLAGS_BASE) && (write_addr < PROT_FLAGS_END);

  always_comb begin
    write_slverr = 1'b0;
    sticky_clear = 1'b0;
    case (write_addr)
      NREG_ETYPE, NREG_TAG_TYPES, NREG_HASH_FIELDS, NREG_HASH_SEED, NREG_CMD0, NREG_CMD1,
          NREG_CMD2, NREG_IRQ_ENABLE, NREG_ERR_FLAGS: begin
      end
      NREG_CMD3: begin
        write_slverr = push_refuse;
      end
      NREG_STICKY: begin
        sticky_clear = write_bits[NSTICKY_VALID_BIT];
      end
      default: begin
        write_slverr = !write_prot_flags;
      end
    endcase
  end

  // CONFIGURATION AND OPERANDS
  // Only the strobed bytes of the addressed register change
  always_comb begin
    case (write_addr)
      NREG_ETYPE: write_old = DATA_W'(etype_q);
      NREG_TAG_TYPES: write_old = read_view_tag_types;
      NREG_HASH_FIELDS: write_old = DATA_W'(hash_fields_q);
      NREG_HASH_SEED: write_old = hash_seed_q;
      NREG_IRQ_ENABLE: write_old = DATA_W'(irq_enable_q);
      default: write_old = '0;
    endcase
  end

  assign write_new = (write_old & ~strobe_mask) | write_bits;

  always_ff @(posedge clk) begin
    if (rst) begin
      etype_q       <= NETYPE_DEFAULT;
      tag_type0_q   <= NTAG_TYPE0_DEFAULT;
      tag_type1_q   <= NTAG_TYPE1_DEFAULT;
      hash_fields_q <= NHASH_FIELDS_DEFAULT;
      hash_seed_q   <= NHASH_SEED_DEFAULT;
      irq_enable_q  <= '0;
    end else if (write_exec) begin
      case (write_addr)
        NREG_ETYPE: etype_q <= write_new[15:0];
        NREG_TAG_TYPES: begin
          tag_type0_q <= write_new[NTAG_TYPES_TYPE0_LSB+:16];
          tag_type1_q <= write_new[NTAG_TYPES_TYPE1_LSB+:16];
        end
        NREG_HASH_FIELDS: hash_fields_q <= write_new[HASH_FIELDS_W-1:0];
        NREG_HASH_SEED: hash_seed_q <= write_new;
        NREG_IRQ_ENABLE: irq_enable_q <= write_new[NIRQ_ENABLE_W-1:0];
        default: begin
        end
      endcase
    end
  end

  assign cfg.etype = etype_q;
  assign cfg.tag_type[0] = tag_type0_q;
  assign cfg.tag_type[1] = tag_type1_q;
  assign cfg.hash_fields = hash_fields_q;
  assign cfg.hash_seed = hash_seed_q;

  // COMMAND WORDS AND ERROR FLAGS
  assign write_word = {
    write_addr == NREG_CMD3,
    write_addr == NREG_CMD2,
    write_addr == NREG_CMD1,
    write_addr == NREG_CMD0
  };
  assign write_err = write_addr == NREG_ERR_FLAGS;

  cal_cmd_words #(
      .ERR_W        (NHR_ERR_FLAGS_W),
      .PUSH_FULL_BIT(NERR_PUSH_FULL)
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

  // PROTECTION FLAG CLEAR
  always_ff @(posedge clk) begin
    if (rst) begin
      prot_clear_q  <= 1'b0;
      prot_window_q <= '0;
      prot_mask_q   <= '0;
    end else begin
      prot_clear_q <= write_exec && write_prot_flags;
      if (write_exec && write_prot_flags) begin
        prot_window_q <= write_addr[WINDOW_SEL_LSB+:WINDOW_SEL_W];
        prot_mask_q   <= write_bits;
      end
    end
  end

  assign prot.clear_valid  = prot_clear_q;
  assign prot.clear_window = prot_window_q;
  assign prot.clear_mask   = prot_mask_q;

  // STICKY CLEAR AND INTERRUPT
  // The flags are reduced one cycle ahead, to keep the 1,024-input OR out of the interrupt logic
  always_ff @(posedge clk) begin
    if (rst) begin
      sticky_clear_q <= 1'b0;
      any_flag_q     <= 1'b0;
      irq_q          <= 1'b0;
    end else begin
      sticky_clear_q <= write_exec && sticky_clear;
      any_flag_q <= |prot.flags;
      irq_q <= (irq_enable_q[NIRQ_ENABLE_STICKY_BIT] && sticky_valid)
          || (irq_enable_q[NIRQ_ENABLE_FLAGS_BIT] && any_flag_q);
    end
  end

  assign irq = irq_q;

  // EVENT STAGE
  assign input_place = events.input_place;

  // Frame ends, input causes and protection events take the same delay, which keeps the order of
  // input causes against frame ends for STICKY.
  always_ff @(posedge clk) begin
    if (rst) begin
      ends_q             <= '0;
      refused_contract_q <= '0;
      contract_events_q  <= '0;
      input_valid_q      <= 1'b0;
      input_place_q      <= '0;
      prot_events_q      <= '0;
    end else begin
      ends_q             <= events.ends;
      refused_contract_q <= events.refused_contract;
      contract_events_q  <= events.contract_events;
      input_valid_q      <= events.input_valid;
      input_place_q      <= input_place[NHR_PLACE_W-1:0];
      prot_events_q      <= prot.events;
    end
  end

  // INCREMENTS
  always_comb begin
    increment = '0;
    for (int i = 0; i < NHR_ENDS; i++) begin
      if (ends_q[i].valid) begin
        increment[ends_q[i].cause] = increment[ends_q[i].cause] + NHR_INCREMENT_W'(1);
        if (ends_q[i].cause == NCAUSE_NONE) begin
          increment[NCNT_BACKUP] = increment[NCNT_BACKUP] + NHR_INCREMENT_W'(ends_q[i].backup);
          increment[NCNT_UPSTREAM_ERROR] =
              increment[NCNT_UPSTREAM_ERROR] + NHR_INCREMENT_W'(ends_q[i].mac_error);
        end
      end
    end
    increment[NCAUSE_CONTRACT] = increment[NCAUSE_CONTRACT] + NHR_INCREMENT_W'(refused_contract_q);
    increment[NCNT_PROT_EVENT] = NHR_INCREMENT_W'(prot_events_q);
    increment[NCNT_CONTRACT_EVENT] = NHR_INCREMENT_W'(contract_events_q);
  end

  // COUNTERS
  always_ff @(posedge clk) begin
    if (rst) begin
      increment_q <= '0;
    end else begin
      increment_q <= increment;
    end
  end

  cal_event_counters #(
      .COUNTERS(NHR_COUNTERS),
      .INC_W   (NHR_INCREMENT_W),
      .CNT_W   (COUNTER_W)
  ) u_counters (
      .clk      (clk),
      .rst      (rst),
      .increment(increment_q),
      .sel      (counter_sel),
      .value    (counter_value),
      .count    (counter)
  );

  // STICKY FIRST CAUSE
  always_comb begin
    for (int i = 0; i < NHR_ENDS; i++) begin
      end_valid[i] = ends_q[i].valid;
      end_named[i] = ends_q[i].valid && ends_q[i].cause != NCAUSE_NONE;
      end_cause[i] = ends_q[i].cause;
    end
  end

  cal_sticky_first #(
      .ENDS   (NHR_ENDS),
      .CAUSE_W(NHR_CAUSE_W),
      .PLACE_W(NHR_PLACE_W)
  ) u_sticky (
      .clk         (clk),
      .rst         (rst),
      .end_valid   (end_valid),
      .end_named   (end_named),
      .end_cause   (end_cause),
      .input_valid (input_valid_q),
      .input_cause (NCAUSE_CONTRACT),
      .input_place (input_place_q),
      .clear       (sticky_clear_q),
      .sticky_valid(sticky_valid),
      .sticky_cause(sticky_cause),
      .ended       (ended),
      .pend_valid  (pend_valid),
      .pend_place  (pend_place),
      .edit_first  (edit_first),
      .take_input  (take_input)
  );

  // READ SELECT
  // Counters and protection windows are selected from the held address a cycle before the data is
  // registered, so a read returns their value of the previous cycle.
  assign in_counters   = (read_addr >= NREG_COUNTER_BASE) && (read_addr < COUNTER_END);
  assign in_prot_down  = (read_addr >= NREG_PROT_DOWN_BASE) && (read_addr < PROT_DOWN_END);
  assign in_prot_flags = (read_addr >= NREG_PROT_FLAGS_BASE) && (read_addr < PROT_FLAGS_END);
  assign counter_sel   = in_counters ? read_addr[COUNTER_SEL_LSB+:COUNTER_SEL_W] : '0;
  assign read_window   = read_addr[WINDOW_SEL_LSB+:WINDOW_SEL_W];

  always_ff @(posedge clk) begin
    if (rst) begin
      prot_word_q <= '0;
    end else if (in_prot_flags) begin
      prot_word_q <= prot.flags[read_window*NPROT_WINDOW_GROUPS+:NPROT_WINDOW_GROUPS];
    end else begin
      prot_word_q <= prot.down[read_window*NPROT_WINDOW_GROUPS+:NPROT_WINDOW_GROUPS];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      counter_high_q <= '0;
    end else if (read_capture && capture_high) begin
      counter_high_q <= counter_value[2*DATA_W-1:DATA_W];
    end
  end

  // READ DECODE
  always_comb begin
    read_view_tag_types = '0;
    read_view_tag_types[NTAG_TYPES_TYPE0_LSB+:16] = tag_type0_q;
    read_view_tag_types[NTAG_TYPES_TYPE1_LSB+:16] = tag_type1_q;
  end

  always_comb begin
    read_data = '0;
    read_slverr = 1'b0;
    capture_high = 1'b0;
    if (in_counters) begin
      if (read_addr[$clog2(NCOUNTER_HIGH_OFFSET)]) begin
        read_data = counter_high_q;
      end else begin
        read_data = counter_value[DATA_W-1:0];
        capture_high = 1'b1;
      end
    end else if (in_prot_down || in_prot_flags) begin
      read_data = prot_word_q;
    end else begin
      case ({
        read_addr[ADDR_W-1:2], 2'b00
      })
        NREG_ID:            read_data = NHR_ID_VALUE;
        NREG_CONFIG:        read_data = CONFIG_VALUE;
        NREG_SIZES:         read_data = SIZES_VALUE;
        NREG_ETYPE:         read_data = DATA_W'(etype_q);
        NREG_TAG_TYPES:     read_data = read_view_tag_types;
        NREG_HASH_FIELDS:   read_data = DATA_W'(hash_fields_q);
        NREG_HASH_SEED:     read_data = hash_seed_q;
        NREG_CMD0:          read_data = cmd_word[0];
        NREG_CMD1:          read_data = cmd_word[1];
        NREG_CMD2:          read_data = cmd_word[2];
        NREG_CMD3:          read_data = cmd_word[3];
        NREG_CMD_STATUS: begin
          read_data[NCMD_STATUS_LEVEL_LSB+:CMD_LEVEL_W] = cmd.level;
          read_data[NCMD_STATUS_FULL_BIT]               = cmd.full;
          read_data[NCMD_STATUS_SWEEP_BIT]              = cmd.sweep_busy;
        end
        NREG_ERR_FLAGS:     read_data = DATA_W'(err_flags_q);
        NREG_OPEN_ID:       read_data = cmd.open_id;
        NREG_OPEN_STATUS: begin
          read_data[NOPEN_STATUS_COUNT_LSB+:TXN_COUNT_W] = cmd.open_count;
          read_data[NOPEN_STATUS_POISONED_BIT]           = cmd.open_poisoned;
        end
        NREG_LAST_ID:       read_data = cmd.last_id;
        NREG_LAST_BOUNDARY: read_data = cmd.last_boundary;
        NREG_LAST_STATE:    read_data = DATA_W'(cmd.last_state);
        NREG_SEQ_NEXT:      read_data = seq_next;
        NREG_STICKY: begin
          read_data[NSTICKY_CAUSE_LSB+:NHR_CAUSE_W] = sticky_cause;
          read_data[NSTICKY_VALID_BIT]              = sticky_valid;
        end
        NREG_IRQ_ENABLE:    read_data = DATA_W'(irq_enable_q);
        default:            read_slverr = 1'b1;
      endcase
    end
  end

endmodule
