// Header windows across segments and beats, and one parser per frame resolved in a beat.
module cal_ingress_header
  import cal_pkg::*;
  import cal_ingress_pkg::*;
(
    input logic clk,
    input logic rst,

    // CONFIGURATION
    input logic [ETYPE_W-1:0] etype_mpls,
    input logic [ETYPE_W-1:0] tag_type0,
    input logic [ETYPE_W-1:0] tag_type1,

    // BEAT WRITTEN THIS CYCLE AND ITS JOBS
    input logic         [     SEGS-1:0][SEG_W-1:0] beat_data,
    input cal_hdr_job_t [ NUM_JOBS-1:0]            job,
    input logic                                    capture_valid,
    input logic         [SEG_IDX_W-1:0]            capture_idx,

    // PARSE RESULTS, in frame order
    output logic       [NUM_JOBS-1:0] res_valid,
    output cal_parse_t [NUM_JOBS-1:0] res
);

  // HELD START SEGMENT
  // The frame whose header runs into a later beat keeps the bytes of its start segment here.
  logic [HEAD_BYTES-1:0][7:0] held_q;

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      held_q <= beat_data[capture_idx][8*WIN_OFFSET+:8*HEAD_BYTES];
    end
  end

  // WINDOWS
  logic [NUM_JOBS-1:0][ WIN_BYTES-1:0][7:0] win;
  logic [NUM_JOBS-1:0][HEAD_BYTES-1:0][7:0] head;
  logic [NUM_JOBS-1:0][TAIL_BYTES-1:0][7:0] tail;

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (JOB_IDX_W'(j) == JOB_P) begin
        head[j] = held_q;
      end else begin
        head[j] = beat_data[job[j].first][8*WIN_OFFSET+:8*HEAD_BYTES];
      end
      tail[j] = beat_data[job[j].second][0+:8*TAIL_BYTES];
      win[j]  = {tail[j], head[j]};
    end
  end

  // PARSERS
  for (genvar j = 0; j < NUM_JOBS; j++) begin : g_parse
    cal_ingress_parse u_parse (
        .clk       (clk),
        .rst       (rst),
        .etype_mpls(etype_mpls),
        .tag_type0 (tag_type0),
        .tag_type1 (tag_type1),
        .win_valid (job[j].valid),
        .win       (win[j]),
        .win_tail  (job[j].tail),
        .res_valid (res_valid[j]),
        .res       (res[j])
    );
  end

endmodule
