// Packs forwarded segments into output beats of four with at most two starts.
module cal_editor_pack
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst,
    input  logic                                      advance,
    input  cal_out_seg_t [MAIN_SLOTS-1:0]             slots,
    input  logic         [MAIN_SLOTS-1:0][RANK_W-1:0] ranks,
    input  logic         [   COUNT_W-1:0]             count,
    input  logic                                      out_ready,
    output cal_seg_t     [      SEGS-1:0]             out_seg,
    output cal_meta_t    [      SEGS-1:0]             out_meta,
    output logic                                      room
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned STARTS_W = 2;

  cal_out_seg_t [   SEGS-1:0] head;
  logic         [LEVEL_W-1:0] level;
  logic         [ TAKE_W-1:0] take;

  cal_editor_segbuf #(
      .DEPTH (DEPTH),
      .INPUTS(MAIN_SLOTS),
      .MOST  (MAIN_MOST)
  ) u_buffer (
      .clk     (clk),
      .rst     (rst),
      .write   (advance),
      .in_seg  (slots),
      .in_rank (ranks),
      .in_count(count),
      .take    (take),
      .head    (head),
      .level   (level),
      .room    (room)
  );

  // BEAT SELECTION
  logic      [  SEGS-1:0]              valid_q;
  logic      [  SEGS-1:0]              start_q;
  logic      [  SEGS-1:0]              eop_q;
  logic      [  SEGS-1:0][EMPTY_W-1:0] empty_q;
  logic      [  SEGS-1:0]              error_q;
  logic      [  SEGS-1:0][ PORT_W-1:0] port_q;
  cal_meta_t [  SEGS-1:0]              meta_q;
  logic      [  SEGS-1:0][  SEG_W-1:0] data_q;
  logic                                load;
  logic      [TAKE_W-1:0]              fit;

  // A beat with no valid segment may be replaced while ready is low
  assign load = out_ready || (valid_q == '0);

  always_comb begin
    logic [STARTS_W-1:0] starts;
    logic                stop;
    fit    = '0;
    starts = '0;
    stop   = 1'b0;
    for (int l = 0; l < SEGS; l++) begin
      if (LEVEL_W'(l) >= level || (head[l].seg.start && starts == STARTS_W'(MAX_OUT_STARTS))) begin
        stop = 1'b1;
      end
      if (!stop) begin
        fit    = fit + 1'b1;
        starts = starts + STARTS_W'(head[l].seg.start);
      end
    end
  end

  assign take = load ? fit : '0;

  // OUTPUT BEAT
  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
      start_q <= '0;
      eop_q   <= '0;
      empty_q <= '0;
      error_q <= '0;
      port_q  <= '0;
      meta_q  <= '0;
    end else if (load) begin
      for (int l = 0; l < SEGS; l++) begin
        logic used;
        used = TAKE_W'(l) < fit;
        valid_q[l] <= used;
        start_q[l] <= used && head[l].seg.start;
        eop_q[l]   <= used && head[l].seg.eop;
        empty_q[l] <= used ? head[l].seg.empty : '0;
        error_q[l] <= used && head[l].seg.error;
        port_q[l]  <= used ? head[l].seg.port : '0;
        meta_q[l]  <= used ? head[l].meta : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int l = 0; l < SEGS; l++) begin
        data_q[l] <= head[l].seg.data;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < SEGS; l++) begin
      out_seg[l].valid = valid_q[l];
      out_seg[l].start = start_q[l];
      out_seg[l].eop   = eop_q[l];
      out_seg[l].empty = empty_q[l];
      out_seg[l].error = error_q[l];
      out_seg[l].port  = port_q[l];
      out_seg[l].data  = data_q[l];
      out_meta[l]      = meta_q[l];
    end
  end

endmodule
