// Reference model of the ingress contract, admission and header rules, and frame builders.
package cal_ingress_tb_pkg;
  import cal_pkg::*;

  typedef byte unsigned bytes_t[$];

  // EXPECTED OUTPUTS
  typedef struct {
    cal_cause_e cause;
    cal_hdr_t   hdr;
    longint     resolved;  // cycle of the input beat that resolved the window
  } exp_desc_t;

  typedef struct {
    longint               cycle;             // cycle the beat is presented to the data buffer
    bit                   valid;
    cal_dseg_t [SEGS-1:0] seg;
    int                   refused_contract;
    int                   refused_overflow;
    int                   contract_events;
  } exp_beat_t;

  // Totals of what the model saw, for the directed tests to confirm their case was reached
  typedef struct {
    int admitted;
    int refused_contract;
    int refused_overflow;
    int contract_events;
    int contract_aborts;
    int overflow_cuts;
    int marker_only;
    int three_resolved;
    int causes[16];
  } model_stats_t;

  // HEADER RULES
  // Walks the window byte by byte the way the rules are written: tag types, EtherType, labels up
  // to bottom of stack, then the payload byte. Any read past the bytes held is TRUNCATED.
  function automatic void parse_header(input bytes_t win, input int held, input bit [15:0] etype,
                                       input bit [15:0] tag0, input bit [15:0] tag1,
                                       output cal_cause_e cause, output cal_hdr_t hdr);
    int pos;
    int ntags;
    bit [15:0] type_field;
    bit walking;
    bit bottom_found;
    bit [31:0] entry;

    hdr = '0;
    pos = 12;
    ntags = 0;
    walking = 1;
    while (walking) begin
      if (pos + 2 > held) begin
        cause = CAUSE_TRUNCATED;
        return;
      end
      type_field = {win[pos], win[pos+1]};
      if (type_field == tag0 || type_field == tag1) begin
        if (ntags == MAX_TAGS) begin
          cause = CAUSE_TAG_DEPTH;
          return;
        end
        ntags += 1;
        pos += 4;
      end else begin
        walking = 0;
      end
    end
    hdr.ntags = 2'(ntags);
    if (type_field != etype) begin
      cause = CAUSE_NOT_MPLS;
      return;
    end
    pos += 2;
    bottom_found = 0;
    for (int depth = 0; depth < MAX_LABELS && !bottom_found; depth++) begin
      if (pos + 4 > held) begin
        cause = CAUSE_TRUNCATED;
        return;
      end
      entry = {win[pos], win[pos+1], win[pos+2], win[pos+3]};
      if (depth == 0) begin
        hdr.label = entry[31:12];
        hdr.tc    = entry[11:9];
        hdr.bos   = entry[8];
        hdr.ttl   = entry[7:0];
      end else if (depth == 1) begin
        hdr.next_tc  = entry[11:9];
        hdr.next_ttl = entry[7:0];
      end
      bottom_found = entry[8];
      pos += 4;
    end
    if (!bottom_found) begin
      cause = CAUSE_STACK_DEPTH;
      return;
    end
    if (pos + 1 > held) begin
      cause = CAUSE_TRUNCATED;
      return;
    end
    hdr.ip_ver = win[pos][7:4];
    cause = CAUSE_NONE;
  endfunction

  // FRAME BUILDERS
  function automatic byte unsigned rand_byte();
    return 8'($urandom_range(0, 255));
  endfunction

  // Ethernet header, ntags tags, an EtherType, labels with bottom of stack at bos_at (none when
  // negative), a payload starting with version nibble ver, cut or padded to len bytes.
  function automatic bytes_t make_frame(input int ntags, input bit [15:0] etype, input int nlabels,
                                        input int bos_at, input int len, input bit [15:0] tag0,
                                        input bit [15:0] tag1, input bit [3:0] ver);
    bytes_t b;
    bit [19:0] label;
    bit [7:0] ttl;
    for (int i = 0; i < 12; i++) b.push_back(rand_byte());
    for (int t = 0; t < ntags; t++) begin
      bit [15:0] tag_type;
      tag_type = $urandom_range(0, 1) ? tag1 : tag0;
      b.push_back(tag_type[15:8]);
      b.push_back(tag_type[7:0]);
      b.push_back(rand_byte());
      b.push_back(rand_byte());
    end
    b.push_back(etype[15:8]);
    b.push_back(etype[7:0]);
    for (int i = 0; i < nlabels; i++) begin
      label = 20'($urandom_range(0, 20'hFFFFF));
      ttl   = rand_byte();
      b.push_back(label[19:12]);
      b.push_back(label[11:4]);
      b.push_back({label[3:0], 3'($urandom_range(0, 7)), 1'(i == bos_at)});
      b.push_back(ttl);
    end
    b.push_back({ver, 4'($urandom_range(0, 15))});
    while (b.size() < len) b.push_back(rand_byte());
    while (b.size() > len) void'(b.pop_back());
    return b;
  endfunction

  // Segments of a frame; error marks the segment that carries the MAC error, or none if negative
  function automatic void frame_segments(input bytes_t b, input bit [PORT_W-1:0] port,
                                         input int error_at, ref cal_seg_t segs[$]);
    int nseg;
    nseg = (b.size() + SEG_BYTES - 1) / SEG_BYTES;
    for (int k = 0; k < nseg; k++) begin
      cal_seg_t s;
      s.valid = 1;
      s.start = (k == 0);
      s.eop   = (k == nseg - 1);
      s.empty = s.eop ? EMPTY_W'(nseg * SEG_BYTES - b.size()) : '0;
      s.error = (k == error_at);
      s.port  = port;
      for (int i = 0; i < SEG_BYTES; i++) begin
        s.data[8*i+:8] = (k * SEG_BYTES + i < b.size()) ? b[k*SEG_BYTES+i] : rand_byte();
      end
      segs.push_back(s);
    end
  endfunction

  // An invalid segment with random contents, which the ingress must ignore
  function automatic cal_seg_t idle_segment();
    cal_seg_t s;
    s.valid = 0;
    s.start = 1'($urandom_range(0, 1));
    s.eop   = 1'($urandom_range(0, 1));
    s.empty = EMPTY_W'($urandom_range(0, 31));
    s.error = 1'($urandom_range(0, 1));
    s.port  = PORT_W'($urandom_range(0, 3));
    for (int i = 0; i < SEG_W / 32; i++) s.data[32*i+:32] = $urandom();
    return s;
  endfunction

  // MODEL
  class ingress_model;
    typedef enum {
      OUTSIDE,
      IN_ADMITTED,
      IN_REFUSED,
      HUNTING
    } track_e;

    bit [15:0] etype;
    bit [15:0] tag0;
    bit [15:0] tag1;

    track_e state;
    bit window_open;  // admitted frame has one segment of its header window
    bytes_t window;
    int in_flight;
    int keys[2];
    int pipe;
    bit wrote[2];  // [0]: beat of the last cycle wrote, [1]: the one before
    exp_desc_t descs[$];
    model_stats_t stats;
    int resolved_now;

    function new();
      etype = ETYPE_MPLS_DEFAULT;
      tag0  = TAG_TYPE0_DEFAULT;
      tag1  = TAG_TYPE1_DEFAULT;
      stats = '{default: 0};
      reset();
    endfunction

    function void reset();
      state       = OUTSIDE;
      window_open = 0;
      window.delete();
      in_flight = 0;
      keys[0]   = 0;
      keys[1]   = 0;
      pipe      = 0;
      wrote[0]  = 0;
      wrote[1]  = 0;
      descs.delete();
    endfunction

    static function bit bad_empty(cal_seg_t s);
      return s.empty != 0 && !s.eop;
    endfunction

    function void resolve(int held, longint cycle);
      exp_desc_t d;
      parse_header(window, held, etype, tag0, tag1, d.cause, d.hdr);
      d.resolved = cycle;
      descs.push_back(d);
      stats.causes[d.cause] += 1;
      window_open = 0;
      resolved_now += 1;
    endfunction

    // The admitted frame ends here; resolve its header if it has only one segment
    function void close_frame(longint cycle);
      if (window_open) resolve(SEG_BYTES, cycle);
    endfunction

    function bit admit_one(int room);
      if (room >= 2 && in_flight < MAX_IN_FLIGHT && keys[pipe] < KEY_FIFO_DEPTH) begin
        in_flight += 1;
        keys[pipe] += 1;
        pipe = 1 - pipe;
        stats.admitted += 1;
        return 1;
      end
      return 0;
    endfunction

    // One input beat. Credits returned in the same cycle count before the beat's admissions.
    function void step(input cal_seg_t beat[SEGS], input int free, input bit [1:0] key_release,
                       input int frame_release, input longint cycle, output exp_beat_t exp);
      int room;
      int first;
      bit closes;
      int starts;
      bit keep[SEGS];
      cal_abort_e marker[SEGS];

      in_flight -= frame_release;
      keys[0] -= key_release[0];
      keys[1] -= key_release[1];
      room = free - wrote[0] - wrote[1];
      resolved_now = 0;

      exp.cycle = cycle + 2;
      exp.refused_contract = 0;
      exp.refused_overflow = 0;
      exp.contract_events = 0;
      for (int s = 0; s < SEGS; s++) begin
        keep[s]   = 0;
        marker[s] = ABORT_NONE;
      end

      // Data buffer full in the middle of an admitted frame
      if (state == IN_ADMITTED) begin
        first  = -1;
        closes = 0;
        for (int s = SEGS - 1; s >= 0; s--) begin
          if (beat[s].valid) first = s;
        end
        for (int s = 0; s < SEGS; s++) begin
          if (beat[s].valid && (beat[s].start || beat[s].eop || bad_empty(beat[s]))) closes = 1;
        end
        if (first >= 0 && !beat[first].start && !bad_empty(
                beat[first]
            ) && !(room >= 2 || (room >= 1 && closes))) begin
          marker[0] = ABORT_OVERFLOW;
          close_frame(cycle);
          state = IN_REFUSED;
          stats.overflow_cuts += 1;
        end
      end

      starts = 0;
      for (int s = 0; s < SEGS; s++) begin
        cal_seg_t g;
        g = beat[s];
        if (!g.valid) continue;
        if (g.start) begin
          if (state == IN_ADMITTED) begin
            marker[s] = ABORT_CONTRACT;
            close_frame(cycle);
            stats.contract_aborts += 1;
          end
          starts += 1;
          if (starts > 2 || g.eop || bad_empty(g)) begin
            exp.refused_contract += 1;
            state = g.eop ? OUTSIDE : IN_REFUSED;
          end else if (admit_one(room)) begin
            keep[s] = 1;
            state   = IN_ADMITTED;
            window.delete();
            for (int i = 0; i < SEG_BYTES; i++) window.push_back(g.data[8*i+:8]);
            window_open = 1;
          end else begin
            exp.refused_overflow += 1;
            state = IN_REFUSED;
          end
        end else begin
          case (state)
            IN_ADMITTED: begin
              if (bad_empty(g)) begin
                marker[s] = ABORT_CONTRACT;
                close_frame(cycle);
                stats.contract_aborts += 1;
                exp.contract_events += 1;
                state = HUNTING;
              end else begin
                keep[s] = 1;
                if (window_open) begin
                  for (int i = 0; i < SEG_BYTES; i++) window.push_back(g.data[8*i+:8]);
                  resolve(SEG_BYTES + (g.eop ? SEG_BYTES - int'(g.empty) : SEG_BYTES), cycle);
                end
                if (g.eop) state = OUTSIDE;
              end
            end
            IN_REFUSED: begin
              if (bad_empty(g)) begin
                exp.contract_events += 1;
                state = HUNTING;
              end else if (g.eop) begin
                state = OUTSIDE;
              end
            end
            OUTSIDE: begin
              exp.contract_events += 1;
              state = HUNTING;
            end
            default: begin
            end
          endcase
        end
      end

      exp.valid = 0;
      for (int s = 0; s < SEGS; s++) begin
        exp.seg[s].abort     = marker[s];
        exp.seg[s].seg       = beat[s];
        exp.seg[s].seg.valid = keep[s];
        if (keep[s] || marker[s] != ABORT_NONE) exp.valid = 1;
      end
      if (exp.valid && !keep[0] && !keep[1] && !keep[2] && !keep[3]) stats.marker_only += 1;
      if (resolved_now == 3) stats.three_resolved += 1;
      stats.refused_contract += exp.refused_contract;
      stats.refused_overflow += exp.refused_overflow;
      stats.contract_events += exp.contract_events;
      wrote[1] = wrote[0];
      wrote[0] = exp.valid;
    endfunction
  endclass

endpackage
