// Rewrite plan of one frame, taken from its lookup result.
module cal_editor_label
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    // The slot number and the labels below the top are for the checkers
    // verilator lint_off UNUSEDSIGNAL
    input  cal_result_t             result,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [TTL_W-1:0] pipe_ttl,
    output cal_frame_t              frame
);

  localparam int unsigned LABEL_BITS = LABEL_BYTES * 8;
  localparam logic [3:0] IP_VERSION_6 = 4'd6;

  // Bit offsets in the stack: EtherType at byte 0, labels from byte 2
  localparam int unsigned LABEL0_AT = 2 * 8;
  localparam int unsigned LABEL1_AT = 6 * 8;
  localparam int unsigned LABEL2_AT = 10 * 8;
  localparam int unsigned EXPOSED_TC_AT = 4 * 8 + 1;
  localparam int unsigned EXPOSED_TTL_AT = 5 * 8;

  // Label in network order, byte 0 in bits 7:0
  function automatic logic [LABEL_BITS-1:0] label_bytes(input logic [LABEL_W-1:0] label,
                                                        input logic [TC_W-1:0] tc, input logic bos,
                                                        input logic [TTL_W-1:0] ttl);
    logic [LABEL_BITS-1:0] word;
    word = {label, tc, bos, ttl};
    return {word[7:0], word[15:8], word[23:16], word[31:24]};
  endfunction

  cal_slot_t                  slot;
  // verilator lint_off UNUSEDSIGNAL
  cal_hdr_t                   hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic      [     TTL_W-1:0] ttl_next;
  logic      [      TC_W-1:0] mode_tc;
  logic      [     TTL_W-1:0] push_ttl;
  logic      [LABEL_BITS-1:0] swapped;
  logic      [LABEL_BITS-1:0] pushed1;
  logic      [LABEL_BITS-1:0] pushed2;
  logic      [   ETYPE_W-1:0] etype;

  assign slot = result.slot;
  assign hdr  = result.hdr;

  // LABEL FIELDS
  assign ttl_next = hdr.ttl - TTL_W'(1);
  assign mode_tc  = slot.tc_set ? slot.tc : hdr.tc;
  assign push_ttl = slot.ttl_pipe ? pipe_ttl : ttl_next;
  assign swapped  = label_bytes(slot.swap_label, hdr.tc, hdr.bos, ttl_next);
  assign pushed1  = label_bytes(slot.push_label1, mode_tc, 1'b0, push_ttl);
  assign pushed2  = label_bytes(slot.push_label2, mode_tc, 1'b0, push_ttl);
  assign etype    = (hdr.ip_ver == IP_VERSION_6) ? ETYPE_IPV6 : ETYPE_IPV4;

  // PLAN
  always_comb begin
    frame         = '0;
    frame.action  = cause_action(result.cause);
    frame.cause   = result.cause;
    frame.seq     = result.seq;
    frame.ntags   = hdr.ntags;
    frame.nh      = slot.nh;
    frame.shift   = SHIFT_NONE;
    frame.rewrite = REWRITE_SWAP;

    case (slot.op)
      OP_SWAP_PUSH1: begin
        frame.shift                            = SHIFT_GROW4;
        frame.rewrite                          = REWRITE_PUSH1;
        frame.new_bytes[LABEL0_AT+:LABEL_BITS] = pushed1;
        frame.new_bytes[LABEL1_AT+:LABEL_BITS] = swapped;
      end
      OP_SWAP_PUSH2: begin
        frame.shift                            = SHIFT_GROW8;
        frame.rewrite                          = REWRITE_PUSH2;
        frame.new_bytes[LABEL0_AT+:LABEL_BITS] = pushed2;
        frame.new_bytes[LABEL1_AT+:LABEL_BITS] = pushed1;
        frame.new_bytes[LABEL2_AT+:LABEL_BITS] = swapped;
      end
      OP_POP: begin
        frame.shift = SHIFT_SHRINK4;
        if (hdr.bos) begin
          frame.rewrite         = REWRITE_POP_BOTTOM;
          frame.new_bytes[7:0]  = etype[15:8];
          frame.new_bytes[15:8] = etype[7:0];
          frame.ttl             = slot.ttl_pipe ? '0 : ttl_next;
          frame.ttl_valid       = !slot.ttl_pipe;
        end else begin
          // Exposed label: TC in bits 3:1 of its third byte, TTL in its fourth
          frame.rewrite = slot.ttl_pipe ? REWRITE_POP_TC : REWRITE_POP_TC_TTL;
          frame.new_bytes[EXPOSED_TC_AT+:TC_W] = mode_tc;
          frame.new_bytes[EXPOSED_TTL_AT+:TTL_W] = ttl_next;
        end
      end
      default: begin
        frame.new_bytes[LABEL0_AT+:LABEL_BITS] = swapped;
      end
    endcase
  end

endmodule
