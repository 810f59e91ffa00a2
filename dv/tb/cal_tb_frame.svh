// INPUT FRAME

typedef enum int {
  KIND_FORWARD,
  KIND_RESERVED,
  KIND_OUT_OF_BLOCK,
  KIND_TTL_EXPIRED,
  KIND_NOT_MPLS,
  KIND_MISS,
  KIND_TAG_DEPTH,
  KIND_STACK_DEPTH,
  KIND_PAYLOAD
} frame_kind_e;

class cal_tb_frame;
  int unsigned id;
  frame_kind_e kind;
  byte unsigned data[$];
  int port;
  bit mac_error;
  bit has_id = 1;             // last four bytes carry id

  // Placement and contract violations on demand
  int start_segment = -1;     // forced start segment
  bit third_start;            // may be a third start in its beat
  int cut_segments;           // rest missing after this many segments
  int bad_empty_segment = -1; // nonzero empty without end at this segment
  int pause_after;            // idle after this many segments
  int pause_cycles;
  int error_segment = -1;     // segment of the frame carrying error

  // What happened on the bus
  bit started;
  bit admitted;
  bit refused;
  bit aborted;
  bit complete;
  bit error_sent;
  int sent_bytes;
  int unsigned seq;
  longint start_cycle;
  longint out_cycle;          // start on an output, set when matched
  longint out_end_cycle;      // end on an output, set when matched
  bit out_punt;               // matched on the punt port
  int sent_segment = -1;      // segment the frame started in

  function string describe();
    return $sformatf("frame id 0x%08h seq %0d len %0d port %0d kind %s%s%s", id, seq, data.size(),
                     port, kind.name(), mac_error ? " mac_error" : "", aborted ? " aborted" : "");
  endfunction

  function int unsigned trailer_id();
    return {data[data.size()-4], data[data.size()-3], data[data.size()-2], data[data.size()-1]};
  endfunction
endclass

// EXPECTED OUTPUT OF ONE ADMITTED FRAME

class cal_tb_expect;
  cal_tb_frame frame;
  int action;
  bit partial;                // may leave in part with error, or not at all
  bit unsure;
  int cause;
  byte unsigned data[$];
  int nh;
  int ttl;
  bit ttl_valid;
  bit error;
  string stack_line;
endclass

// FRAME AS SEEN ON AN OUTPUT

class cal_tb_out_frame;
  byte unsigned data[$];
  int port;
  int nh;
  int ttl;
  bit ttl_valid;
  int cause;
  bit error;
  longint start_cycle;
  longint end_cycle;

  function int unsigned trailer_id();
    if (data.size() < 4) return 0;
    return {data[data.size()-4], data[data.size()-3], data[data.size()-2], data[data.size()-1]};
  endfunction
endclass

// STAGED ILM CONTENT

class cal_tb_entry;
  int unsigned label;
  int op;
  int unsigned swap_label;
  int unsigned push_label1;
  int unsigned push_label2;
  int unsigned nh;
  bit ttl_pipe;
  bit tc_set;
  int tc;

  function bit [127:0] command();
    bit [127:0] word = '0;
    word[19:0] = label[19:0];
    word[39:20] = swap_label[19:0];
    word[59:40] = push_label1[19:0];
    word[79:60] = push_label2[19:0];
    word[95:80] = nh[15:0];
    word[98:96] = op[2:0];
    word[99] = ttl_pipe;
    word[100] = tc_set;
    word[103:101] = tc[2:0];
    word[127:124] = OPCODE_STAGE;
    return word;
  endfunction
endclass
