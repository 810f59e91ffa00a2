// Header parse and key assembly of one hash lane.
module cal_nhr_hash_parse
  import cal_nhr_pkg::*;
(
    input logic clk,

    // CONFIGURATION
    input logic [             15:0]       etype_mpls,
    input logic [              1:0][15:0] tag_type,
    input logic [HASH_FIELDS_W-1:0]       hash_fields,

    // WINDOW
    input logic [NHR_WINDOW_LEN_W-1:0]      len,
    input logic [NHR_WINDOW_BYTES-1:0][7:0] bytes,

    // KEY, from the second stage register
    output nhr_key_t key
);

  // Frame offsets
  localparam int unsigned TYPE_AT = 12;
  localparam int unsigned TAG_BYTES = 4;
  localparam int unsigned TAGS_MAX = 2;
  localparam int unsigned STACK_AT = 14;  // first label of an untagged frame
  localparam int unsigned LABEL_BYTES = 4;
  localparam int unsigned MAC_BYTES = 6;
  localparam int unsigned LABEL_W = 20;
  localparam int unsigned RESERVED_LABELS = 16;
  localparam int unsigned LANES_W = HASH_LABELS * LABEL_W;

  // A payload starts at 14 + 4m, m = 0 to 10
  localparam int unsigned STARTS = TAGS_MAX + HASH_LABELS + 1;
  localparam int unsigned REGION_BYTES = 64;  // IPv4 ports lie at most 63 bytes in
  localparam int unsigned PADDED_BYTES = NHR_WINDOW_BYTES + REGION_BYTES;
  localparam int unsigned OFFSET_W = 8;

  // IPv4 header
  localparam int unsigned V4_FLAGS_AT = 6;
  localparam int unsigned V4_PROTO_AT = 9;
  localparam int unsigned V4_SRC_AT = 12;
  localparam int unsigned V4_DST_AT = 16;
  localparam int unsigned V4_WORD_BYTES = 4;
  localparam int unsigned V4_IHL_MIN = 5;
  localparam int unsigned V4_ADDR_W = 32;

  // IPv6 header
  localparam int unsigned V6_FLOW_AT = 0;
  localparam int unsigned V6_NEXT_AT = 6;
  localparam int unsigned V6_SRC_AT = 8;
  localparam int unsigned V6_DST_AT = 24;
  localparam int unsigned V6_PORTS_AT = 40;
  localparam int unsigned V6_ADDR_BYTES = 16;

  localparam int unsigned PORT_BYTES = 2;
  localparam int unsigned FLOW_BYTES = 4;
  localparam logic [3:0] VERSION_IPV4 = 4'd4;
  localparam logic [3:0] VERSION_IPV6 = 4'd6;

  typedef enum logic [2:0] {
    CLASS_NONE  = 3'd0,  // a type lies outside the window
    CLASS_OTHER = 3'd1,
    CLASS_MPLS  = 3'd2,
    CLASS_IPV4  = 3'd3,
    CLASS_IPV6  = 3'd4
  } class_e;

  typedef struct packed {
    logic [LABEL_W-1:0] label;
    logic [2:0]         tc;
    logic               bos;
    logic [7:0]         ttl;
  } entry_t;

  typedef struct packed {
    logic [HASH_LABELS-1:0] read;        // reached by the walk and held
    logic [HASH_LABELS-1:0] bottom;      // one-hot, the label with S set
    logic [HASH_LABELS-1:0] entropy_at;  // one-hot, the entropy label
  } walk_t;

  // Walk of one candidate stack. The lowest indicator followed by a held label wins.
  function automatic walk_t walk_stack(input entry_t [HASH_LABELS-1:0] entry,
                                       input logic [HASH_LABELS-1:0] held);
    logic reached;
    walk_stack = '0;
    reached = 1'b1;
    for (int j = 0; j < HASH_LABELS; j++) begin
      walk_stack.read[j] = reached && held[j];
      walk_stack.bottom[j] = walk_stack.read[j] && entry[j].bos;
      reached = walk_stack.read[j] && !entry[j].bos;
    end
    for (int j = HASH_LABELS - 2; j >= 0; j--) begin
      if (walk_stack.read[j+1] && entry[j].label == LABEL_W'(ENTROPY_INDICATOR)) begin
        walk_stack.entropy_at = HASH_LABELS'(1) << (j + 1);
      end
    end
  endfunction

  // Field ends at or before the last byte held
  function automatic logic fits(input logic [OFFSET_W-1:0] start, input int unsigned field_end,
                                input logic [NHR_WINDOW_LEN_W-1:0] held);
    return int'(start) + field_end <= int'(held);
  endfunction

  // Payload field ending field_end bytes after the selected start lies within the bytes held
  function automatic logic held_after(input logic [STARTS-1:0] start_sel,
                                      input int unsigned field_end,
                                      input logic [NHR_WINDOW_LEN_W-1:0] held);
    held_after = 1'b0;
    for (int i = 0; i < STARTS; i++) begin
      if (start_sel[i] && int'(held) >= STACK_AT + LABEL_BYTES * i + field_end) begin
        held_after = 1'b1;
      end
    end
  endfunction

  // STAGE 1: TAG WALK AND LABEL STACK
  // Every tag count gets its own type match and stack walk, and the count picks one at the end.
  logic   [  TAGS_MAX:0][           15:0] type_field;
  logic   [  TAGS_MAX:0]                  type_held;
  logic   [TAGS_MAX-1:0]                  is_tag;  // a third tag type is another EtherType
  logic   [  TAGS_MAX:0]                  is_mpls;
  logic   [  TAGS_MAX:0]                  is_ipv4;
  logic   [  TAGS_MAX:0]                  is_ipv6;
  logic   [  TAGS_MAX:0][HASH_LABELS-1:0] held_at;
  walk_t  [  TAGS_MAX:0]                  walk_at;
  entry_t [  TAGS_MAX:0][HASH_LABELS-1:0] entry_at;

  always_comb begin
    for (int t = 0; t <= TAGS_MAX; t++) begin
      type_field[t] = {bytes[TYPE_AT+TAG_BYTES*t], bytes[TYPE_AT+TAG_BYTES*t+1]};
      type_held[t] = len >= NHR_WINDOW_LEN_W'(TYPE_AT + TAG_BYTES * t + 2);
      is_mpls[t] = type_held[t] && type_field[t] == etype_mpls;
      is_ipv4[t] = type_held[t] && type_field[t] == ETYPE_IPV4;
      is_ipv6[t] = type_held[t] && type_field[t] == ETYPE_IPV6;
      for (int j = 0; j < HASH_LABELS; j++) begin
        entry_at[t][j] = {
          bytes[STACK_AT+TAG_BYTES*t+LABEL_BYTES*j],
          bytes[STACK_AT+TAG_BYTES*t+LABEL_BYTES*j+1],
          bytes[STACK_AT+TAG_BYTES*t+LABEL_BYTES*j+2],
          bytes[STACK_AT+TAG_BYTES*t+LABEL_BYTES*j+3]
        };
        held_at[t][j] = len >= NHR_WINDOW_LEN_W'(STACK_AT + TAG_BYTES * t + LABEL_BYTES * (j + 1));
      end
      walk_at[t] = walk_stack(entry_at[t], held_at[t]);
    end
    for (int t = 0; t < TAGS_MAX; t++) begin
      is_tag[t] = type_held[t] && (type_field[t] == tag_type[0] || type_field[t] == tag_type[1]);
    end
  end

  logic   [            1:0] tags;
  class_e                   frame_class;
  logic   [HASH_LABELS-1:0] read;
  logic   [     TAGS_MAX:0] tag_sel;  // one-hot tag count
  logic   [    LANES_W-1:0] label;  // lane 0 in the top bits
  logic   [     STARTS-1:0] start_sel;

  always_comb begin
    if (is_tag[0] && is_tag[1]) begin
      tags = 2'd2;
    end else if (is_tag[0]) begin
      tags = 2'd1;
    end else begin
      tags = 2'd0;
    end

    // Class and payload start, one-hot in m, found for every tag count beside the type match
    frame_class = CLASS_NONE;
    read = '0;
    tag_sel = '0;
    label = '0;
    start_sel = '0;
    for (int t = 0; t <= TAGS_MAX; t++) begin
      if (tags == 2'(t)) begin
        read = walk_at[t].read;
        tag_sel[t] = 1'b1;
        for (int j = 0; j < HASH_LABELS; j++) begin
          label[LABEL_W*(HASH_LABELS-1-j)+:LABEL_W] = entry_at[t][j].label;
        end
        if (is_mpls[t]) begin
          frame_class = CLASS_MPLS;
          start_sel   = STARTS'({walk_at[t].bottom, 1'b0}) << t;
        end else if (is_ipv4[t]) begin
          frame_class = CLASS_IPV4;
          start_sel   = STARTS'(1) << t;
        end else if (is_ipv6[t]) begin
          frame_class = CLASS_IPV6;
          start_sel   = STARTS'(1) << t;
        end else if (type_held[t]) begin
          frame_class = CLASS_OTHER;
        end
      end
    end
  end

  // STAGE 1 REGISTER
  class_e                                         class_q;
  logic   [     HASH_LABELS-1:0]                  read_q;
  logic   [          TAGS_MAX:0]                  tag_sel_q;
  logic   [          TAGS_MAX:0][HASH_LABELS-1:0] entropy_at_q;  // one for each tag count
  logic   [          STARTS-1:0]                  start_sel_q;
  logic   [         LANES_W-1:0]                  label_q;
  logic   [   HASH_FIELDS_W-1:0]                  fields_q;
  logic   [NHR_WINDOW_LEN_W-1:0]                  len_q;
  logic   [NHR_WINDOW_BYTES-1:0][            7:0] bytes_q;

  always_ff @(posedge clk) begin
    class_q   <= frame_class;
    read_q    <= read;
    tag_sel_q <= tag_sel;
    for (int t = 0; t <= TAGS_MAX; t++) begin
      entropy_at_q[t] <= walk_at[t].entropy_at;
    end
    start_sel_q <= start_sel;
    label_q     <= label;
    fields_q    <= hash_fields;
    len_q       <= len;
    bytes_q     <= bytes;
  end

  // STAGE 2: LABEL LANES
  logic [HASH_LABELS-1:0] entropy_at;
  logic                   entropy_on;
  logic [    LABEL_W-1:0] entropy_label;
  logic [    LANES_W-1:0] lane;  // lane 0 in the top bits

  always_comb begin
    // The indicator search is chosen by the tag count here, to keep it off the first stage's path
    entropy_at = '0;
    for (int t = 0; t <= TAGS_MAX; t++) begin
      entropy_at = entropy_at | (entropy_at_q[t] & {HASH_LABELS{tag_sel_q[t]}});
    end
    entropy_on = class_q == CLASS_MPLS && entropy_at != '0 && fields_q[HF_LABELS];
    entropy_label = '0;
    for (int j = 0; j < HASH_LABELS; j++) begin
      entropy_label = entropy_label |
          (label_q[LABEL_W*(HASH_LABELS-1-j)+:LABEL_W] & {LABEL_W{entropy_at[j]}});
      if (read_q[j] &&
          label_q[LABEL_W*(HASH_LABELS-1-j)+:LABEL_W] >= LABEL_W'(RESERVED_LABELS)) begin
        lane[LABEL_W*(HASH_LABELS-1-j)+:LABEL_W] = label_q[LABEL_W*(HASH_LABELS-1-j)+:LABEL_W];
      end else begin
        lane[LABEL_W*(HASH_LABELS-1-j)+:LABEL_W] = '0;
      end
    end
    if (entropy_on) begin
      lane = {entropy_label, (LANES_W - LABEL_W)'(0)};
    end
    if (class_q != CLASS_MPLS || !fields_q[HF_LABELS]) begin
      lane = '0;
    end
  end

  // STAGE 2: PAYLOAD REGION
  // The start is one-hot, so the held checks and the version test run beside the byte shifter.
  logic          [PADDED_BYTES-1:0][7:0] padded;
  logic          [REGION_BYTES-1:0][7:0] region;
  logic          [    OFFSET_W-1:0]      start;
  logic                                  version_ipv4;
  logic                                  version_ipv6;
  nhr_key_kind_e                         kind;

  always_comb begin
    padded = {(REGION_BYTES * 8)'(0), bytes_q};
    region = '0;
    start = '0;
    version_ipv4 = 1'b0;
    version_ipv6 = 1'b0;
    for (int i = 0; i < STARTS; i++) begin
      for (int b = 0; b < REGION_BYTES; b++) begin
        region[b] = region[b] | (padded[STACK_AT+LABEL_BYTES*i+b] & {8{start_sel_q[i]}});
      end
      start = start | (OFFSET_W'(STACK_AT + LABEL_BYTES * i) & {OFFSET_W{start_sel_q[i]}});
      version_ipv4 = version_ipv4 ||
          (start_sel_q[i] && bytes_q[STACK_AT+LABEL_BYTES*i][7:4] == VERSION_IPV4);
      version_ipv6 = version_ipv6 ||
          (start_sel_q[i] && bytes_q[STACK_AT+LABEL_BYTES*i][7:4] == VERSION_IPV6);
    end

    unique case (class_q)
      CLASS_MPLS: begin
        if (entropy_on) begin
          kind = KIND_ENTROPY;
        end else if (version_ipv4 && held_after(start_sel_q, 1, len_q)) begin
          kind = KIND_IPV4;
        end else if (version_ipv6 && held_after(start_sel_q, 1, len_q)) begin
          kind = KIND_IPV6;
        end else begin
          kind = KIND_NONE;
        end
      end
      CLASS_IPV4:  kind = KIND_IPV4;
      CLASS_IPV6:  kind = KIND_IPV6;
      CLASS_OTHER: kind = KIND_MAC;
      default:     kind = KIND_NONE;
    endcase
  end

  // KEY FIELDS TAKEN
  // A field is taken when its kind and group select it and it lies within the bytes held.
  typedef struct packed {
    logic macs;
    logic v4_src;
    logic v4_dst;
    logic v4_proto;
    logic v4_ports;
    logic v6_src;
    logic v6_dst;
    logic v6_flow;
    logic v6_next;
    logic v6_ports;
  } take_t;

  logic  [         3:0] ihl;
  logic                 fragment;
  logic                 v4_ports;
  logic  [OFFSET_W-1:0] v4_ports_at;
  logic                 v6_ports;
  take_t                take;

  always_comb begin
    ihl = region[0][3:0];
    fragment = region[V4_FLAGS_AT][5] || region[V4_FLAGS_AT][4:0] != '0 ||
        region[V4_FLAGS_AT+1] != '0;
    v4_ports = (region[V4_PROTO_AT] == PROTO_TCP || region[V4_PROTO_AT] == PROTO_UDP) &&
        ihl >= 4'(V4_IHL_MIN) && !fragment;
    v4_ports_at = start + OFFSET_W'({ihl, 2'b00});
    v6_ports = region[V6_NEXT_AT] == PROTO_TCP || region[V6_NEXT_AT] == PROTO_UDP;

    take.macs = kind == KIND_MAC && fields_q[HF_MACS];

    take.v4_src = kind == KIND_IPV4 && fields_q[HF_ADDRS] &&
        held_after(start_sel_q, V4_SRC_AT + V4_WORD_BYTES, len_q);
    take.v4_dst = kind == KIND_IPV4 && fields_q[HF_ADDRS] &&
        held_after(start_sel_q, V4_DST_AT + V4_WORD_BYTES, len_q);
    take.v4_proto = kind == KIND_IPV4 && fields_q[HF_PROTO] &&
        held_after(start_sel_q, V4_PROTO_AT + 1, len_q);
    take.v4_ports = kind == KIND_IPV4 && fields_q[HF_PORTS] && v4_ports &&
        fits(v4_ports_at, 2 * PORT_BYTES, len_q);

    take.v6_src = kind == KIND_IPV6 && fields_q[HF_ADDRS] &&
        held_after(start_sel_q, V6_SRC_AT + V6_ADDR_BYTES, len_q);
    take.v6_dst = kind == KIND_IPV6 && fields_q[HF_ADDRS] &&
        held_after(start_sel_q, V6_DST_AT + V6_ADDR_BYTES, len_q);
    take.v6_flow = kind == KIND_IPV6 && fields_q[HF_PROTO] &&
        held_after(start_sel_q, V6_FLOW_AT + FLOW_BYTES, len_q);
    take.v6_next = kind == KIND_IPV6 && fields_q[HF_PROTO] &&
        held_after(start_sel_q, V6_NEXT_AT + 1, len_q);
    take.v6_ports = kind == KIND_IPV6 && fields_q[HF_PORTS] && v6_ports &&
        held_after(start_sel_q, V6_PORTS_AT + 2 * PORT_BYTES, len_q);
  end

  // Network order puts the first byte of a field in its top bits.
  logic     [V4_WORD_BYTES-1:0][7:0] v4_src_bytes;
  logic     [V4_WORD_BYTES-1:0][7:0] v4_dst_bytes;
  logic     [V6_ADDR_BYTES-1:0][7:0] v6_src_bytes;
  logic     [V6_ADDR_BYTES-1:0][7:0] v6_dst_bytes;
  logic     [    MAC_BYTES-1:0][7:0] mac_dst_bytes;
  logic     [    MAC_BYTES-1:0][7:0] mac_src_bytes;
  nhr_key_t                          fixed;  // every field but the IPv4 ports

  always_comb begin
    for (int b = 0; b < V4_WORD_BYTES; b++) begin
      v4_src_bytes[V4_WORD_BYTES-1-b] = region[V4_SRC_AT+b];
      v4_dst_bytes[V4_WORD_BYTES-1-b] = region[V4_DST_AT+b];
    end
    for (int b = 0; b < V6_ADDR_BYTES; b++) begin
      v6_src_bytes[V6_ADDR_BYTES-1-b] = region[V6_SRC_AT+b];
      v6_dst_bytes[V6_ADDR_BYTES-1-b] = region[V6_DST_AT+b];
    end
    for (int b = 0; b < MAC_BYTES; b++) begin
      mac_dst_bytes[MAC_BYTES-1-b] = bytes_q[b];
      mac_src_bytes[MAC_BYTES-1-b] = bytes_q[MAC_BYTES+b];
    end

    fixed       = '0;
    fixed.label = lane;
    fixed.kind  = kind;

    if (take.v6_src) fixed.src = v6_src_bytes;
    if (take.v4_src) fixed.src[V4_ADDR_W-1:0] = v4_src_bytes;
    if (take.macs) fixed.src[8*MAC_BYTES-1:0] = mac_src_bytes;

    if (take.v6_dst) fixed.dst = v6_dst_bytes;
    if (take.v4_dst) fixed.dst[V4_ADDR_W-1:0] = v4_dst_bytes;
    if (take.macs) fixed.dst[8*MAC_BYTES-1:0] = mac_dst_bytes;

    if (take.v6_flow) begin
      fixed.flow = {region[V6_FLOW_AT+1][3:0], region[V6_FLOW_AT+2], region[V6_FLOW_AT+3]};
    end
    if (take.v4_proto) fixed.proto = region[V4_PROTO_AT];
    if (take.v6_next) fixed.proto = region[V6_NEXT_AT];

    if (take.v6_ports) begin
      fixed.src_port = {region[V6_PORTS_AT], region[V6_PORTS_AT+1]};
      fixed.dst_port = {region[V6_PORTS_AT+2], region[V6_PORTS_AT+3]};
    end
  end

  // STAGE 2 REGISTER
  nhr_key_t                         fixed_q;
  logic                             v4_ports_q;
  logic     [             3:0]      ihl_q;
  logic     [REGION_BYTES-1:0][7:0] region_q;

  always_ff @(posedge clk) begin
    fixed_q    <= fixed;
    v4_ports_q <= take.v4_ports;
    ihl_q      <= ihl;
    region_q   <= region;
  end

  // STAGE 3: IPV4 PORTS
  logic [V4_WORD_BYTES-1:0][7:0] v4_port_bytes;

  always_comb begin
    v4_port_bytes = '0;
    for (int h = V4_IHL_MIN; h < 16; h++) begin
      if (ihl_q == 4'(h)) begin
        for (int b = 0; b < V4_WORD_BYTES; b++) begin
          v4_port_bytes[V4_WORD_BYTES-1-b] = region_q[V4_WORD_BYTES*h+b];
        end
      end
    end

    key = fixed_q;
    if (v4_ports_q) begin
      key.src_port = v4_port_bytes[3:2];
      key.dst_port = v4_port_bytes[1:0];
    end
  end

endmodule
