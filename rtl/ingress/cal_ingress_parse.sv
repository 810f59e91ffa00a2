// Two-stage header parser for one frame: tag walk, EtherType match and label stack.
module cal_ingress_parse
  import cal_pkg::*;
  import cal_ingress_pkg::*;
(
    input logic clk,
    input logic rst,

    // CONFIGURATION
    input logic [ETYPE_W-1:0] etype_mpls,
    input logic [ETYPE_W-1:0] tag_type0,
    input logic [ETYPE_W-1:0] tag_type1,

    // HEADER WINDOW, byte i is frame byte WIN_OFFSET + i
    input logic                      win_valid,
    input logic [WIN_BYTES-1:0][7:0] win,
    input logic [   TAIL_W-1:0]      win_tail,

    // RESULT, one cycle later
    output logic       res_valid,
    output cal_parse_t res
);

  // Offsets inside the window
  localparam int unsigned TYPE0_AT = 0;  // frame byte 12
  localparam int unsigned TAG_BYTES = 4;
  localparam int unsigned LABEL_BYTES = 4;
  localparam int unsigned STACK0_AT = 2;  // frame byte 14
  localparam int unsigned ETH_BYTES = 14;  // through the EtherType of an untagged frame
  localparam int unsigned THIRD_TYPE_END = ETH_BYTES + MAX_TAGS * TAG_BYTES;

  // STAGE A: TAG WALK
  logic [ETYPE_W-1:0] type_field[MAX_TAGS+1];
  logic [ MAX_TAGS:0] is_tag;
  logic [ MAX_TAGS:0] is_mpls;

  always_comb begin
    for (int t = 0; t <= MAX_TAGS; t++) begin
      type_field[t] = {win[TYPE0_AT+TAG_BYTES*t], win[TYPE0_AT+TAG_BYTES*t+1]};
      is_tag[t]     = (type_field[t] == tag_type0) || (type_field[t] == tag_type1);
      is_mpls[t]    = type_field[t] == etype_mpls;
    end
  end

  logic [TAG_COUNT_W-1:0]      ntags;
  logic                        tag_depth;
  logic                        mpls;
  logic [STACK_BYTES-1:0][7:0] stack;

  always_comb begin
    tag_depth = is_tag[0] && is_tag[1] && is_tag[2];
    if (is_tag[0] && is_tag[1]) begin
      ntags = TAG_COUNT_W'(2);
      mpls  = is_mpls[2];
    end else if (is_tag[0]) begin
      ntags = TAG_COUNT_W'(1);
      mpls  = is_mpls[1];
    end else begin
      ntags = '0;
      mpls  = is_mpls[0];
    end
    for (int b = 0; b < STACK_BYTES; b++) begin
      unique case (ntags)
        2'd2:    stack[b] = win[STACK0_AT+2*TAG_BYTES+b];
        2'd1:    stack[b] = win[STACK0_AT+TAG_BYTES+b];
        default: stack[b] = win[STACK0_AT+b];
      endcase
    end
  end

  // STAGE REGISTER
  logic                        valid_q;
  logic [TAG_COUNT_W-1:0]      ntags_q;
  logic                        tag_depth_q;
  logic                        mpls_q;
  logic [STACK_BYTES-1:0][7:0] stack_q;
  logic [     TAIL_W-1:0]      tail_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= win_valid;
    end
  end

  always_ff @(posedge clk) begin
    ntags_q     <= ntags;
    tag_depth_q <= tag_depth;
    mpls_q      <= mpls;
    stack_q     <= stack;
    tail_q      <= win_tail;
  end

  // STAGE B: LABEL STACK
  cal_mpls_entry_t [ MAX_LABELS-1:0] entry;
  logic            [ MAX_LABELS-1:0] bos_at;
  logic                              stack_depth;
  logic            [LABEL_IDX_W-1:0] bottom;
  logic            [            3:0] payload_ver;

  always_comb begin
    for (int i = 0; i < MAX_LABELS; i++) begin
      entry[i] = {
        stack_q[LABEL_BYTES*i],
        stack_q[LABEL_BYTES*i+1],
        stack_q[LABEL_BYTES*i+2],
        stack_q[LABEL_BYTES*i+3]
      };
      bos_at[i] = entry[i].bos;
    end
    stack_depth = bos_at == '0;
    bottom      = LABEL_IDX_W'(MAX_LABELS - 1);
    for (int i = MAX_LABELS - 1; i >= 0; i--) begin
      if (bos_at[i]) begin
        bottom = LABEL_IDX_W'(i);
      end
    end
    unique case (bottom)
      2'd0:    payload_ver = stack_q[LABEL_BYTES][7:4];
      2'd1:    payload_ver = stack_q[2*LABEL_BYTES][7:4];
      2'd2:    payload_ver = stack_q[3*LABEL_BYTES][7:4];
      default: payload_ver = stack_q[4*LABEL_BYTES][7:4];
    endcase
  end

  // Frame bytes the walk needs, compared with the bytes the window holds
  logic [BYTE_CNT_W-1:0] tags_end;
  logic [BYTE_CNT_W-1:0] needed;
  logic [BYTE_CNT_W-1:0] held;

  always_comb begin
    tags_end = BYTE_CNT_W'(ETH_BYTES) + BYTE_CNT_W'({ntags_q, 2'b00});
    if (tag_depth_q) begin
      needed = BYTE_CNT_W'(THIRD_TYPE_END);
    end else if (!mpls_q) begin
      needed = tags_end;
    end else if (stack_depth) begin
      needed = tags_end + BYTE_CNT_W'(MAX_LABELS * LABEL_BYTES);
    end else begin
      needed = tags_end + BYTE_CNT_W'({bottom, 2'b00}) + BYTE_CNT_W'(LABEL_BYTES + 1);
    end
    held = BYTE_CNT_W'(SEG_BYTES) + BYTE_CNT_W'(tail_q);
  end

  // RESULT
  always_comb begin
    if (needed > held) begin
      res.cause = CAUSE_TRUNCATED;
    end else if (tag_depth_q) begin
      res.cause = CAUSE_TAG_DEPTH;
    end else if (!mpls_q) begin
      res.cause = CAUSE_NOT_MPLS;
    end else if (stack_depth) begin
      res.cause = CAUSE_STACK_DEPTH;
    end else begin
      res.cause = CAUSE_NONE;
    end
    res.hdr.ntags    = ntags_q;
    res.hdr.label    = entry[0].label;
    res.hdr.tc       = entry[0].tc;
    res.hdr.bos      = entry[0].bos;
    res.hdr.ttl      = entry[0].ttl;
    res.hdr.next_tc  = entry[1].tc;
    res.hdr.next_ttl = entry[1].ttl;
    res.hdr.ip_ver   = payload_ver;
  end

  assign res_valid = valid_q;

endmodule
