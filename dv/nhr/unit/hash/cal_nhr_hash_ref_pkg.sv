// Reference key and CRC of the resolver's flow hash, for the unit testbench.
package cal_nhr_hash_ref_pkg;

  localparam int WINDOW_BYTES = 96;

  typedef struct {
    bit [15:0] etype;
    bit [15:0] tag_type0;
    bit [15:0] tag_type1;
    bit [4:0]  fields;
    bit [31:0] seed;
  } ref_cfg_t;

  typedef byte unsigned window_t[WINDOW_BYTES];

  // KEY LAYOUT
  localparam int LANE_TOP = 511;
  localparam int SRC_LOW = 224;
  localparam int DST_LOW = 96;
  localparam int FLOW_LOW = 76;
  localparam int PROTO_LOW = 68;
  localparam int SPORT_LOW = 52;
  localparam int DPORT_LOW = 36;
  localparam int KIND_LOW = 32;

  localparam bit [3:0] REF_NONE = 4'd0;
  localparam bit [3:0] REF_IPV4 = 4'd1;
  localparam bit [3:0] REF_IPV6 = 4'd2;
  localparam bit [3:0] REF_MAC = 4'd3;
  localparam bit [3:0] REF_ENTROPY = 4'd4;

  // A field is used only when it ends within the bytes the window holds
  function automatic bit lies_within(int len, int at, int size);
    int limit;
    limit = len < WINDOW_BYTES ? len : WINDOW_BYTES;
    return at + size <= limit;
  endfunction

  // Big-endian read of up to four bytes
  function automatic bit [31:0] word_at(const ref window_t w, input int at, input int size);
    bit [31:0] value;
    value = 0;
    for (int i = 0; i < size; i++) value = (value << 8) | 32'(w[at+i]);
    return value;
  endfunction

  function automatic bit [127:0] address_at(const ref window_t w, input int at, input int size);
    bit [127:0] value;
    value = 0;
    for (int i = 0; i < size; i++) value = (value << 8) | 128'(w[at+i]);
    return value;
  endfunction

  function automatic bit is_tag_type(bit [15:0] value, ref_cfg_t cfg);
    return value == cfg.tag_type0 || value == cfg.tag_type1;
  endfunction

  function automatic void put(ref bit [511:0] key, input int low, input int width,
                              input bit [127:0] value);
    for (int b = 0; b < width; b++) key[low+b] = value[b];
  endfunction

  // IPv4 header at o
  function automatic void ipv4_fields(ref bit [511:0] key, const ref window_t w, input int len,
                                      input int o, input ref_cfg_t cfg);
    bit [7:0] protocol;
    int ihl;
    bit [15:0] flags;
    int ports;
    if (cfg.fields[1] && lies_within(len, o + 12, 4)) put(key, SRC_LOW, 32, word_at(w, o + 12, 4));
    if (cfg.fields[1] && lies_within(len, o + 16, 4)) put(key, DST_LOW, 32, word_at(w, o + 16, 4));
    if (!lies_within(len, o + 9, 1)) return;
    protocol = w[o+9];
    if (cfg.fields[2]) put(key, PROTO_LOW, 8, protocol);
    ihl   = w[o] & 8'h0f;
    flags = 16'(word_at(w, o + 6, 2));
    if (!cfg.fields[3] || !(protocol == 8'd6 || protocol == 8'd17)) return;
    if (ihl < 5 || flags[13] || flags[12:0] != 0) return;
    ports = o + 4 * ihl;
    if (!lies_within(len, ports, 4)) return;
    put(key, SPORT_LOW, 16, word_at(w, ports, 2));
    put(key, DPORT_LOW, 16, word_at(w, ports + 2, 2));
  endfunction

  // IPv6 header at o
  function automatic void ipv6_fields(ref bit [511:0] key, const ref window_t w, input int len,
                                      input int o, input ref_cfg_t cfg);
    bit [7:0] next;
    if (cfg.fields[2] && lies_within(len, o, 4))
      put(key, FLOW_LOW, 20, word_at(w, o, 4) & 32'hfffff);
    if (cfg.fields[1] && lies_within(len, o + 8, 16))
      put(key, SRC_LOW, 128, address_at(w, o + 8, 16));
    if (cfg.fields[1] && lies_within(len, o + 24, 16))
      put(key, DST_LOW, 128, address_at(w, o + 24, 16));
    if (!lies_within(len, o + 6, 1)) return;
    next = w[o+6];
    if (cfg.fields[2]) put(key, PROTO_LOW, 8, next);
    if (!cfg.fields[3] || !(next == 8'd6 || next == 8'd17)) return;
    if (!lies_within(len, o + 40, 4)) return;
    put(key, SPORT_LOW, 16, word_at(w, o + 40, 2));
    put(key, DPORT_LOW, 16, word_at(w, o + 42, 2));
  endfunction

  function automatic bit [511:0] ref_key(const ref window_t w, input int len, input ref_cfg_t cfg);
    bit [511:0] key;
    int type_at;
    int tags;
    bit [15:0] ether_type;
    int at;
    int payload;
    bit [3:0] kind;

    key = '0;
    payload = -1;
    kind = REF_NONE;

    // tags, where a type outside the window ends the parse
    type_at = 12;
    tags = 0;
    if (!lies_within(len, type_at, 2)) return key;
    ether_type = 16'(word_at(w, type_at, 2));
    while (tags < 2 && is_tag_type(
        ether_type, cfg
    )) begin
      tags++;
      type_at += 4;
      if (!lies_within(len, type_at, 2)) return key;
      ether_type = 16'(word_at(w, type_at, 2));
    end
    at = type_at + 2;

    if (tags == 2 && is_tag_type(ether_type, cfg)) begin
      kind = REF_MAC;
    end else if (ether_type == cfg.etype) begin
      // label stack
      for (int i = 0; i < 8; i++) begin
        bit [31:0] entry;
        bit [19:0] label;
        bit bottom;
        if (!lies_within(len, at, 4)) break;
        entry  = word_at(w, at, 4);
        label  = entry[31:12];
        bottom = entry[8];
        if (cfg.fields[0] && label == 20'd7 && !bottom && i < 7 && lies_within(
                len, at + 4, 4
            )) begin
          key = '0;
          put(key, LANE_TOP - 19, 20, word_at(w, at + 4, 4) >> 12);
          put(key, KIND_LOW, 4, REF_ENTROPY);
          return key;
        end
        if (cfg.fields[0] && label >= 20'd16) put(key, LANE_TOP - 20 * i - 19, 20, label);
        at += 4;
        if (bottom) begin
          if (lies_within(len, at, 1) && w[at][7:4] == 4'd4) kind = REF_IPV4;
          if (lies_within(len, at, 1) && w[at][7:4] == 4'd6) kind = REF_IPV6;
          payload = at;
          break;
        end
      end
    end else if (ether_type == 16'h0800) begin
      kind = REF_IPV4;
      payload = at;
    end else if (ether_type == 16'h86dd) begin
      kind = REF_IPV6;
      payload = at;
    end else begin
      kind = REF_MAC;
    end

    if (kind == REF_IPV4) ipv4_fields(key, w, len, payload, cfg);
    if (kind == REF_IPV6) ipv6_fields(key, w, len, payload, cfg);
    if (kind == REF_MAC && cfg.fields[4]) begin
      if (lies_within(len, 0, 6)) put(key, DST_LOW, 48, address_at(w, 0, 6));
      if (lies_within(len, 6, 6)) put(key, SRC_LOW, 48, address_at(w, 6, 6));
    end
    put(key, KIND_LOW, 4, kind);
    return key;
  endfunction

  // CRC-32, polynomial 04C11DB7, key bit 511 first
  function automatic bit [31:0] ref_crc(bit [31:0] seed, bit [511:0] key);
    bit [31:0] crc;
    bit feedback;
    crc = seed;
    for (int i = 511; i >= 0; i--) begin
      feedback = crc[31] ^ key[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ 32'h04c11db7;
    end
    return crc;
  endfunction

endpackage
