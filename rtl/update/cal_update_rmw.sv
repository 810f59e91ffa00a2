// Shadow control words, their read-modify-write and the pushes to both replicas.
module cal_update_rmw
  import cal_pkg::*;
#(
    parameter int unsigned ENTRIES = ILM_ENTRIES_MAX,
    parameter type SLOT_T = cal_slot_t,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst,
    input logic committed_tag,

    // STAGE PORT
    input  logic                stage_valid,
    input  logic  [INDEX_W-1:0] stage_index,
    input  SLOT_T               stage_slot,
    input  logic                stage_at_limit,
    output logic                stage_ready,
    output logic                stage_done,
    output logic                stage_logged,
    output logic                stage_refused,

    // RETIRE AND ABORT PORT
    input  logic               pass_valid,
    input  logic               pass_abort,
    input  logic [INDEX_W-1:0] pass_index,
    output logic               pass_ready,
    output logic               pass_done,

    // REPLICA WRITES
    output logic                           wr_valid,
    output logic           [ILM_IDX_W-1:0] wr_index,
    output logic                           wr_ctrl_we,
    output cal_ctrl_word_t                 wr_ctrl,      // whole word at wr_index / 8
    output logic                           wr_slot_we,
    output logic                           wr_slot_num,
    output SLOT_T                          wr_slot,
    input  logic                           wr_ready,     // both queues have room
    input  logic                           wr_idle,      // both queues empty and landed
    output logic                           sweeping,
    output logic                           idle
);

  localparam int unsigned NIBBLE_W = $clog2(CTRL_PER_WORD);
  localparam int unsigned WORD_W = INDEX_W - NIBBLE_W;
  localparam int unsigned CTRL_WORDS = ENTRIES / CTRL_PER_WORD;
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(CTRL_WORDS - 1);

  typedef enum logic [2:0] {
    R_SWEEP,
    R_SWEEP_DRAIN,
    R_IDLE,
    R_MODIFY,
    R_WRITE
  } rmw_state_e;

  typedef enum logic [1:0] {
    OP_STAGE,
    OP_RETIRE,
    OP_ABORT
  } rmw_op_e;

  typedef struct packed {
    logic [ILM_IDX_W-1:0] index;
    logic                 ctrl_we;
    cal_ctrl_word_t       ctrl;
    logic                 slot_we;
    logic                 slot_num;
    SLOT_T                slot;
  } write_t;

  rmw_state_e state;
  logic [WORD_W-1:0] sweep_word;
  logic last_grant_pass;  // round robin between the ports
  logic grant_pass;
  logic grant_stage;
  logic accept;

  rmw_op_e op;
  logic [INDEX_W-1:0] op_index;
  SLOT_T op_slot;
  logic op_at_limit;

  write_t pending;
  write_t write;
  logic pending_write;
  logic pending_logged;
  logic pending_refused;

  logic shadow_en;
  logic shadow_we;
  logic [WORD_W-1:0] shadow_addr;
  cal_ctrl_word_t shadow_wdata;
  cal_ctrl_word_t shadow_rdata;

  logic finish;
  logic push;

  // ARBITRATION
  always_comb begin
    grant_pass  = 1'b0;
    grant_stage = 1'b0;
    if (state == R_IDLE) begin
      if (pass_valid && stage_valid) begin
        grant_pass  = !last_grant_pass;
        grant_stage = last_grant_pass;
      end else begin
        grant_pass  = pass_valid;
        grant_stage = stage_valid;
      end
    end
  end

  assign pass_ready = grant_pass;
  assign stage_ready = grant_stage;
  assign accept = grant_pass || grant_stage;

  // OPERATION REGISTERS
  always_ff @(posedge clk) begin
    if (accept) begin
      if (grant_pass) begin
        op       <= pass_abort ? OP_ABORT : OP_RETIRE;
        op_index <= pass_index;
      end else begin
        op       <= OP_STAGE;
        op_index <= stage_index;
      end
      op_slot     <= stage_slot;
      op_at_limit <= stage_at_limit;
    end
  end

  // MODIFY
  cal_ctrl_word_t new_word;
  logic [NIBBLE_W-1:0] nibble;
  cal_ctrl_t old_ctrl;
  cal_ctrl_t new_ctrl;
  logic open_tag;
  logic restage;
  logic fold;
  logic write_needed;
  logic logged;
  logic refused;

  assign nibble   = op_index[NIBBLE_W-1:0];
  assign old_ctrl = shadow_rdata[nibble];
  assign open_tag = !committed_tag;

  always_comb begin
    new_ctrl = old_ctrl;
    restage = old_ctrl.pend && (old_ctrl.tag == open_tag);
    fold = old_ctrl.pend && (old_ctrl.tag == committed_tag);
    write_needed = 1'b0;
    logged = 1'b0;
    refused = 1'b0;
    case (op)
      OP_STAGE: begin
        if (!restage && op_at_limit) begin
          refused = 1'b1;
        end else begin
          write_needed = 1'b1;
          logged = !restage;
          if (fold) begin
            new_ctrl.sel  = !old_ctrl.sel;
            new_ctrl.live = 1'b1;
          end
          new_ctrl.pend = 1'b1;
          new_ctrl.tag  = open_tag;
        end
      end
      OP_RETIRE: begin
        // an entry folded into the open transaction keeps its pend
        if (fold) begin
          write_needed  = 1'b1;
          new_ctrl.sel  = !old_ctrl.sel;
          new_ctrl.pend = 1'b0;
          new_ctrl.live = 1'b1;
        end
      end
      default: begin
        if (restage) begin
          write_needed  = 1'b1;
          new_ctrl.pend = 1'b0;
        end
      end
    endcase
    new_word = shadow_rdata;
    new_word[nibble] = new_ctrl;
  end

  always_ff @(posedge clk) begin
    if (state == R_MODIFY) begin
      pending.index    <= ILM_IDX_W'(op_index);
      pending.ctrl_we  <= 1'b1;
      pending.ctrl     <= new_word;
      pending.slot_we  <= (op == OP_STAGE);
      pending.slot_num <= !new_ctrl.sel;
      pending.slot     <= op_slot;
      pending_write    <= write_needed;
      pending_logged   <= logged;
      pending_refused  <= refused;
    end
  end

  // WRITE
  assign push = (state == R_WRITE) && pending_write && wr_ready;
  assign finish = (state == R_WRITE) && (!pending_write || wr_ready);

  assign stage_done = finish && (op == OP_STAGE);
  assign stage_logged = pending_logged;
  assign stage_refused = pending_refused;
  assign pass_done = finish && (op != OP_STAGE);

  always_comb begin
    wr_valid = 1'b0;
    write    = pending;
    if (state == R_SWEEP) begin
      wr_valid      = wr_ready;
      write         = '0;
      write.index   = ILM_IDX_W'({sweep_word, NIBBLE_W'(0)});
      write.ctrl_we = 1'b1;
    end else if (push) begin
      wr_valid = 1'b1;
    end
  end

  assign wr_index    = write.index;
  assign wr_ctrl_we  = write.ctrl_we;
  assign wr_ctrl     = write.ctrl;
  assign wr_slot_we  = write.slot_we;
  assign wr_slot_num = write.slot_num;
  assign wr_slot     = write.slot;

  // SHADOW
  always_comb begin
    shadow_en    = 1'b0;
    shadow_we    = 1'b0;
    shadow_addr  = op_index[INDEX_W-1:NIBBLE_W];
    shadow_wdata = pending.ctrl;
    if (state == R_SWEEP) begin
      shadow_en    = wr_ready;
      shadow_we    = 1'b1;
      shadow_addr  = sweep_word;
      shadow_wdata = '0;
    end else if (accept) begin
      shadow_en   = 1'b1;
      shadow_addr = grant_pass ? pass_index[INDEX_W-1:NIBBLE_W] : stage_index[INDEX_W-1:NIBBLE_W];
    end else if (push) begin
      shadow_en = 1'b1;
      shadow_we = 1'b1;
    end
  end

  cal_sram_sp #(
      .DEPTH(CTRL_WORDS),
      .WIDTH(CTRL_WORD_W)
  ) u_shadow (
      .clk  (clk),
      .en   (shadow_en),
      .we   (shadow_we),
      .addr (shadow_addr),
      .wdata(shadow_wdata),
      .rdata(shadow_rdata)
  );

  // STATE
  always_ff @(posedge clk) begin
    if (rst) begin
      state           <= R_SWEEP;
      sweep_word      <= '0;
      last_grant_pass <= 1'b0;
    end else begin
      unique case (state)
        R_SWEEP: begin
          if (wr_ready) begin
            sweep_word <= sweep_word + 1'b1;
            if (sweep_word == LAST_WORD) begin
              state <= R_SWEEP_DRAIN;
            end
          end
        end
        R_SWEEP_DRAIN: begin
          if (wr_idle) begin
            state <= R_IDLE;
          end
        end
        R_IDLE: begin
          if (accept) begin
            state           <= R_MODIFY;
            last_grant_pass <= grant_pass;
          end
        end
        R_MODIFY: begin
          state <= R_WRITE;
        end
        default: begin
          if (finish) begin
            state <= R_IDLE;
          end
        end
      endcase
    end
  end

  assign sweeping = (state == R_SWEEP) || (state == R_SWEEP_DRAIN);
  assign idle = (state == R_IDLE);

endmodule
