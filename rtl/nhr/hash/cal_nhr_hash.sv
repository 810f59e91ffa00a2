// Flow hash of the resolver: two lanes of header parse and CRC-32, in window order.
module cal_nhr_hash
  import cal_nhr_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
          cal_nhr_cfg_if.use_cfg cfg,
          cal_nhr_window_if.snk  window,
          cal_nhr_req_if.src     req
);

  localparam int unsigned LANES = 2;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    cal_nhr_hash_lane u_lane (
        .clk         (clk),
        .rst         (rst),
        .etype_mpls  (cfg.etype),
        .tag_type    (cfg.tag_type),
        .hash_fields (cfg.hash_fields),
        .hash_seed   (cfg.hash_seed),
        .window_valid(window.valid[l]),
        .window_seq  (window.window[l].seq),
        .window_epoch(window.window[l].epoch),
        .window_nh   (window.window[l].nh),
        .window_len  (window.window[l].len),
        .window_bytes(window.window[l].bytes),
        .req_valid   (req.valid[l]),
        .req         (req.req[l])
    );
  end

endmodule
