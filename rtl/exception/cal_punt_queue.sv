// Punt queue that holds whole frames and releases each one after its end is written.
module cal_punt_queue
  import cal_pkg::*;
(
    input logic clk,
    input logic rst,
    input cal_seg_t [SEGS-1:0] lane_seg,  // registered punt lanes
    input cal_cause_e [SEGS-1:0] lane_cause,
    output logic [SEGS-1:0] end_valid,  // frame ends of the previous cycle, lane order
    output logic [SEGS-1:0] end_overflow,
    cal_seg_bus_if.src punt_bus
);

  localparam int unsigned ROW_W = $clog2(PUNT_BEATS);
  localparam int unsigned PTR_W = ROW_W + 1;
  localparam int unsigned MAX_STARTS = 2;
  localparam int unsigned STARTS_W = $clog2(SEGS + 1);

  localparam int unsigned LANE_IDX_W = $clog2(SEGS);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [LANE_IDX_W-1:0] lane_t;
  typedef logic [LANE_IDX_W:0] fill_t;

  // Pointer bases of the write chain
  localparam int unsigned BASES = 4;

  typedef enum logic [1:0] {
    BASE_WRITE,
    BASE_FIRST,
    BASE_ROW,
    BASE_REL
  } base_e;

  typedef struct packed {
    base_e base;
    logic [LANE_IDX_W:0] offset;
  } pos_t;

  typedef struct packed {
    cal_cause_e cause;
    cal_seg_t   seg;
  } lane_word_t;

  localparam int unsigned LANE_W = $bits(lane_word_t);

  // POINTERS AND FRAME STATE
  ptr_t wr_ptr;  // next row to open
  ptr_t rel_ptr;  // rows below are released
  ptr_t rd_ptr;  // next row to read
  ptr_t frame_first;  // first row of the open frame
  ptr_t frame_row;  // row the open frame is filling
  fill_t frame_fill;  // next lane of that row, SEGS when full
  logic frame_open;
  logic frame_drop;  // the open frame ran out of rows

  // ROW DESCRIPTORS
  logic [SEGS-1:0] row_mask[PUNT_BEATS];
  logic row_start[PUNT_BEATS];

  // PLACEMENT
  logic [SEGS-1:0] carry_lanes;  // lanes of the frame open at the start of the beat
  logic [SEGS-1:0] later_lanes;  // lanes from the first start of the beat up
  logic [SEGS-1:0] packed_lanes;
  logic carry_fallback;
  ptr_t wr_ptr_next;
  ptr_t rel_ptr_next;
  ptr_t frame_first_next;
  ptr_t frame_row_next;
  fill_t frame_fill_next;
  logic frame_open_next;
  logic frame_drop_next;
  logic [SEGS-1:0] lane_we;
  logic [SEGS-1:0] lane_opens;
  lane_t [SEGS-1:0] lane_dest;
  row_t [SEGS-1:0] lane_row;
  pos_t [SEGS-1:0] lane_pos;
  ptr_t candidate[BASES][SEGS+1];
  logic room[BASES][SEGS+1];
  logic [SEGS-1:0] run_head;
  logic [SEGS-1:0] run_mask[SEGS];
  logic [SEGS-1:0] end_valid_next;
  logic [SEGS-1:0] end_overflow_next;
  logic [SEGS-1:0] desc_head;
  logic [SEGS-1:0] desc_open;
  row_t [SEGS-1:0] desc_row;
  logic [SEGS-1:0] desc_mask[SEGS];
  logic [SEGS-1:0] desc_start;
  ptr_t rel_seen;  // rel_ptr once the row descriptors are final

  // LANE MEMORY PORTS
  logic [SEGS-1:0] mem_we_next;
  row_t [SEGS-1:0] mem_waddr_next;
  lane_word_t [SEGS-1:0] mem_wdata_next;
  logic [SEGS-1:0] mem_we;
  row_t [SEGS-1:0] mem_waddr;
  lane_word_t [SEGS-1:0] mem_wdata;

  // READ SIDE
  localparam int unsigned PREFETCH = 2 * SEGS;

  logic [SEGS-1:0] row_ready;  // window row j is released
  logic [SEGS-1:0] row_ready_next;
  logic [PREFETCH-1:0] released_above;
  logic [SEGS-1:0] prefetch_mask[PREFETCH];
  logic prefetch_start[PREFETCH];
  logic [SEGS-1:0] window_mask[SEGS];
  logic window_start[SEGS];
  logic [SEGS-1:0] window_mask_next[SEGS];
  logic window_start_next[SEGS];
  logic [SEGS-1:0] take;
  logic [SEGS-1:0] taken_lanes;
  logic [STARTS_W-1:0] take_count;
  logic [SEGS-1:0] lane_re;
  row_t [SEGS-1:0] lane_raddr;
  lane_word_t [SEGS-1:0] lane_rdata;
  logic [SEGS-1:0] lane_re_q;
  row_t [SEGS-1:0] lane_raddr_q;
  logic [SEGS-1:0] taken_address;
  logic [SEGS-1:0] taken_data;
  logic read_address;  // read address at the macros
  logic read_data;  // read data from the macros
  logic buf_room;
  ptr_t rd_ptr_ahead[SEGS+1];
  logic issue;
  logic pop;

  // OUTPUT BUFFER
  localparam int unsigned BUF_DEPTH = 3;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);

  lane_word_t [SEGS-1:0] out_buf   [BUF_DEPTH];
  logic [BUF_CNT_W-1:0] buf_head;
  logic [BUF_CNT_W-1:0] buf_count;
  logic [BUF_CNT_W-1:0] buf_tail;

  // CONTINUING FRAME
  // Every frame packs its segments after the last one it wrote, and a frame that starts in the beat
  // packs only into lanes at or above its start lane. When the frame open at the start of the beat
  // would pack into a lane at or above the first start, its segments keep their own lanes in a new
  // row instead, so no lane memory is written twice in a cycle.
  always_comb begin
    logic  seen_start;
    fill_t count;
    lane_t base;

    seen_start = 1'b0;
    count      = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (lane_seg[s].valid && lane_seg[s].start) begin
        seen_start = 1'b1;
      end
      later_lanes[s] = seen_start;
      carry_lanes[s] = lane_seg[s].valid && !seen_start;
      count          = count + fill_t'(carry_lanes[s]);
    end

    base         = (frame_fill == fill_t'(SEGS)) ? '0 : lane_t'(frame_fill);
    packed_lanes = '0;
    for (int k = 0; k < SEGS; k++) begin
      if (fill_t'(k) < count) begin
        packed_lanes[base+lane_t'(k)] = 1'b1;
      end
    end

    carry_fallback = frame_open && !frame_drop && ((packed_lanes & later_lanes) != '0);
  end

  // CANDIDATE POINTERS
  // Every pointer the chain can produce in one beat is a registered pointer plus at most SEGS, so
  // the sums and the room checks are formed here in parallel and the chain only moves small
  // (base, offset) pairs. A row fits unless it is PUNT_BEATS rows ahead of the read pointer.
  always_comb begin
    ptr_t limit;
    limit = {~rd_ptr[PTR_W-1], rd_ptr[ROW_W-1:0]};
    for (int k = 0; k <= SEGS; k++) begin
      candidate[BASE_WRITE][k] = wr_ptr + ptr_t'(k);
      candidate[BASE_FIRST][k] = frame_first + ptr_t'(k);
      candidate[BASE_ROW][k]   = frame_row + ptr_t'(k);
      candidate[BASE_REL][k]   = rel_ptr + ptr_t'(k);
      for (int b = 0; b < BASES; b++) begin
        room[b][k] = candidate[b][k] != limit;
      end
    end
  end

  // WRITE CHAIN
  // Rollback rewinds the write pointer to the frame's first row before the next lane of the same
  // beat is placed, so a later frame of the beat reuses the rows.
  always_comb begin
    pos_t  ptr;
    pos_t  first;
    pos_t  rel;
    pos_t  row;
    fill_t fill;
    lane_t dest;
    logic  open;
    logic  drop;
    logic  fallback_row;

    ptr          = '{base: BASE_WRITE, offset: '0};
    rel          = '{base: BASE_REL, offset: '0};
    first        = '{base: BASE_FIRST, offset: '0};
    row          = '{base: BASE_ROW, offset: '0};
    fill         = frame_fill;
    open         = frame_open;
    drop         = frame_drop;
    fallback_row = 1'b0;

    for (int s = 0; s < SEGS; s++) begin
      lane_we[s]           = 1'b0;
      lane_opens[s]        = 1'b0;
      lane_dest[s]         = lane_t'(s);
      lane_pos[s]          = row;
      end_valid_next[s]    = 1'b0;
      end_overflow_next[s] = 1'b0;
      dest                 = lane_t'(s);

      if (lane_seg[s].valid) begin
        if (lane_seg[s].start) begin
          if (open) begin
            ptr = first;
          end
          open  = 1'b1;
          drop  = 1'b0;
          first = ptr;
          if (room[ptr.base][ptr.offset]) begin
            row           = ptr;
            ptr.offset    = ptr.offset + 1'b1;
            lane_opens[s] = 1'b1;
          end else begin
            drop = 1'b1;
          end
        end else if (open && !drop && carry_fallback && carry_lanes[s]) begin
          if (!fallback_row) begin
            if (room[ptr.base][ptr.offset]) begin
              row           = ptr;
              ptr.offset    = ptr.offset + 1'b1;
              lane_opens[s] = 1'b1;
              fallback_row  = 1'b1;
            end else begin
              drop = 1'b1;
            end
          end
        end else if (open && !drop) begin
          if (fill == fill_t'(SEGS)) begin
            if (room[ptr.base][ptr.offset]) begin
              row           = ptr;
              ptr.offset    = ptr.offset + 1'b1;
              fill          = '0;
              lane_opens[s] = 1'b1;
            end else begin
              drop = 1'b1;
            end
          end
          dest = lane_t'(fill);
        end

        if (open && !drop) begin
          lane_we[s]   = 1'b1;
          lane_dest[s] = dest;
          lane_pos[s]  = row;
          fill         = fill_t'(dest) + 1'b1;
        end

        if (open && lane_seg[s].eop) begin
          end_valid_next[s]    = 1'b1;
          end_overflow_next[s] = drop;
          if (drop || lane_seg[s].error) begin
            ptr = first;
          end else begin
            rel = ptr;
          end
          open = 1'b0;
          drop = 1'b0;
        end
      end
    end

    for (int s = 0; s < SEGS; s++) begin
      lane_row[s] = row_t'(candidate[lane_pos[s].base][lane_pos[s].offset]);
    end
    wr_ptr_next      = candidate[ptr.base][ptr.offset];
    rel_ptr_next     = candidate[rel.base][rel.offset];
    frame_first_next = candidate[first.base][first.offset];
    frame_row_next   = candidate[row.base][row.offset];
    frame_fill_next  = fill;
    frame_open_next  = open;
    frame_drop_next  = drop;
  end

  // ROW RUNS
  // A run is the lanes written into one row in this beat; an opening run replaces the row's
  // descriptor, a continuing run adds to it.
  always_comb begin
    logic written;
    row_t last_row;

    written  = 1'b0;
    last_row = '0;
    for (int s = 0; s < SEGS; s++) begin
      run_head[s] = lane_we[s] && (lane_opens[s] || !written || lane_row[s] != last_row);
      if (lane_we[s]) begin
        written  = 1'b1;
        last_row = lane_row[s];
      end
    end

    for (int s = 0; s < SEGS; s++) begin
      logic in_run;
      in_run      = 1'b1;
      run_mask[s] = '0;
      for (int t = s; t < SEGS; t++) begin
        if (t > s && run_head[t]) begin
          in_run = 1'b0;
        end
        if (in_run && lane_we[t]) begin
          run_mask[s][lane_dest[t]] = 1'b1;
        end
      end
    end
  end

  // FRAME STATE UPDATE
  always_ff @(posedge clk) begin
    if (rst) begin
      wr_ptr       <= '0;
      rel_ptr      <= '0;
      rel_seen     <= '0;
      frame_first  <= '0;
      frame_row    <= '0;
      frame_fill   <= '0;
      frame_open   <= 1'b0;
      frame_drop   <= 1'b0;
      end_valid    <= '0;
      end_overflow <= '0;
    end else begin
      wr_ptr       <= wr_ptr_next;
      rel_ptr      <= rel_ptr_next;
      rel_seen     <= rel_ptr;
      frame_first  <= frame_first_next;
      frame_row    <= frame_row_next;
      frame_fill   <= frame_fill_next;
      frame_open   <= frame_open_next;
      frame_drop   <= frame_drop_next;
      end_valid    <= end_valid_next;
      end_overflow <= end_overflow_next;
    end
  end

  // Row descriptor updates are registered first and applied a cycle later, in beat order. Later
  // runs win when a rolled-back row is reused in the same beat.
  always_ff @(posedge clk) begin
    if (rst) begin
      desc_head <= '0;
    end else begin
      desc_head <= run_head;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SEGS; s++) begin
      desc_open[s]  <= lane_opens[s];
      desc_row[s]   <= lane_row[s];
      desc_mask[s]  <= run_mask[s];
      desc_start[s] <= lane_seg[s].start;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int r = 0; r < PUNT_BEATS; r++) begin
        row_mask[r]  <= '0;
        row_start[r] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < SEGS; s++) begin
        if (desc_head[s] && desc_open[s]) begin
          row_mask[desc_row[s]]  <= desc_mask[s];
          row_start[desc_row[s]] <= desc_start[s];
        end else if (desc_head[s]) begin
          row_mask[desc_row[s]] <= row_mask[desc_row[s]] | desc_mask[s];
        end
      end
    end
  end

  // LANE MEMORIES
  // The writes are registered once more to keep the placement chain off the macro pins. Rows are
  // read only once their release is seen two cycles later, so a read never overtakes its write.
  always_comb begin
    for (int m = 0; m < SEGS; m++) begin
      mem_we_next[m]    = 1'b0;
      mem_waddr_next[m] = '0;
      mem_wdata_next[m] = '{cause: lane_cause[m], seg: lane_seg[m]};
      for (int s = 0; s < SEGS; s++) begin
        if (lane_we[s] && lane_dest[s] == lane_t'(m)) begin
          mem_we_next[m]    = 1'b1;
          mem_waddr_next[m] = lane_row[s];
          mem_wdata_next[m] = '{cause: lane_cause[s], seg: lane_seg[s]};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mem_we    <= '0;
      mem_waddr <= '0;
    end else begin
      mem_we    <= mem_we_next;
      mem_waddr <= mem_waddr_next;
    end
  end

  always_ff @(posedge clk) begin
    mem_wdata <= mem_wdata_next;
  end

  for (genvar m = 0; m < SEGS; m++) begin : g_lane
    cal_rf_2p #(
        .DEPTH(PUNT_BEATS),
        .WIDTH(LANE_W)
    ) u_lane_ram (
        .clk  (clk),
        .we   (mem_we[m]),
        .waddr(mem_waddr[m]),
        .wdata(mem_wdata[m]),
        .wmask({LANE_W{1'b1}}),
        .re   (lane_re_q[m]),
        .raddr(lane_raddr_q[m]),
        .rdata(lane_rdata[m])
    );
  end

  // ROW WINDOW
  // The descriptors of the next rows to read are held in flops, refilled each cycle from the array
  // for the read pointer after this cycle's advance, to keep the 128-to-1 selection off the merge.
  // A row counts as released two cycles after its end was placed, once the window holds its final
  // descriptor and the lane memories hold its data.
  always_comb begin
    for (int k = 0; k < PREFETCH; k++) begin
      row_t row;
      row               = row_t'(rd_ptr + ptr_t'(k));
      prefetch_mask[k]  = row_mask[row];
      prefetch_start[k] = row_start[row];
    end
    for (int k = 0; k < PREFETCH; k++) begin
      released_above[k] = (rel_seen - rd_ptr) > ptr_t'(k);
    end
    for (int j = 0; j < SEGS; j++) begin
      window_mask_next[j]  = prefetch_mask[j];
      window_start_next[j] = prefetch_start[j];
      row_ready_next[j]    = released_above[j];
      for (int m = 1; m <= SEGS; m++) begin
        if (issue && take_count == STARTS_W'(m)) begin
          window_mask_next[j]  = prefetch_mask[j+m];
          window_start_next[j] = prefetch_start[j+m];
          row_ready_next[j]    = released_above[j+m];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      row_ready <= '0;
      for (int j = 0; j < SEGS; j++) begin
        window_mask[j]  <= '0;
        window_start[j] <= 1'b0;
      end
    end else begin
      row_ready <= row_ready_next;
      for (int j = 0; j < SEGS; j++) begin
        window_mask[j]  <= window_mask_next[j];
        window_start[j] <= window_start_next[j];
      end
    end
  end

  // MERGE RELEASED ROWS
  // Rows join the beat while their lanes lie above every lane taken so far.
  always_comb begin
    logic [    SEGS-1:0] below;
    logic [STARTS_W-1:0] starts;

    take        = '0;
    taken_lanes = '0;
    below       = '0;
    starts      = '0;
    take_count  = '0;
    lane_re     = '0;
    lane_raddr  = '0;

    for (int j = 0; j < SEGS; j++) begin
      row_t row;
      row = row_t'(rd_ptr + ptr_t'(j));

      if ((j == 0 || take[j-1])
          && row_ready[j]
          && (window_mask[j] & below) == '0
          && (starts + STARTS_W'(window_start[j])) <= STARTS_W'(MAX_STARTS)) begin
        take[j]     = 1'b1;
        take_count  = take_count + 1'b1;
        taken_lanes = taken_lanes | window_mask[j];
        starts      = starts + STARTS_W'(window_start[j]);
        for (int s = 0; s < SEGS; s++) begin
          if (window_mask[j][s]) begin
            lane_re[s]    = 1'b1;
            lane_raddr[s] = row;
          end
        end
        for (int s = 0; s < SEGS; s++) begin
          below[s] = 1'b0;
          for (int t = s; t < SEGS; t++) begin
            below[s] = below[s] | taken_lanes[t];
          end
        end
      end
    end
  end

  // READ ISSUE
  always_comb begin
    for (int k = 0; k <= SEGS; k++) begin
      rd_ptr_ahead[k] = rd_ptr + ptr_t'(k);
    end
  end

  // The read address is registered in front of the macros, so data returns two cycles after
  // issue and the output buffer holds three beats to keep one beat a cycle.
  assign pop = punt_bus.ready && (buf_count != '0);
  assign buf_room = (buf_count + BUF_CNT_W'(read_address) + BUF_CNT_W'(read_data)) < BUF_CNT_W'(BUF_DEPTH);
  assign issue = take[0] && (buf_room || pop);

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_ptr        <= '0;
      read_address  <= 1'b0;
      read_data     <= 1'b0;
      lane_re_q     <= '0;
      lane_raddr_q  <= '0;
      taken_address <= '0;
      taken_data    <= '0;
      buf_head      <= '0;
      buf_count     <= '0;
    end else begin
      read_address  <= issue;
      read_data     <= read_address;
      lane_re_q     <= issue ? lane_re : '0;
      lane_raddr_q  <= lane_raddr;
      taken_address <= taken_lanes;
      taken_data    <= taken_address;
      if (issue) begin
        rd_ptr <= rd_ptr_ahead[take_count];
      end
      if (pop) begin
        buf_head <= next_slot(buf_head);
      end
      buf_count <= buf_count + BUF_CNT_W'(read_data) - BUF_CNT_W'(pop);
    end
  end

  // OUTPUT BUFFER
  function automatic logic [BUF_CNT_W-1:0] next_slot(logic [BUF_CNT_W-1:0] slot);
    return (slot == BUF_CNT_W'(BUF_DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  always_comb begin
    buf_tail = buf_head;
    for (int k = 0; k < BUF_DEPTH - 1; k++) begin
      if (buf_count > BUF_CNT_W'(k)) begin
        buf_tail = next_slot(buf_tail);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_data) begin
      for (int s = 0; s < SEGS; s++) begin
        out_buf[buf_tail][s]           <= lane_rdata[s];
        out_buf[buf_tail][s].seg.valid <= taken_data[s];
      end
    end
  end

  // Control fields are forced low on invalid lanes, so they are known from reset on
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      lane_word_t word;
      logic       valid;

      word                   = out_buf[buf_head][s];
      valid                  = (buf_count != '0) && word.seg.valid;
      punt_bus.seg[s]        = word.seg;
      punt_bus.seg[s].valid  = valid;
      punt_bus.seg[s].start  = valid && word.seg.start;
      punt_bus.seg[s].eop    = valid && word.seg.eop;
      punt_bus.seg[s].error  = valid && word.seg.error;
      punt_bus.meta[s]       = '0;
      punt_bus.meta[s].cause = (valid && word.seg.start) ? word.cause : CAUSE_NONE;
    end
  end

endmodule
