// Punt queue that holds whole frames and releases each one after its end is written.
module cal_punt_queue
  import cal_pkg::*;
(
    input logic clk,
    input logic rst,
    input cal_seg_t [SEGS-1:0] lane_seg,  // punt lanes
    input cal_cause_e [SEGS-1:0] lane_cause,
    output logic [SEGS-1:0] end_valid,  // frame ends of the previous cycle, lane order
    output logic [SEGS-1:0] end_overflow,
    cal_seg_bus_if.src punt_bus
);

  localparam int unsigned ROW_W = $clog2(PUNT_BEATS);
  localparam int unsigned PTR_W = ROW_W + 1;
  localparam int unsigned MAX_STARTS = 2;
  localparam int unsigned STARTS_W = $clog2(SEGS + 1);
  localparam int unsigned RUNS = SEGS + 2;
  localparam int unsigned LANE_IDX_W = $clog2(SEGS);

  // Row descriptors are banked by row, so the rows read ahead fall in distinct banks
  localparam int unsigned PREFETCH = 2 * SEGS;
  localparam int unsigned BANKS = PREFETCH;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_ROWS = PUNT_BEATS / BANKS;
  localparam int unsigned ENTRY_W = $clog2(BANK_ROWS);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  typedef struct packed {
    cal_cause_e cause;
    cal_seg_t   seg;
  } lane_word_t;

  // A row's segments run from its first lane upwards and wrap to lane 0. The lanes below the first
  // leave in a later beat than the rest.
  typedef struct packed {
    logic            start;  // the row begins with a start segment
    logic [SEGS-1:0] head;   // lanes from the first segment up
    logic [SEGS-1:0] wrap;   // lanes below the first segment
  } row_desc_t;

  // Output fields that must be known whenever the port shows no beat
  typedef struct packed {
    logic               valid;
    logic               start;
    logic               eop;
    logic [EMPTY_W-1:0] empty;
    logic               error;
    cal_cause_e         cause;
  } out_ctrl_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [SEG_W-1:0]  data;
  } out_data_t;

  localparam int unsigned LANE_W = $bits(lane_word_t);

  // POINTERS
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  ptr_t wr_ptr;  // next row to open
  // verilator lint_on UNUSEDSIGNAL
  ptr_t rel_ptr;  // rows below are released
  ptr_t rd_ptr;  // next row to read
  ptr_t rd_limit;  // first row past the capacity
  ptr_t rel_seen;  // rel_ptr once the row descriptors are final

  // ROW DESCRIPTOR WRITES
  logic [RUNS-1:0] run_valid;
  logic [RUNS-1:0][ROW_W-1:0] run_row;
  logic [RUNS-1:0][SEGS-1:0] run_lanes;
  logic [RUNS-1:0][LANE_IDX_W-1:0] run_rot;
  logic [RUNS-1:0] run_start;
  logic [BANKS-1:0] bank_we;
  entry_t [BANKS-1:0] bank_waddr;
  row_desc_t [BANKS-1:0] bank_wdata;
  row_desc_t bank_desc[BANKS][BANK_ROWS];

  // LANE MEMORY PORTS
  logic [SEGS-1:0] mem_we;
  row_t [SEGS-1:0] mem_waddr;
  cal_seg_t [SEGS-1:0] mem_seg;
  cal_cause_e [SEGS-1:0] mem_cause;
  lane_word_t [SEGS-1:0] mem_wdata;

  // READ SIDE
  row_desc_t [BANKS-1:0] bank_rdata;
  row_desc_t [PREFETCH-1:0] prefetch;
  logic [SEGS-1:0] row_ready;  // window row j is released
  logic [SEGS-1:0] row_ready_next;
  logic [PREFETCH-1:0] prefetch_released;
  logic [SEGS-1:0] window_head[SEGS];
  logic [SEGS-1:0] window_wrap[SEGS];
  logic window_start[SEGS];
  logic [SEGS-1:0] window_head_next[SEGS];
  logic [SEGS-1:0] window_wrap_next[SEGS];
  logic window_start_next[SEGS];
  logic row_split;  // the head of window row 0 has left, its wrap lanes have not
  logic row_split_next;
  logic take;  // a run is taken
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
  ptr_t rd_ptr_next;
  logic issue;
  logic pop;

  // OUTPUT BUFFER
  localparam int unsigned BUF_DEPTH = 3;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);

  out_ctrl_t [SEGS-1:0] in_ctrl;
  out_data_t [SEGS-1:0] in_data;
  out_ctrl_t [SEGS-1:0] buf_ctrl[BUF_DEPTH];  // entry 0 drives the punt port
  out_data_t [SEGS-1:0] buf_data[BUF_DEPTH];
  logic [BUF_CNT_W-1:0] buf_count;
  logic [BUF_CNT_W-1:0] buf_kept;
  out_ctrl_t [SEGS-1:0] shift_ctrl[BUF_DEPTH];  // entry i+1, or a free entry
  out_data_t [SEGS-1:0] shift_data[BUF_DEPTH];

  // PLACEMENT
  cal_punt_place #(
      .ROW_W(ROW_W),
      .PTR_W(PTR_W),
      .RUNS (RUNS)
  ) u_place (
      .clk         (clk),
      .rst         (rst),
      .in_seg      (lane_seg),
      .in_cause    (lane_cause),
      .limit       (rd_limit),
      .wr_ptr      (wr_ptr),
      .rel_ptr     (rel_ptr),
      .end_valid   (end_valid),
      .end_overflow(end_overflow),
      .mem_we      (mem_we),
      .mem_waddr   (mem_waddr),
      .mem_seg     (mem_seg),
      .mem_cause   (mem_cause),
      .run_valid   (run_valid),
      .run_row     (run_row),
      .run_lanes   (run_lanes),
      .run_rot     (run_rot),
      .run_start   (run_start)
  );

  assign rd_limit = {~rd_ptr[PTR_W-1], rd_ptr[ROW_W-1:0]};

  always_ff @(posedge clk) begin
    if (rst) begin
      rel_seen <= '0;
    end else begin
      rel_seen <= rel_ptr;
    end
  end

  // ROW DESCRIPTORS
  function automatic logic [SEGS-1:0] from_lane(logic [LANE_IDX_W-1:0] first);
    logic [SEGS-1:0] lanes;
    for (int s = 0; s < SEGS; s++) begin
      lanes[s] = LANE_IDX_W'(s) >= first;
    end
    return lanes;
  endfunction

  // Runs are applied a cycle after placement, in beat order. The rows kept in one beat are at most
  // SEGS consecutive rows and fall in distinct banks. A bank can also see a run of a frame rolled
  // back in the same beat, whose row is free, so the later run wins.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_we[b]    = 1'b0;
      bank_waddr[b] = '0;
      bank_wdata[b] = '0;
      for (int r = 0; r < RUNS; r++) begin
        if (run_valid[r] && run_row[r][BANK_W-1:0] == BANK_W'(b)) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] = run_row[r][ROW_W-1:BANK_W];
          bank_wdata[b] = '{
              start: run_start[r],
              head: run_lanes[r] & from_lane(run_rot[r]),
              wrap: run_lanes[r] & ~from_lane(run_rot[r])
          };
        end
      end
    end
  end

  // A descriptor is read only once its row is released, after its last write
  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < BANK_ROWS; e++) begin
        if (bank_we[b] && bank_waddr[b] == entry_t'(e)) begin
          bank_desc[b][e] <= bank_wdata[b];
        end
      end
    end
  end

  // LANE MEMORIES
  // Rows are read only once their release is seen two cycles after their last write, so a read
  // never overtakes its write.
  always_comb begin
    for (int m = 0; m < SEGS; m++) begin
      mem_wdata[m] = '{cause: mem_cause[m], seg: mem_seg[m]};
    end
  end

  for (genvar m = 0; m < SEGS; m++) begin : g_lane
    cal_rf_2p_mapped #(
        .DEPTH(PUNT_BEATS),
        .WIDTH(LANE_W)
    ) u_lane_ram (
        .clk  (clk),
        .rst  (rst),
        .we   (mem_we[m]),
        .waddr(mem_waddr[m]),
        .wdata(mem_wdata[m]),
        .re   (lane_re_q[m]),
        .raddr(lane_raddr_q[m]),
        .rdata(lane_rdata[m])
    );
  end

  // ROW WINDOW
  // The descriptors of the next rows to read are held in flops, refilled each cycle for the read
  // pointer after this cycle's advance, to keep the bank selection off the merge. A row counts as
  // released two cycles after its end was placed, once the window holds its final descriptor and
  // the lane memories hold its data.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      entry_t entry;
      entry = rd_ptr[ROW_W-1:BANK_W];
      if (BANK_W'(b) < rd_ptr[BANK_W-1:0]) begin
        entry = entry + 1'b1;
      end
      bank_rdata[b] = bank_desc[b][entry];
    end
    for (int k = 0; k < PREFETCH; k++) begin
      prefetch[k] = bank_rdata[BANK_W'(rd_ptr[BANK_W-1:0]+BANK_W'(k))];
    end
  end

  always_comb begin
    for (int k = 0; k < PREFETCH; k++) begin
      prefetch_released[k] = (rel_seen - rd_ptr) > ptr_t'(k);
    end
    for (int j = 0; j < SEGS; j++) begin
      window_head_next[j]  = prefetch[j].head;
      window_wrap_next[j]  = prefetch[j].wrap;
      window_start_next[j] = prefetch[j].start;
      row_ready_next[j]    = prefetch_released[j];
      for (int m = 1; m <= SEGS; m++) begin
        if (issue && take_count == STARTS_W'(m)) begin
          window_head_next[j]  = prefetch[j+m].head;
          window_wrap_next[j]  = prefetch[j+m].wrap;
          window_start_next[j] = prefetch[j+m].start;
          row_ready_next[j]    = prefetch_released[j+m];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      row_ready <= '0;
      for (int j = 0; j < SEGS; j++) begin
        window_head[j]  <= '0;
        window_wrap[j]  <= '0;
        window_start[j] <= 1'b0;
      end
    end else begin
      row_ready <= row_ready_next;
      for (int j = 0; j < SEGS; j++) begin
        window_head[j]  <= window_head_next[j];
        window_wrap[j]  <= window_wrap_next[j];
        window_start[j] <= window_start_next[j];
      end
    end
  end

  // MERGE RELEASED ROWS
  // Runs of lanes join the beat while they lie above every lane taken so far. A row whose segments
  // wrap ends the beat after its head and leaves its wrap lanes for the next one, because those lie
  // below its head. Punted frames have two segments or more, because a frame that ends in its start
  // segment is refused at the input, so a back-to-back stream never needs a third start in a beat.
  always_comb begin
    logic [    SEGS-1:0] below;
    logic [STARTS_W-1:0] starts;
    logic                open;

    take           = 1'b0;
    taken_lanes    = '0;
    below          = '0;
    starts         = '0;
    open           = 1'b1;
    take_count     = '0;
    row_split_next = row_split;
    lane_re        = '0;
    lane_raddr     = '0;

    for (int j = 0; j < SEGS; j++) begin
      row_t            row;
      logic [SEGS-1:0] lanes;
      logic [SEGS-1:0] wrap_left;
      logic            start;

      row = row_t'(rd_ptr + ptr_t'(j));
      if (j == 0 && row_split) begin
        lanes = window_wrap[0];
        wrap_left = '0;
        start = 1'b0;
      end else begin
        lanes = window_head[j];
        wrap_left = window_wrap[j];
        start = window_start[j];
      end

      if (open
          && row_ready[j]
          && (lanes & below) == '0
          && (starts + STARTS_W'(start)) <= STARTS_W'(MAX_STARTS)) begin
        take        = 1'b1;
        taken_lanes = taken_lanes | lanes;
        starts      = starts + STARTS_W'(start);
        for (int s = 0; s < SEGS; s++) begin
          if (lanes[s]) begin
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
        if (wrap_left != '0) begin
          row_split_next = 1'b1;
          open           = 1'b0;
        end else begin
          row_split_next = 1'b0;
          take_count = take_count + 1'b1;
        end
      end else begin
        open = 1'b0;
      end
    end
  end

  // READ ISSUE
  always_comb begin
    rd_ptr_next = rd_ptr;
    for (int k = 1; k <= SEGS; k++) begin
      if (take_count == STARTS_W'(k)) begin
        rd_ptr_next = rd_ptr + ptr_t'(k);
      end
    end
  end

  // The read address is registered in front of the macros, so data returns two cycles after
  // issue and the output buffer holds three beats to keep one beat a cycle.
  assign pop = punt_bus.ready && (buf_count != '0);
  assign buf_room = (buf_count + BUF_CNT_W'(read_address) + BUF_CNT_W'(read_data)) <
      BUF_CNT_W'(BUF_DEPTH);
  assign issue = take && (buf_room || pop);

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_ptr        <= '0;
      row_split     <= 1'b0;
      read_address  <= 1'b0;
      read_data     <= 1'b0;
      lane_re_q     <= '0;
      lane_raddr_q  <= '0;
      taken_address <= '0;
      taken_data    <= '0;
    end else begin
      read_address  <= issue;
      read_data     <= read_address;
      lane_re_q     <= issue ? lane_re : '0;
      lane_raddr_q  <= lane_raddr;
      taken_address <= taken_lanes;
      taken_data    <= taken_address;
      if (issue) begin
        rd_ptr    <= rd_ptr_next;
        row_split <= row_split_next;
      end
    end
  end

  // OUTPUT BUFFER
  // Entry 0 is the head and drives the punt port straight from flops. Control fields are forced
  // low on invalid lanes and on free entries, so the port is known from reset on.
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      logic valid;
      valid            = taken_data[s];
      in_ctrl[s].valid = valid;
      in_ctrl[s].start = valid && lane_rdata[s].seg.start;
      in_ctrl[s].eop   = valid && lane_rdata[s].seg.eop;
      in_ctrl[s].empty = (valid && lane_rdata[s].seg.eop) ? lane_rdata[s].seg.empty : '0;
      in_ctrl[s].error = valid && lane_rdata[s].seg.error;
      in_ctrl[s].cause = (valid && lane_rdata[s].seg.start) ? lane_rdata[s].cause : CAUSE_NONE;
      in_data[s].port  = lane_rdata[s].seg.port;
      in_data[s].data  = lane_rdata[s].seg.data;
    end
  end

  assign buf_kept = buf_count - BUF_CNT_W'(pop);

  always_comb begin
    for (int i = 0; i < BUF_DEPTH - 1; i++) begin
      shift_ctrl[i] = buf_ctrl[i+1];
      shift_data[i] = buf_data[i+1];
    end
    shift_ctrl[BUF_DEPTH-1] = '0;
    shift_data[BUF_DEPTH-1] = buf_data[BUF_DEPTH-1];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      buf_count <= '0;
      for (int i = 0; i < BUF_DEPTH; i++) begin
        buf_ctrl[i] <= '0;
      end
    end else begin
      buf_count <= buf_kept + BUF_CNT_W'(read_data);
      for (int i = 0; i < BUF_DEPTH; i++) begin
        if (read_data && buf_kept == BUF_CNT_W'(i)) begin
          buf_ctrl[i] <= in_ctrl;
        end else if (pop) begin
          buf_ctrl[i] <= shift_ctrl[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BUF_DEPTH; i++) begin
      if (read_data && buf_kept == BUF_CNT_W'(i)) begin
        buf_data[i] <= in_data;
      end else if (pop) begin
        buf_data[i] <= shift_data[i];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      punt_bus.seg[s].valid  = buf_ctrl[0][s].valid;
      punt_bus.seg[s].start  = buf_ctrl[0][s].start;
      punt_bus.seg[s].eop    = buf_ctrl[0][s].eop;
      punt_bus.seg[s].empty  = buf_ctrl[0][s].empty;
      punt_bus.seg[s].error  = buf_ctrl[0][s].error;
      punt_bus.seg[s].port   = buf_data[0][s].port;
      punt_bus.seg[s].data   = buf_data[0][s].data;
      punt_bus.meta[s]       = '0;
      punt_bus.meta[s].cause = buf_ctrl[0][s].cause;
    end
  end

endmodule
