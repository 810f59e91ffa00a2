// FRAME GENERATOR

class cal_tb_frame_gen;
  int unsigned next_id = 1;

  // Label space
  int unsigned base;
  int unsigned ilm_entries = 4096;
  int unsigned pool[$];        // labels staged and committed
  int unsigned miss_labels[$]; // labels inside the block never staged

  // Mix in percent, the rest is KIND_FORWARD
  int reserved_percent;
  int out_of_block_percent;
  int ttl_percent;
  int not_mpls_percent;
  int miss_percent;
  int tag_depth_percent;
  int stack_depth_percent;
  int payload_percent;
  int mac_error_percent;

  // Sizes
  int min_len = 33;
  int max_len = 1600;
  int jumbo_percent = 2;
  int max_tags = 2;
  int max_labels = 4;
  int force_tags = -1;
  int force_labels = -1;

  function frame_kind_e pick_kind();
    int roll = $urandom_range(99);
    int edge_ = 0;
    edge_ += reserved_percent;
    if (roll < edge_) return KIND_RESERVED;
    edge_ += out_of_block_percent;
    if (roll < edge_) return KIND_OUT_OF_BLOCK;
    edge_ += ttl_percent;
    if (roll < edge_) return KIND_TTL_EXPIRED;
    edge_ += not_mpls_percent;
    if (roll < edge_) return KIND_NOT_MPLS;
    edge_ += miss_percent;
    if (roll < edge_ && miss_labels.size() > 0) return KIND_MISS;
    edge_ += tag_depth_percent;
    if (roll < edge_) return KIND_TAG_DEPTH;
    edge_ += stack_depth_percent;
    if (roll < edge_) return KIND_STACK_DEPTH;
    edge_ += payload_percent;
    if (roll < edge_) return KIND_PAYLOAD;
    return KIND_FORWARD;
  endfunction

  function int pick_len();
    int roll = $urandom_range(99);
    int top = max_len;
    if (roll < jumbo_percent && top > 1518) return $urandom_range(top, 1519);
    if (roll < 60 || top <= 128) return $urandom_range(top < 128 ? top : 128, min_len);
    if (roll < 88 || top <= 512) return $urandom_range(top < 512 ? top : 512, 129);
    return $urandom_range(top < 1518 ? top : 1518, 513);
  endfunction

  function int unsigned pick_top_label(frame_kind_e kind);
    case (kind)
      KIND_RESERVED: return $urandom_range(15);
      KIND_OUT_OF_BLOCK: begin
        if (base >= 17 && ($urandom_range(1) == 0 || base + ilm_entries > 32'hFFFFF))
          return $urandom_range(base - 1, 16);
        if (base + ilm_entries <= 32'hFFFFF) return $urandom_range(32'hFFFFF, base + ilm_entries);
        return $urandom_range(base - 1, 16);
      end
      KIND_MISS: return miss_labels[$urandom_range(miss_labels.size() - 1)];
      default: begin
        if (pool.size() == 0) return base + 16;
        return pool[$urandom_range(pool.size() - 1)];
      end
    endcase
  endfunction

  // Build one frame of the given kind
  function cal_tb_frame make(frame_kind_e kind, int len = 0);
    cal_tb_frame frame = new();
    int tags;
    int labels;
    int header;
    bit [19:0] label;
    int ttl;
    frame.id = next_id++;
    frame.kind = kind;
    frame.port = $urandom_range(3);
    frame.mac_error = ($urandom_range(99) < mac_error_percent);

    // Addresses
    repeat (12) frame.data.push_back(8'($urandom));

    // Tags
    tags = $urandom_range(max_tags);
    if (force_tags >= 0) tags = force_tags;
    if (kind == KIND_TAG_DEPTH) tags = 3;
    for (int t = 0; t < tags; t++) begin
      if ($urandom_range(1) == 0) begin
        frame.data.push_back(8'h81);
        frame.data.push_back(8'h00);
      end else begin
        frame.data.push_back(8'h88);
        frame.data.push_back(8'hA8);
      end
      frame.data.push_back(8'($urandom_range(15)));
      frame.data.push_back(8'($urandom));
    end

    // EtherType
    if (kind == KIND_NOT_MPLS) begin
      if ($urandom_range(1) == 0) begin
        frame.data.push_back(8'h08);
        frame.data.push_back(8'h00);
      end else begin
        frame.data.push_back(8'h86);
        frame.data.push_back(8'hDD);
      end
    end else begin
      frame.data.push_back(8'h88);
      frame.data.push_back(8'h47);
    end

    // Label stack
    labels = $urandom_range(max_labels, 1);
    if (force_labels > 0) labels = force_labels;
    if (kind == KIND_STACK_DEPTH) labels = 5;
    for (int l = 0; l < labels; l++) begin
      if (l == 0) begin
        label = pick_top_label(kind);
        ttl = (kind == KIND_TTL_EXPIRED) ? $urandom_range(1) : $urandom_range(255, 2);
      end else begin
        label = $urandom_range(32'hFFFFF, 16);
        ttl = $urandom_range(255);
      end
      frame.data.push_back(label[19:12]);
      frame.data.push_back(label[11:4]);
      frame.data.push_back({label[3:0], 3'($urandom_range(7)), 1'(l == labels - 1)});
      frame.data.push_back(8'(ttl));
    end

    // Payload version nibble
    if (kind == KIND_PAYLOAD) frame.data.push_back({4'($urandom_range(3)), 4'($urandom)});
    else if ($urandom_range(1) == 0) frame.data.push_back(8'h45);
    else frame.data.push_back(8'h60);

    // Length, then filler and id
    header = frame.data.size();
    if (len == 0) len = pick_len();
    if (len < header + 4) len = header + 4;
    if (len < min_len) len = min_len;
    while (frame.data.size() < len - 4) frame.data.push_back(8'($urandom));
    frame.data.push_back(frame.id[31:24]);
    frame.data.push_back(frame.id[23:16]);
    frame.data.push_back(frame.id[15:8]);
    frame.data.push_back(frame.id[7:0]);
    return frame;
  endfunction

  function cal_tb_frame next();
    return make(pick_kind());
  endfunction

  // Frame from a line of a generator file: <flags hex> <port> <hex bytes>
  function cal_tb_frame from_line(int unsigned flags, int port, string hex);
    cal_tb_frame frame = new();
    frame.kind = KIND_FORWARD;
    frame.port = port;
    frame.mac_error = flags[0];
    frame.has_id = !flags[1];
    for (int i = 0; i + 1 < hex.len(); i += 2) frame.data.push_back(8'(hex.substr(i, i + 1).atohex()));
    frame.id = frame.has_id ? frame.trailer_id() : next_id;
    next_id++;
    return frame;
  endfunction
endclass
