// Resolver lookup: routing by number to two pipes and the ordered merge of their results.
module cal_nhr_lookup
  import cal_pkg::PIPES;
  import cal_nhr_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 16384,
    parameter int unsigned BUCKETS    = 16384,
    parameter int unsigned PATHS      = 4096
) (
    input logic                 clk,
    input logic                 rst,
          cal_nhr_req_if.snk    req,
          cal_nhr_result_if.src result,
          cal_epoch_if.sched    epoch,
          cal_nhr_wr_if.ram     wr0,
          cal_nhr_wr_if.ram     wr1,
          cal_nhr_prot_if.pipe  prot
);

  // ROUTING
  // The two requests of a cycle have consecutive numbers, so they never share a pipe.
  logic     [PIPES-1:0] pipe_valid;
  nhr_req_t [PIPES-1:0] pipe_req;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      pipe_valid[p] = 1'b0;
      pipe_req[p]   = req.req[0];
      if (req.valid[1] && (req.req[1].seq[0] == p[0])) begin
        pipe_valid[p] = 1'b1;
        pipe_req[p]   = req.req[1];
      end else if (req.valid[0] && (req.req[0].seq[0] == p[0])) begin
        pipe_valid[p] = 1'b1;
      end
    end
  end

  // PIPES
  logic        [PIPES-1:0] res_valid;
  nhr_result_t [PIPES-1:0] res;
  logic        [PIPES-1:0] res_pop;

  cal_nhr_pipe #(
      .NH_ENTRIES(NH_ENTRIES),
      .BUCKETS   (BUCKETS),
      .PATHS     (PATHS),
      .PIPE      (1'b0)
  ) u_pipe0 (
      .clk      (clk),
      .rst      (rst),
      .req_valid(pipe_valid[0]),
      .req      (pipe_req[0]),
      .wr       (wr0),
      .down     (prot.down),
      .rd_next  (epoch.rd_next[0]),
      .res_valid(res_valid[0]),
      .res      (res[0]),
      .res_pop  (res_pop[0])
  );

  cal_nhr_pipe #(
      .NH_ENTRIES(NH_ENTRIES),
      .BUCKETS   (BUCKETS),
      .PATHS     (PATHS),
      .PIPE      (1'b1)
  ) u_pipe1 (
      .clk      (clk),
      .rst      (rst),
      .req_valid(pipe_valid[1]),
      .req      (pipe_req[1]),
      .wr       (wr1),
      .down     (prot.down),
      .rd_next  (epoch.rd_next[1]),
      .res_valid(res_valid[1]),
      .res      (res[1]),
      .res_pop  (res_pop[1])
  );

  // ORDERED MERGE
  logic head_pipe;  // pipe holding the next number
  logic [PIPES-1:0] taken;

  always_comb begin
    result.valid[0] = res_valid[head_pipe];
    result.valid[1] = res_valid[head_pipe] && res_valid[!head_pipe];
    result.result[0] = res[head_pipe];
    result.result[1] = res[!head_pipe];
    taken[0] = result.pop[0] && result.valid[0];
    taken[1] = result.pop[1] && result.valid[1] && taken[0];
    res_pop[0] = head_pipe ? taken[1] : taken[0];
    res_pop[1] = head_pipe ? taken[0] : taken[1];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head_pipe <= 1'b0;
    end else begin
      head_pipe <= head_pipe ^ (taken[0] && !taken[1]);
    end
  end

endmodule
