// Descriptor queue that emits up to two descriptors a cycle and numbers them on emission.
module cal_ingress_desc_queue
  import cal_pkg::*;
  import cal_ingress_pkg::*;
(
    input logic clk,
    input logic rst,

    // PARSE RESULTS, in frame order
    input logic       [NUM_JOBS-1:0] res_valid,
    input cal_parse_t [NUM_JOBS-1:0] res,

    // EPOCH AT EMISSION
    input logic               epoch_tag,
    input logic [LABEL_W-1:0] epoch_base,

    // DESCRIPTORS
    output logic      [PIPES-1:0] desc_valid,
    output cal_desc_t [PIPES-1:0] desc,
    output logic      [SEQ_W-1:0] seq_next
);

  // A beat that resolves three frames leaves none pending, so one stored entry is the worst case.
  localparam int unsigned QUEUE_DEPTH = 1;
  localparam int unsigned LIST_LEN = QUEUE_DEPTH + NUM_JOBS;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // NEW RESULTS, PACKED TO THE FRONT
  // A and B resolve only in that order, so the valid patterns are P, A, PA, AB and PAB.
  logic       [NUM_JOBS-1:0] new_valid;
  cal_parse_t [NUM_JOBS-1:0] new_entry;

  always_comb begin
    if (res_valid[JOB_P]) begin
      new_valid = res_valid;
      new_entry = res;
    end else begin
      new_valid = {1'b0, res_valid[JOB_B], res_valid[JOB_A]};
      new_entry = {res[JOB_B], res[JOB_B], res[JOB_A]};
    end
  end

  // STORED ENTRIES FOLLOWED BY NEW ONES
  logic       [    COUNT_W-1:0] count_q;
  cal_parse_t [QUEUE_DEPTH-1:0] stored_q;
  logic       [   LIST_LEN-1:0] list_valid;
  cal_parse_t [   LIST_LEN-2:0] list;

  always_comb begin
    list_valid = '0;
    list       = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (COUNT_W'(i) < count_q) begin
        list_valid[i] = 1'b1;
        list[i]       = stored_q[i];
      end
    end
    for (int n = 0; n < NUM_JOBS; n++) begin
      list_valid[n+int'(count_q)] = new_valid[n];
      if (n + int'(count_q) < LIST_LEN - 1) begin
        list[n+int'(count_q)] = new_entry[n];
      end
    end
  end

  // The last place is never reached. Only the bound checker reads this flag.
  /* verilator lint_off UNUSEDSIGNAL */
  logic lost;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lost = list_valid[LIST_LEN-1];

  // EMISSION REGISTER AND QUEUE
  logic [PIPES-1:0] out_valid_q;
  cal_parse_t [PIPES-1:0] out_q;
  logic [COUNT_W-1:0] count_d;

  always_comb begin
    count_d = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (list_valid[i+PIPES]) begin
        count_d = COUNT_W'(i + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q <= '0;
      count_q     <= '0;
    end else begin
      out_valid_q <= list_valid[PIPES-1:0];
      count_q     <= count_d;
    end
  end

  always_ff @(posedge clk) begin
    out_q    <= list[PIPES-1:0];
    stored_q <= list[QUEUE_DEPTH+PIPES-1:PIPES];
  end

  // NUMBERING
  logic [SEQ_W-1:0] seq0_q;
  logic [SEQ_W-1:0] seq1_q;
  logic [SEQ_W-1:0] emitted;

  assign emitted = SEQ_W'(out_valid_q[0]) + SEQ_W'(out_valid_q[1]);

  always_ff @(posedge clk) begin
    if (rst) begin
      seq0_q <= '0;
      seq1_q <= SEQ_W'(1);
    end else begin
      seq0_q <= seq0_q + emitted;
      seq1_q <= seq1_q + emitted;
    end
  end

  // The epoch and base pass straight through so that a descriptor carries the values of the cycle
  // it is presented in, the cycle the boundary is compared against seq_next.
  always_comb begin
    for (int d = 0; d < PIPES; d++) begin
      desc[d].epoch = epoch_tag;
      desc[d].base  = epoch_base;
      desc[d].cause = out_q[d].cause;
      desc[d].hdr   = out_q[d].hdr;
    end
    desc[0].seq = seq0_q;
    desc[1].seq = seq1_q;
  end

  assign desc_valid = out_valid_q;
  assign seq_next   = seq0_q;

endmodule
