// Rewrite plan of one frame, taken from its lookup result.
module cal_editor_label
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    input  cal_edit_result_t             result,
    input  logic             [TTL_W-1:0] pipe_ttl,
    output cal_frame_t                   frame
);

  localparam int unsigned LABEL_BITS = LABEL_BYTES * 8;

  // Bit offsets in the new label bytes
  localparam int unsigned LABEL0_AT = 0;
  localparam int unsigned LABEL1_AT = 4 * 8;
  localparam int unsigned LABEL2_AT = 8 * 8;
  localparam int unsigned EXPOSED_TC_AT = 2 * 8 + 1;
  localparam int unsigned EXPOSED_TTL_AT = 3 * 8;

  // Label in network order, byte 0 in bits 7:0
  function automatic logic [LABEL_BITS-1:0] label_bytes(input logic [LABEL_W-1:0] label,
                                                        input logic [TC_W-1:0] tc, input logic bos,
                                                        input logic [TTL_W-1:0] ttl);
    logic [LABEL_BITS-1:0] word;
    word = {label, tc, bos, ttl};
    return {word[7:0], word[15:8], word[23:16], word[31:24]};
  endfunction

  cal_slot_t                  slot;
  logic      [     TTL_W-1:0] ttl_next;
  logic      [      TC_W-1:0] mode_tc;
  logic      [     TTL_W-1:0] push_ttl;
  logic      [LABEL_BITS-1:0] swapped;
  logic      [LABEL_BITS-1:0] pushed1;
  logic      [LABEL_BITS-1:0] pushed2;

  assign slot = result.slot;

  // LABEL FIELDS
  assign ttl_next = result.ttl - TTL_W'(1);
  assign mode_tc = slot.tc_set ? slot.tc : result.tc;
  assign push_ttl = slot.ttl_pipe ? pipe_ttl : ttl_next;
  assign swapped = label_bytes(slot.swap_label, result.tc, result.bos, ttl_next);
  assign pushed1 = label_bytes(slot.push_label1, mode_tc, 1'b0, push_ttl);
  assign pushed2 = label_bytes(slot.push_label2, mode_tc, 1'b0, push_ttl);

  // PLAN
  always_comb begin
    frame              = '0;
    frame.cause        = result.cause;
    frame.shift        = SHIFT_NONE;
    frame.edit.ntags   = result.ntags;
    frame.edit.rewrite = REWRITE_SWAP;
    frame.edit.nh      = slot.nh;

    case (slot.op)
      OP_SWAP_PUSH1: begin
        frame.shift                              = SHIFT_GROW4;
        frame.edit.rewrite                       = REWRITE_PUSH1;
        frame.edit.labels[LABEL0_AT+:LABEL_BITS] = pushed1;
        frame.edit.labels[LABEL1_AT+:LABEL_BITS] = swapped;
      end
      OP_SWAP_PUSH2: begin
        frame.shift                              = SHIFT_GROW8;
        frame.edit.rewrite                       = REWRITE_PUSH2;
        frame.edit.labels[LABEL0_AT+:LABEL_BITS] = pushed2;
        frame.edit.labels[LABEL1_AT+:LABEL_BITS] = pushed1;
        frame.edit.labels[LABEL2_AT+:LABEL_BITS] = swapped;
      end
      OP_POP: begin
        frame.shift = SHIFT_SHRINK4;
        if (result.bos) begin
          frame.edit.rewrite   = REWRITE_POP_BOTTOM;
          frame.edit.ipv6      = result.ipv6;
          frame.edit.ttl       = slot.ttl_pipe ? '0 : ttl_next;
          frame.edit.ttl_valid = !slot.ttl_pipe;
        end else begin
          // Exposed label: TC in bits 3:1 of its third byte, TTL in its fourth
          frame.edit.rewrite = slot.ttl_pipe ? REWRITE_POP_TC : REWRITE_POP_TC_TTL;
          frame.edit.labels[EXPOSED_TC_AT+:TC_W] = mode_tc;
          frame.edit.labels[EXPOSED_TTL_AT+:TTL_W] = ttl_next;
        end
      end
      default: begin
        frame.edit.labels[LABEL0_AT+:LABEL_BITS] = swapped;
      end
    endcase
  end

endmodule
