// Widths and formats shared by the ingress submodules.
package cal_ingress_pkg;
  import cal_pkg::*;

  // SEGMENTS AND STARTS
  localparam int unsigned SEG_IDX_W = $clog2(SEGS);
  localparam int unsigned MAX_STARTS = 2;  // starts a beat may carry
  localparam int unsigned START_CNT_W = $clog2(SEGS + 1);

  // HEADER WINDOW
  localparam int unsigned HDR_BYTES = 39;  // deepest header read: 2 tags, 4 labels, payload byte
  localparam int unsigned WIN_OFFSET = 12;  // first byte read, the outer EtherType or tag type
  localparam int unsigned WIN_BYTES = HDR_BYTES - WIN_OFFSET;
  localparam int unsigned HEAD_BYTES = SEG_BYTES - WIN_OFFSET;  // read from the start segment
  localparam int unsigned TAIL_BYTES = HDR_BYTES - SEG_BYTES;  // read from the second segment
  localparam int unsigned TAIL_W = $clog2(TAIL_BYTES + 1);
  localparam int unsigned STACK_BYTES = 4 * MAX_LABELS + 1;
  localparam int unsigned LABEL_IDX_W = $clog2(MAX_LABELS);
  localparam int unsigned BYTE_CNT_W = $clog2(HDR_BYTES + 1);

  // HEADER JOBS: the open frame of the last beat, then new frames in segment order
  localparam int unsigned NUM_JOBS = 3;
  localparam int unsigned JOB_IDX_W = 2;
  localparam logic [JOB_IDX_W-1:0] JOB_P = 2'd0;
  localparam logic [JOB_IDX_W-1:0] JOB_A = 2'd1;
  localparam logic [JOB_IDX_W-1:0] JOB_B = 2'd2;

  // ADMISSION
  localparam int unsigned KEY_CNT_W = $clog2(KEY_FIFO_DEPTH + 1);
  localparam int unsigned ADMIT_W = 2;  // admissions a beat, 0 to 2
  localparam int unsigned DBUF_RESERVE = 1;  // beat kept for an overflow abort marker

  typedef enum logic [1:0] {
    TRACK_IDLE = 2'd0,  // outside a frame, no discard run open
    TRACK_OPEN = 2'd1,  // inside an admitted frame
    TRACK_DROP = 2'd2,  // inside a refused or cut frame
    TRACK_HUNT = 2'd3   // discard run counted, waiting for a start
  } cal_track_e;

  // Header window of one frame, resolved in the beat it describes
  typedef struct packed {
    logic                 valid;
    logic [SEG_IDX_W-1:0] first;   // start segment, unused for the held frame
    logic [SEG_IDX_W-1:0] second;  // next valid segment of the frame
    logic [TAIL_W-1:0]    tail;    // bytes of the second segment inside the frame, capped
  } cal_hdr_job_t;

  // One label stack entry as it sits on the wire
  typedef struct packed {
    logic [LABEL_W-1:0] label;
    logic [TC_W-1:0]    tc;
    logic               bos;
    logic [TTL_W-1:0]   ttl;
  } cal_mpls_entry_t;

  typedef struct packed {
    cal_cause_e cause;
    cal_hdr_t   hdr;
  } cal_parse_t;

endpackage
