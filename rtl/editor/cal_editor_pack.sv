// Packs forwarded segments into output beats of four with at most two starts.
module cal_editor_pack
  import cal_pkg::*;
  import cal_editor_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst,
    input  logic                                       advance,
    input  cal_main_seg_t [     LANES-1:0]             mains,
    input  logic          [     LANES-1:0]             main_valid,
    input  cal_extra_t    [     LANES-1:0]             gained,
    input  logic          [     LANES-1:0]             gained_valid,
    input  logic          [MAIN_SLOTS-1:0][RANK_W-1:0] ranks,
    input  logic          [   COUNT_W-1:0]             count,
    input  logic                                       out_ready,
    output cal_seg_t      [      SEGS-1:0]             out_seg,
    output cal_meta_t     [      SEGS-1:0]             out_meta,
    output logic                                       room
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned STARTS_W = $clog2(MAX_OUT_STARTS + 1);

  // BUFFER WRITE
  // A gained segment is the end of its frame and holds at most CARRY_BYTES bytes.
  logic          [MAIN_SLOTS-1:0]                 slot_valid;
  cal_main_seg_t [MAIN_SLOTS-1:0]                 slots;
  logic          [   COUNT_W-1:0]                 written;
  logic          [      SEGS-1:0][MAIN_SEG_W-1:0] head_bits;
  cal_main_seg_t [      SEGS-1:0]                 head;
  logic          [   LEVEL_W-1:0]                 level;
  logic          [    TAKE_W-1:0]                 take;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      slot_valid[2*p]                = advance && main_valid[p];
      slots[2*p]                     = mains[p];
      slot_valid[2*p+1]              = advance && gained_valid[p];
      slots[2*p+1]                   = '0;
      slots[2*p+1].eop               = 1'b1;
      slots[2*p+1].empty             = gained[p].empty;
      slots[2*p+1].error             = gained[p].error;
      slots[2*p+1].data[CARRY_W-1:0] = gained[p].data;
    end
  end

  assign written = advance ? count : '0;

  cal_editor_segbuf #(
      .DEPTH (DEPTH),
      .INPUTS(MAIN_SLOTS),
      .WIDTH (MAIN_SEG_W)
  ) u_buffer (
      .clk     (clk),
      .rst     (rst),
      .in_valid(slot_valid),
      .in_entry(slots),
      .in_rank (ranks),
      .in_count(written),
      .take    (take),
      .head    (head_bits),
      .level   (level)
  );

  always_comb begin
    for (int l = 0; l < SEGS; l++) begin
      head[l] = cal_main_seg_t'(head_bits[l]);
    end
  end

  // ROOM
  // The flag allows the worst case of one more beat after this cycle's writes and take.
  logic [LEVEL_W-1:0] level_next;

  assign level_next = LEVEL_W'(32'(level) + 32'(written) - 32'(take));

  always_ff @(posedge clk) begin
    if (rst) begin
      room <= 1'b0;
    end else begin
      room <= level_next <= LEVEL_W'(DEPTH - MAIN_MOST);
    end
  end

  // BEAT SELECTION
  logic [  SEGS-1:0]              valid_q;
  logic [  SEGS-1:0]              start_q;
  logic [  SEGS-1:0]              eop_q;
  logic [  SEGS-1:0][EMPTY_W-1:0] empty_q;
  logic [  SEGS-1:0]              error_q;
  logic [  SEGS-1:0][ PORT_W-1:0] port_q;
  logic [  SEGS-1:0][   NH_W-1:0] nh_q;
  logic [  SEGS-1:0][  TTL_W-1:0] ttl_q;
  logic [  SEGS-1:0]              ttl_valid_q;
  logic [  SEGS-1:0][  SEG_W-1:0] data_q;
  logic                           load;
  logic [TAKE_W-1:0]              fit;

  // A beat with no valid segment may be replaced while ready is low
  assign load = out_ready || (valid_q == '0);

  always_comb begin
    logic [STARTS_W-1:0] starts;
    logic                stop;
    fit    = '0;
    starts = '0;
    stop   = 1'b0;
    for (int l = 0; l < SEGS; l++) begin
      if (LEVEL_W'(l) >= level || (head[l].start && starts == STARTS_W'(MAX_OUT_STARTS))) begin
        stop = 1'b1;
      end
      if (!stop) begin
        fit    = fit + 1'b1;
        starts = starts + STARTS_W'(head[l].start);
      end
    end
  end

  assign take = load ? fit : '0;

  // OUTPUT BEAT
  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q     <= '0;
      start_q     <= '0;
      eop_q       <= '0;
      empty_q     <= '0;
      error_q     <= '0;
      port_q      <= '0;
      nh_q        <= '0;
      ttl_q       <= '0;
      ttl_valid_q <= '0;
    end else if (load) begin
      for (int l = 0; l < SEGS; l++) begin
        logic used;
        used = TAKE_W'(l) < fit;
        valid_q[l]     <= used;
        start_q[l]     <= used && head[l].start;
        eop_q[l]       <= used && head[l].eop;
        empty_q[l]     <= used ? head[l].empty : '0;
        error_q[l]     <= used && head[l].error;
        port_q[l]      <= used ? head[l].port : '0;
        nh_q[l]        <= used ? head[l].nh : '0;
        ttl_q[l]       <= used ? head[l].ttl : '0;
        ttl_valid_q[l] <= used && head[l].ttl_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int l = 0; l < SEGS; l++) begin
        data_q[l] <= head[l].data;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < SEGS; l++) begin
      out_seg[l].valid      = valid_q[l];
      out_seg[l].start      = start_q[l];
      out_seg[l].eop        = eop_q[l];
      out_seg[l].empty      = empty_q[l];
      out_seg[l].error      = error_q[l];
      out_seg[l].port       = port_q[l];
      out_seg[l].data       = data_q[l];
      out_meta[l]           = '0;
      out_meta[l].nh        = nh_q[l];
      out_meta[l].ttl       = ttl_q[l];
      out_meta[l].ttl_valid = ttl_valid_q[l];
    end
  end

endmodule
