// One resolver replica: NH, bucket and path tables with the write queue and its write slots.
module cal_nhr_replica
  import cal_pkg::cal_ctrl_word_t;
  import cal_pkg::CTRL_PER_WORD;
  import cal_pkg::CTRL_WORD_W;
  import cal_pkg::WRITE_QUEUE_DEPTH;
  import cal_pkg::WRITE_SLOT_PERIOD;
  import cal_nhr_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 16384,
    parameter int unsigned BUCKETS    = 16384,
    parameter int unsigned PATHS      = 4096
) (
    input  logic                                      clk,
    input  logic                                      rst,
           cal_nhr_wr_if.ram                          wr,
    input  logic                                      read_request,  // the key at the head reads
    output logic                                      read_ready,
    input  logic                                      nh_read,
    input  logic             [$clog2(NH_ENTRIES)-1:0] nh_index,
    output cal_ctrl_word_t                            nh_ctrl,       // three cycles after nh_read
    output nhr_slot_t        [                   1:0] nh_slot,
    input  logic                                      bucket_read,
    input  logic             [   $clog2(BUCKETS)-1:0] bucket_index,
    output nhr_bucket_t                               bucket,        // three cycles after
    input  logic                                      path_read,
    input  logic             [     $clog2(PATHS)-1:0] path_index,
    output nhr_path_t                                 path           // three cycles after
);

  localparam int unsigned NH_W = $clog2(NH_ENTRIES);
  localparam int unsigned BUCKET_W = $clog2(BUCKETS);
  localparam int unsigned PATH_W = $clog2(PATHS);
  localparam int unsigned NIBBLE_W = $clog2(CTRL_PER_WORD);
  localparam int unsigned CTRL_WORDS = NH_ENTRIES / CTRL_PER_WORD;
  localparam int unsigned WR_W = $bits(nhr_wr_t);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(WRITE_QUEUE_DEPTH + 1);
  localparam int unsigned SLOTS = 2;
  // A write travels in its issue slot and reaches each table when that slot reaches the table's
  // access stage, where no frame reads. The access muxes give the write priority.
  localparam int unsigned BUCKET_DELAY = NHR_BUCKET_DELAY;
  localparam int unsigned PATH_DELAY = NHR_PATH_DELAY;

  typedef struct packed {
    logic [BUCKET_W-1:0] index;
    nhr_bucket_t         data;
  } bucket_wr_t;

  typedef struct packed {
    logic [PATH_W-1:0] index;
    nhr_path_t         data;
  } path_wr_t;

  // WRITE QUEUE
  nhr_wr_t queue_head;
  logic queue_full;
  logic queue_empty;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic [QUEUE_LEVEL_W-1:0] queue_level;
  // verilator lint_on UNUSEDSIGNAL
  logic write_now;

  cal_fifo #(
      .DEPTH(WRITE_QUEUE_DEPTH),
      .WIDTH(WR_W)
  ) u_write_queue (
      .clk      (clk),
      .rst      (rst),
      .push     (wr.valid),
      .push_data(wr.wr),
      .full     (queue_full),
      .pop      (write_now),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .level    (queue_level),
      .wr_ptr   (),
      .rd_ptr   ()
  );

  assign wr.ready = !queue_full;

  // RESERVED WRITE SLOT AND ISSUE
  cal_write_slot #(
      .PERIOD(WRITE_SLOT_PERIOD)
  ) u_write_slot (
      .clk          (clk),
      .rst          (rst),
      .write_waiting(!queue_empty),
      .read_request (read_request),
      .write_now    (write_now),
      .read_ready   (read_ready)
  );

  // Writes past the end of a table are dropped rather than folded onto another entry
  logic nh_in_range;
  logic bucket_in_range;
  logic path_in_range;

  assign nh_in_range = (32'(queue_head.nh_index) < NH_ENTRIES);
  assign bucket_in_range = (32'(queue_head.bucket_index) < BUCKETS);
  assign path_in_range = (32'(queue_head.path_index) < PATHS);

  // NH ACCESS STAGE
  logic nh_access_read;
  logic nh_access_ctrl_we;
  logic [SLOTS-1:0] nh_access_slot_we;
  logic [NH_W-1:0] nh_access_index;
  cal_ctrl_word_t nh_access_ctrl;
  nhr_slot_t nh_access_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      nh_access_read    <= 1'b0;
      nh_access_ctrl_we <= 1'b0;
      nh_access_slot_we <= '0;
    end else begin
      nh_access_read <= nh_read;
      nh_access_ctrl_we <= write_now && queue_head.ctrl_we && nh_in_range;
      nh_access_slot_we[0] <= write_now && queue_head.slot_we && nh_in_range &&
          !queue_head.slot_num;
      nh_access_slot_we[1] <= write_now && queue_head.slot_we && nh_in_range && queue_head.slot_num;
    end
  end

  always_ff @(posedge clk) begin
    if (write_now) begin
      nh_access_index <= queue_head.nh_index[NH_W-1:0];
      nh_access_ctrl  <= queue_head.ctrl;
      nh_access_slot  <= queue_head.slot;
    end else if (nh_read) begin
      nh_access_index <= nh_index;
    end
  end

  // NH MACROS
  cal_ctrl_word_t nh_ctrl_rdata;
  nhr_slot_t [SLOTS-1:0] nh_slot_rdata;

  cal_sram_sp #(
      .DEPTH(CTRL_WORDS),
      .WIDTH(CTRL_WORD_W)
  ) u_ctrl (
      .clk  (clk),
      .en   (nh_access_read || nh_access_ctrl_we),
      .we   (nh_access_ctrl_we),
      .addr (nh_access_index[NH_W-1:NIBBLE_W]),
      .wdata(nh_access_ctrl),
      .rdata(nh_ctrl_rdata)
  );

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    cal_sram_sp #(
        .DEPTH(NH_ENTRIES),
        .WIDTH(NHR_SLOT_W)
    ) u_slot (
        .clk  (clk),
        .en   (nh_access_read || nh_access_slot_we[s]),
        .we   (nh_access_slot_we[s]),
        .addr (nh_access_index),
        .wdata(nh_access_slot),
        .rdata(nh_slot_rdata[s])
    );
  end

  // NH READ DATA
  logic nh_macro_read;

  always_ff @(posedge clk) begin
    if (rst) begin
      nh_macro_read <= 1'b0;
    end else begin
      nh_macro_read <= nh_access_read;
    end
  end

  always_ff @(posedge clk) begin
    if (nh_macro_read) begin
      nh_ctrl <= nh_ctrl_rdata;
      nh_slot <= nh_slot_rdata;
    end
  end

  // WRITES IN FLIGHT
  // Only the bucket and path parts travel on, each dropped once it has reached its table.
  logic [BUCKET_DELAY-1:0] bucket_line_we;
  bucket_wr_t [BUCKET_DELAY-1:0] bucket_line;
  logic [PATH_DELAY-1:0] path_line_we;
  path_wr_t [PATH_DELAY-1:0] path_line;
  logic bucket_issue;
  logic path_issue;

  assign bucket_issue = write_now && queue_head.bucket_we && bucket_in_range;
  assign path_issue   = write_now && queue_head.path_we && path_in_range;

  always_ff @(posedge clk) begin
    if (rst) begin
      bucket_line_we <= '0;
      path_line_we   <= '0;
    end else begin
      bucket_line_we <= {bucket_line_we[BUCKET_DELAY-2:0], bucket_issue};
      path_line_we   <= {path_line_we[PATH_DELAY-2:0], path_issue};
    end
  end

  always_ff @(posedge clk) begin
    if (write_now) begin
      bucket_line[0].index <= queue_head.bucket_index[BUCKET_W-1:0];
      bucket_line[0].data  <= queue_head.bucket;
      path_line[0].index   <= queue_head.path_index[PATH_W-1:0];
      path_line[0].data    <= queue_head.path;
    end
    for (int i = 1; i < BUCKET_DELAY; i++) begin
      if (bucket_line_we[i-1]) begin
        bucket_line[i] <= bucket_line[i-1];
      end
    end
    for (int i = 1; i < PATH_DELAY; i++) begin
      if (path_line_we[i-1]) begin
        path_line[i] <= path_line[i-1];
      end
    end
  end

  // BUCKET ACCESS STAGE
  logic bucket_wr_we;
  bucket_wr_t bucket_wr;
  logic bucket_access_read;
  logic bucket_access_we;
  logic [BUCKET_W-1:0] bucket_access_index;
  nhr_bucket_t bucket_access_data;

  assign bucket_wr_we = bucket_line_we[BUCKET_DELAY-1];
  assign bucket_wr = bucket_line[BUCKET_DELAY-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      bucket_access_read <= 1'b0;
      bucket_access_we   <= 1'b0;
    end else begin
      bucket_access_read <= bucket_read;
      bucket_access_we   <= bucket_wr_we;
    end
  end

  always_ff @(posedge clk) begin
    if (bucket_wr_we) begin
      bucket_access_index <= bucket_wr.index;
      bucket_access_data  <= bucket_wr.data;
    end else if (bucket_read) begin
      bucket_access_index <= bucket_index;
    end
  end

  nhr_bucket_t bucket_rdata;

  cal_sram_sp #(
      .DEPTH(BUCKETS),
      .WIDTH(NHR_BUCKET_W)
  ) u_buckets (
      .clk  (clk),
      .en   (bucket_access_read || bucket_access_we),
      .we   (bucket_access_we),
      .addr (bucket_access_index),
      .wdata(bucket_access_data),
      .rdata(bucket_rdata)
  );

  logic bucket_macro_read;

  always_ff @(posedge clk) begin
    if (rst) begin
      bucket_macro_read <= 1'b0;
    end else begin
      bucket_macro_read <= bucket_access_read;
    end
  end

  always_ff @(posedge clk) begin
    if (bucket_macro_read) begin
      bucket <= bucket_rdata;
    end
  end

  // PATH ACCESS STAGE
  logic path_wr_we;
  path_wr_t path_wr;
  logic path_access_read;
  logic path_access_we;
  logic [PATH_W-1:0] path_access_index;
  nhr_path_t path_access_data;

  assign path_wr_we = path_line_we[PATH_DELAY-1];
  assign path_wr = path_line[PATH_DELAY-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      path_access_read <= 1'b0;
      path_access_we   <= 1'b0;
    end else begin
      path_access_read <= path_read;
      path_access_we   <= path_wr_we;
    end
  end

  always_ff @(posedge clk) begin
    if (path_wr_we) begin
      path_access_index <= path_wr.index;
      path_access_data  <= path_wr.data;
    end else if (path_read) begin
      path_access_index <= path_index;
    end
  end

  nhr_hop_t primary_rdata;
  nhr_hop_t backup_rdata;

  cal_sram_sp #(
      .DEPTH(PATHS),
      .WIDTH(NHR_HOP_W)
  ) u_primary (
      .clk  (clk),
      .en   (path_access_read || path_access_we),
      .we   (path_access_we),
      .addr (path_access_index),
      .wdata(path_access_data.primary),
      .rdata(primary_rdata)
  );

  cal_sram_sp #(
      .DEPTH(PATHS),
      .WIDTH(NHR_HOP_W)
  ) u_backup (
      .clk  (clk),
      .en   (path_access_read || path_access_we),
      .we   (path_access_we),
      .addr (path_access_index),
      .wdata(path_access_data.backup),
      .rdata(backup_rdata)
  );

  logic path_macro_read;

  always_ff @(posedge clk) begin
    if (rst) begin
      path_macro_read <= 1'b0;
    end else begin
      path_macro_read <= path_access_read;
    end
  end

  always_ff @(posedge clk) begin
    if (path_macro_read) begin
      path.primary <= primary_rdata;
      path.backup  <= backup_rdata;
    end
  end

  // IDLE
  // Every accepted write has landed once its last part has passed its access stage
  assign wr.idle = queue_empty && !nh_access_ctrl_we && (nh_access_slot_we == '0) &&
      (bucket_line_we == '0) && !bucket_access_we && (path_line_we == '0) && !path_access_we;

endmodule
