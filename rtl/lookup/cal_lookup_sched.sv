// Lookup scheduler: two pipes and the ordered merge of their results.
module cal_lookup_sched
  import cal_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = 65536
) (
    input logic              clk,
    input logic              rst,
          cal_desc_if.snk    desc,
          cal_lookup_if.pipe lookup0,
          cal_lookup_if.pipe lookup1,
          cal_result_if.src  result,
          cal_epoch_if.sched epoch
);

  // ROUTING
  // The two descriptors of a cycle have consecutive numbers, so they never share a pipe.
  logic      [PIPES-1:0] pipe_valid;
  cal_desc_t [PIPES-1:0] pipe_desc;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      pipe_valid[p] = 1'b0;
      pipe_desc[p]  = desc.desc[0];
      if (desc.valid[1] && (desc.desc[1].seq[0] == p[0])) begin
        pipe_valid[p] = 1'b1;
        pipe_desc[p]  = desc.desc[1];
      end else if (desc.valid[0] && (desc.desc[0].seq[0] == p[0])) begin
        pipe_valid[p] = 1'b1;
      end
    end
  end

  // PIPES
  logic        [PIPES-1:0] res_valid;
  cal_result_t [PIPES-1:0] res;
  logic        [PIPES-1:0] res_pop;

  cal_lookup_pipe #(
      .ILM_ENTRIES(ILM_ENTRIES),
      .PIPE       (1'b0)
  ) u_pipe0 (
      .clk        (clk),
      .rst        (rst),
      .desc_valid (pipe_valid[0]),
      .desc       (pipe_desc[0]),
      .key_release(desc.key_release[0]),
      .lookup     (lookup0),
      .rd_next    (epoch.rd_next[0]),
      .res_valid  (res_valid[0]),
      .res        (res[0]),
      .res_pop    (res_pop[0])
  );

  cal_lookup_pipe #(
      .ILM_ENTRIES(ILM_ENTRIES),
      .PIPE       (1'b1)
  ) u_pipe1 (
      .clk        (clk),
      .rst        (rst),
      .desc_valid (pipe_valid[1]),
      .desc       (pipe_desc[1]),
      .key_release(desc.key_release[1]),
      .lookup     (lookup1),
      .rd_next    (epoch.rd_next[1]),
      .res_valid  (res_valid[1]),
      .res        (res[1]),
      .res_pop    (res_pop[1])
  );

  // ORDERED MERGE
  logic head_pipe;  // pipe holding the next number
  logic [PIPES-1:0] taken;

  always_comb begin
    result.valid[0] = res_valid[head_pipe];
    result.valid[1] = res_valid[head_pipe] && res_valid[!head_pipe];
    result.res[0] = res[head_pipe];
    result.res[1] = res[!head_pipe];
    taken[0] = result.pop[0] && result.valid[0];
    taken[1] = result.pop[1] && result.valid[1] && taken[0];
    res_pop[0] = head_pipe ? taken[1] : taken[0];
    res_pop[1] = head_pipe ? taken[0] : taken[1];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head_pipe <= 1'b0;
      desc.frame_release <= '0;
    end else begin
      head_pipe <= head_pipe ^ (taken[0] && !taken[1]);
      desc.frame_release <= {taken[1], taken[0] && !taken[1]};
    end
  end

endmodule
