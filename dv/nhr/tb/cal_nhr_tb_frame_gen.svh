// FRAME GENERATOR

class cal_nhr_tb_frame_gen;
  int unsigned next_id = 1;

  // Parse configuration the frames are built for
  int unsigned etype = 16'h8847;
  int unsigned tag_type0 = 16'h8100;
  int unsigned tag_type1 = 16'h88A8;

  // Next hops
  int nh_pool[$];             // next hops the test configured
  int nh_entries = 4096;
  int range_percent;          // next hop at or above NH_ENTRIES
  int any_nh_percent;         // any next hop below NH_ENTRIES

  // Header mix in percent, the rest is plain MPLS
  int entropy_percent = 10;
  int ipv4_percent = 10;
  int ipv6_percent = 10;
  int other_percent = 5;
  int tag_percent = 20;       // one or two VLAN tags
  int third_tag_percent = 2;
  int reserved_label_percent = 10;
  int mac_error_percent;
  int force_tags = -1;
  int force_labels = -1;
  int force_payload = -1;     // 4 or 6 below the stack, -1 for a random choice

  // Sizes
  int min_len = 29;
  int max_len = 1600;
  int jumbo_percent = 1;
  int short_percent = 10;     // frames of 29 to 32 bytes, one segment

  // Flows keep their header, so a flow hashes the same in every frame
  byte unsigned flow_headers[$][$];
  int flow_nh[$];
  int flow_percent;
  int flow_ip_offset[$];
  int flow_ip_version[$];

  function int pick_len();
    int roll = $urandom_range(99);
    int top = max_len;
    if (roll < short_percent && min_len <= SEGMENT_BYTES) return $urandom_range(SEGMENT_BYTES, min_len);
    roll = $urandom_range(99);
    if (roll < jumbo_percent && top > 1518) return $urandom_range(top, 1519);
    if (roll < 60 || top <= 128) return $urandom_range(top < 128 ? top : 128, min_len);
    if (roll < 88 || top <= 512) return $urandom_range(top < 512 ? top : 512, 129);
    return $urandom_range(top < 1518 ? top : 1518, 513);
  endfunction

  function int pick_nh();
    int roll = $urandom_range(99);
    if (roll < range_percent) return $urandom_range(16'hFFFF, nh_entries);
    roll = $urandom_range(99);
    if (roll < any_nh_percent || nh_pool.size() == 0) return $urandom_range(nh_entries - 1);
    return nh_pool[$urandom_range(nh_pool.size() - 1)];
  endfunction

  function header_kind_e pick_kind();
    int roll = $urandom_range(99);
    int edge_ = entropy_percent;
    if (roll < edge_) return HEADER_ENTROPY;
    edge_ += ipv4_percent;
    if (roll < edge_) return HEADER_IPV4;
    edge_ += ipv6_percent;
    if (roll < edge_) return HEADER_IPV6;
    edge_ += other_percent;
    if (roll < edge_) return HEADER_OTHER;
    return HEADER_MPLS;
  endfunction

  // HEADER PIECES

  byte unsigned header[$];    // header being built
  int ip_offset;              // where the IP header starts in it, -1 for none
  int ip_version;

  function void put16(int unsigned value);
    header.push_back(8'(value >> 8));
    header.push_back(8'(value));
  endfunction

  function void put_random(int count);
    repeat (count) header.push_back(8'($urandom));
  endfunction

  function void put_ipv4();
    int ihl = $urandom_range(3) == 0 ? $urandom_range(7, 5) : 5;
    int roll = $urandom_range(99);
    int proto = roll < 45 ? 6 : roll < 90 ? 17 : roll < 95 ? 1 : $urandom_range(255);
    int flags = 0;
    roll = $urandom_range(99);
    if (roll < 5) flags = 16'h2000;                            // MF
    else if (roll < 10) flags = $urandom_range(16'h1FFF, 1);   // fragment offset
    else if (roll < 15) flags = 16'h4000;                      // DF only
    ip_offset = header.size();
    ip_version = 4;
    header.push_back(8'(8'h40 | ihl));
    header.push_back(8'($urandom));
    put16($urandom_range(1500, 20));
    put16($urandom);
    put16(flags);
    header.push_back(8'($urandom_range(255, 1)));
    header.push_back(8'(proto));
    put16($urandom);
    put_random(8);                                       // addresses
    put_random(4 * (ihl - 5));                           // options
    put_random(4);                                       // ports
  endfunction

  function void put_ipv6();
    int roll = $urandom_range(99);
    int next = roll < 45 ? 6 : roll < 90 ? 17 : roll < 95 ? 58 : $urandom_range(255);
    ip_offset = header.size();
    ip_version = 6;
    header.push_back(8'(8'h60 | $urandom_range(15)));
    put_random(3);
    put16($urandom_range(1500));
    header.push_back(8'(next));
    header.push_back(8'($urandom_range(255, 1)));
    put_random(32);
    put_random(4);
  endfunction

  function void put_label(int unsigned label, bit bottom);
    header.push_back(8'(label >> 12));
    header.push_back(8'(label >> 4));
    header.push_back(8'({label[3:0], 3'($urandom), bottom}));
    header.push_back(8'($urandom_range(255, 2)));
  endfunction

  function int unsigned pick_label();
    if ($urandom_range(99) < reserved_label_percent) return $urandom_range(15);
    return $urandom_range(20'hFFFFF, 16);
  endfunction

  // Ethernet header, tags, type and what follows, up to the ports
  function void build_header(header_kind_e kind);
    int tags = 0;
    int labels;
    int eli_at = -1;
    int roll;
    header.delete();
    ip_offset = -1;
    put_random(12);
    if ($urandom_range(99) < tag_percent) tags = $urandom_range(2, 1);
    if ($urandom_range(99) < third_tag_percent) tags = 3;
    if (force_tags >= 0) tags = force_tags;
    for (int t = 0; t < tags; t++) begin
      put16($urandom_range(1) ? tag_type1 : tag_type0);
      put16($urandom);
    end
    case (kind)
      HEADER_IPV4: begin
        put16(16'h0800);
        put_ipv4();
      end
      HEADER_IPV6: begin
        put16(16'h86DD);
        put_ipv6();
      end
      HEADER_OTHER: begin
        // Types below 0x0600 are 802.3 lengths, which tshark would not decode as a type
        do roll = $urandom_range(16'hFFFF, 16'h0600);
        while (roll == etype || roll == 16'h0800 || roll == 16'h86DD || roll == tag_type0 || roll == tag_type1);
        put16(roll);
        put_random(40);
      end
      default: begin
        put16(etype);
        roll = $urandom_range(99);
        labels = roll < 40 ? $urandom_range(2, 1) : roll < 90 ? $urandom_range(5, 3) : $urandom_range(10, 6);
        if (force_labels > 0) labels = force_labels;
        if (kind == HEADER_ENTROPY) begin
          if (labels < 2) labels = 2;
          eli_at = $urandom_range(labels - 2);
        end
        for (int i = 0; i < labels; i++) begin
          if (i == eli_at) put_label(7, 0);
          else put_label(pick_label(), i == labels - 1);
        end
        roll = force_payload == 4 ? 0 : force_payload == 6 ? 50 : $urandom_range(99);
        if (roll < 45) begin
          put_ipv4();
        end else if (roll < 85) begin
          put_ipv6();
        end else begin
          // A payload that selects neither IPv4 nor IPv6
          int first;
          do first = $urandom_range(255);
          while (first[7:4] == 4 || first[7:4] == 6);
          header.push_back(8'(first));
          put_random(39);
        end
      end
    endcase
  endfunction

  // FRAMES

  // IP length fields that agree with the frame, so that tshark decodes what the hash takes
  function void fix_lengths(cal_nhr_tb_frame frame);
    int length;
    if (ip_offset < 0) return;
    length = frame.data.size() - ip_offset - (ip_version == 6 ? 40 : 0);
    if (length < 0) return;
    if (length > 16'hFFFF) length = 16'hFFFF;
    if (ip_offset + (ip_version == 6 ? 6 : 4) > frame.data.size()) return;
    frame.data[ip_offset+(ip_version==6?4:2)] = 8'(length >> 8);
    frame.data[ip_offset+(ip_version==6?5:3)] = 8'(length);
  endfunction

  function cal_nhr_tb_frame make(int length, int nh, header_kind_e kind);
    cal_nhr_tb_frame frame = new();
    frame.id = next_id++;
    frame.kind = kind;
    frame.nh = nh;
    frame.port = $urandom_range(3);
    frame.ttl_valid = $urandom_range(1);
    frame.ttl = frame.ttl_valid ? $urandom_range(255) : 0;
    build_header(kind);
    for (int i = 0; i < length; i++) frame.data.push_back(i < header.size() ? header[i] : 8'($urandom));
    fix_lengths(frame);
    frame.whole_header = length >= header.size();
    frame.has_id = length >= 64;
    if (frame.has_id)
      for (int i = 0; i < 4; i++) frame.data[length-4+i] = 8'(frame.id >> (24 - 8 * i));
    frame.mac_error = $urandom_range(99) < mac_error_percent;
    return frame;
  endfunction

  function cal_nhr_tb_frame next();
    if (flow_headers.size() > 0 && $urandom_range(99) < flow_percent)
      return flow_frame($urandom_range(flow_headers.size() - 1), pick_len());
    return make(pick_len(), pick_nh(), pick_kind());
  endfunction

  // A flow's header is kept whole, so its frames are at least 100 bytes and the tail id lies past
  // the header window.
  function int add_flow(int nh, header_kind_e kind);
    build_header(kind);
    while (header.size() < 96) header.push_back(8'($urandom));
    flow_headers.push_back(header);
    flow_ip_offset.push_back(ip_offset);
    flow_ip_version.push_back(ip_version);
    flow_nh.push_back(nh);
    return flow_headers.size() - 1;
  endfunction

  function cal_nhr_tb_frame flow_frame(int flow, int length);
    cal_nhr_tb_frame frame;
    if (length < 100) length = 100;
    frame = make(length, flow_nh[flow], HEADER_MPLS);
    for (int i = 0; i < 96; i++) frame.data[i] = flow_headers[flow][i];
    ip_offset = flow_ip_offset[flow];
    ip_version = flow_ip_version[flow];
    fix_lengths(frame);
    frame.flow = flow;
    return frame;
  endfunction
endclass
