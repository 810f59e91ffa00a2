// INPUT FRAME

typedef enum int {
  HEADER_MPLS,
  HEADER_ENTROPY,
  HEADER_IPV4,
  HEADER_IPV6,
  HEADER_OTHER
} header_kind_e;

class cal_nhr_tb_frame;
  int unsigned id;
  byte unsigned data[$];
  int port;
  int nh;
  int ttl;
  bit ttl_valid;
  bit mac_error;
  bit has_id = 1;             // last four bytes carry id
  bit whole_header = 1;       // the frame holds its whole header, as tshark needs to decode it
  header_kind_e kind;
  int flow = -1;              // flow number of a test that keeps flows, or -1

  // Placement and contract violations on demand
  int start_segment = -1;     // forced start segment
  bit third_start;            // may be a third start in its beat
  bit start_alone;            // starts a beat of its own
  int cut_segments;           // rest missing after this many segments
  bit cut_orphans;            // the missing rest follows as segments without start
  int bad_empty_segment = -1; // nonzero empty without end at this segment
  int pause_after;            // idle after this many segments
  int pause_cycles;

  // What happened on the bus
  bit started;
  bit accepted;
  bit refused;
  bit aborted;
  bit ended;
  bit error_sent;
  int sent_bytes;
  int handle = -1;            // the model's name of the frame
  longint start_cycle;        // edge that took the start segment
  longint window_cycle;       // edge that completed the header window
  longint abort_cycle;        // edge of the beat that aborted it
  int sent_segment = -1;

  // What the output showed
  bit seen;
  longint out_cycle;
  longint out_end_cycle;
  int out_dest;
  int out_adj;
  bit out_backup;

  function string describe();
    return $sformatf("frame id 0x%08h len %0d nh 0x%04h port %0d %s%s%s%s", id, data.size(), nh, port,
                     kind.name(), mac_error ? " mac_error" : "", aborted ? " aborted" : "",
                     flow >= 0 ? $sformatf(" flow %0d", flow) : "");
  endfunction

  function int unsigned trailer_id();
    return {data[data.size()-4], data[data.size()-3], data[data.size()-2], data[data.size()-1]};
  endfunction

  function int segments();
    return (data.size() + SEGMENT_BYTES - 1) / SEGMENT_BYTES;
  endfunction
endclass

// FRAME AS SEEN ON THE OUTPUT

class cal_nhr_tb_out_frame;
  byte unsigned data[$];
  int port;
  int dest;
  int adj;
  bit backup;
  int ttl;
  bit ttl_valid;
  bit error;
  longint start_cycle;
  longint end_cycle;

  function int unsigned trailer_id();
    if (data.size() < 4) return 0;
    return {data[data.size()-4], data[data.size()-3], data[data.size()-2], data[data.size()-1]};
  endfunction

  function string describe();
    return $sformatf("%0d bytes dest 0x%03h adj 0x%04h backup %0d error %0d port %0d", data.size(), dest, adj,
                     backup, error, port);
  endfunction
endclass
