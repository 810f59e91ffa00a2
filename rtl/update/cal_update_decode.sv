// Engine command decode: block base, label checks and the BLOCK command.
module cal_update_decode
  import cal_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = ILM_ENTRIES_MAX,
    localparam int unsigned INDEX_W = $clog2(ILM_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // SEQUENCER
    // verilator lint_off UNUSEDSIGNAL
    // The reserved bits of a command are ignored
    input  cal_cmd_t                    current,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        decode,
    input  logic                        open_poisoned,
    input  logic      [TXN_COUNT_W-1:0] open_count,
    input  logic                        clear_open,
    output logic                        is_nop,
    output logic                        is_stage,
    output logic                        is_commit,
    output logic                        is_abort,
    output logic                        is_local,
    output logic      [ERR_FLAGS_W-1:0] stage_errors,
    output logic      [    INDEX_W-1:0] stage_index,
    output cal_slot_t                   stage_slot,

    // BLOCK COMMAND
    input  logic                   local_valid,
    output logic                   local_done,
    output logic [ERR_FLAGS_W-1:0] local_errors,
    output logic                   local_poison,

    // BASES
    input  logic [LABEL_W-1:0] epoch_base,
    output logic               open_block,
    output logic [LABEL_W-1:0] open_base
);

  localparam logic [LABEL_W-1:0] FIRST_LABEL = LABEL_W'(RESERVED_LABELS);

  logic [LABEL_W-1:0] newest_base;
  logic [LABEL_W:0] difference;
  logic reserved;
  logic out_of_block;

  // OPCODES
  assign is_nop    = (current.opcode == CMD_NOP);
  assign is_stage  = (current.opcode == CMD_STAGE);
  assign is_commit = (current.opcode == CMD_COMMIT);
  assign is_abort  = (current.opcode == CMD_ABORT);
  assign is_local  = (current.opcode == CMD_BLOCK);

  // LABEL CONVERSION
  // The subtraction is registered before the checks, to keep the adder off
  // the sequencer's decisions.
  always_ff @(posedge clk) begin
    newest_base <= open_block ? open_base : epoch_base;
  end

  assign difference = {1'b0, current.label} - {1'b0, newest_base};

  always_ff @(posedge clk) begin
    if (decode) begin
      reserved     <= (current.label < FIRST_LABEL);
      out_of_block <= difference[LABEL_W] || (difference[LABEL_W-1:INDEX_W] != '0);
      stage_index  <= difference[INDEX_W-1:0];
    end
  end

  // Reserved first, then out of block
  always_comb begin
    stage_errors = '0;
    stage_errors[ERR_STAGE_RESERVED] = reserved;
    stage_errors[ERR_STAGE_OUT_OF_BLOCK] = !reserved && out_of_block;
  end

  always_comb begin
    stage_slot.op          = current.op;
    stage_slot.swap_label  = current.swap_label;
    stage_slot.push_label1 = current.push_label1;
    stage_slot.push_label2 = current.push_label2;
    stage_slot.nh          = current.nh;
    stage_slot.ttl_pipe    = current.ttl_pipe;
    stage_slot.tc_set      = current.tc_set;
    stage_slot.tc          = current.tc;
  end

  // BLOCK
  // A BLOCK completes in its check cycle.
  assign local_done = 1'b1;

  always_comb begin
    local_errors = '0;
    local_poison = 1'b0;
    if (open_poisoned) begin
      local_errors[ERR_REFUSED_POISONED] = 1'b1;
    end else if (open_count != '0) begin
      local_errors[ERR_BLOCK_AFTER_STAGE] = 1'b1;
      local_poison = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open_block <= 1'b0;
      open_base  <= '0;
    end else begin
      if (clear_open) begin
        open_block <= 1'b0;
      end
      if (local_valid && !open_poisoned && open_count == '0) begin
        open_block <= 1'b1;
        open_base  <= current.label;
      end
    end
  end

endmodule
