// One resolver pipe: key FIFO, NH read and slot select, bucket and path reads, protection select.
module cal_nhr_pipe
  import cal_pkg::SEQ_W;
  import cal_pkg::cal_ctrl_word_t;
  import cal_nhr_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 16384,
    parameter int unsigned BUCKETS    = 16384,
    parameter int unsigned PATHS      = 4096,
    parameter bit          PIPE       = 1'b0
) (
    input  logic                          clk,
    input  logic                          rst,
    input  logic                          req_valid,
    input  nhr_req_t                      req,
           cal_nhr_wr_if.ram              wr,
    input  logic             [GROUPS-1:0] down,
    output logic             [ SEQ_W-1:0] rd_next,
    output logic                          res_valid,
    output nhr_result_t                   res,
    input  logic                          res_pop
);

  localparam int unsigned NIBBLE_W = $clog2(cal_pkg::CTRL_PER_WORD);
  localparam int unsigned NH_STAGES = NHR_NH_STAGES;
  localparam int unsigned BUCKET_STAGES = NHR_BUCKET_STAGES;
  localparam int unsigned PATH_STAGES = NHR_PATH_STAGES;
  localparam int unsigned KEY_LEVEL_W = $clog2(NHR_KEY_FIFO_DEPTH + 1);
  localparam int unsigned RESULT_LEVEL_W = $clog2(NHR_RESULT_FIFO_DEPTH + 1);

  // Only the low K_MAX bits of the hash can reach a bucket address
  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic                epoch;
    logic [NH_IDX_W-1:0] nh;
    logic [K_MAX-1:0]    hash;
  } key_t;

  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic                epoch;
    logic [NIBBLE_W-1:0] nibble;
    logic [K_MAX-1:0]    hash;
    nhr_cause_e          cause;   // NONE while the frame reads the tables
  } nh_stage_t;

  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    nhr_cause_e            cause;
    logic                  group;  // the path index comes from a bucket
    logic [PATH_IDX_W-1:0] path;
  } bucket_stage_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    nhr_cause_e       cause;
  } path_stage_t;

  localparam int unsigned KEY_ENTRY_W = $bits(key_t);

  // KEY FIFO
  key_t key_in;
  key_t key_head;
  logic key_empty;
  logic key_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker: the ingress limits the frames in flight below the depth.
  logic key_full;
  logic [KEY_LEVEL_W-1:0] key_level;
  // verilator lint_on UNUSEDSIGNAL
  logic result_full;
  logic [RESULT_LEVEL_W-1:0] result_level;

  assign key_in.seq   = req.seq;
  assign key_in.epoch = req.epoch;
  assign key_in.nh    = req.nh;
  assign key_in.hash  = req.hash[K_MAX-1:0];

  cal_fifo #(
      .DEPTH(NHR_KEY_FIFO_DEPTH),
      .WIDTH(KEY_ENTRY_W)
  ) u_key_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (req_valid),
      .push_data(key_in),
      .full     (key_full),
      .pop      (key_pop),
      .pop_data (key_head),
      .empty    (key_empty),
      .level    (key_level),
      .wr_ptr   (),
      .rd_ptr   ()
  );

  // ISSUE
  // A frame that reads nothing shares its slot with a write, so the sweep takes every cycle.
  logic key_in_range;
  logic read_request;
  logic read_ready;
  logic nh_read;
  nh_stage_t issue;

  assign key_in_range = (32'(key_head.nh) < NH_ENTRIES);
  assign read_request = !key_empty && key_in_range && !wr.sweep;
  assign key_pop = !key_empty && read_ready;
  assign nh_read = key_pop && read_request;

  always_comb begin
    issue.seq    = key_head.seq;
    issue.epoch  = key_head.epoch;
    issue.nibble = key_head.nh[NIBBLE_W-1:0];
    issue.hash   = key_head.hash;
    if (!key_in_range) begin
      issue.cause = NCAUSE_NH_RANGE;
    end else if (wr.sweep) begin
      issue.cause = NCAUSE_NH_MISS;
    end else begin
      issue.cause = NCAUSE_NONE;
    end
  end

  // REPLICA
  cal_ctrl_word_t nh_ctrl;
  nhr_slot_t [1:0] nh_slot;
  logic bucket_read;
  logic [$clog2(BUCKETS)-1:0] bucket_index;
  nhr_bucket_t bucket;
  logic path_read;
  logic [PATH_IDX_W-1:0] path_index;
  nhr_path_t path;

  cal_nhr_replica #(
      .NH_ENTRIES(NH_ENTRIES),
      .BUCKETS   (BUCKETS),
      .PATHS     (PATHS)
  ) u_replica (
      .clk         (clk),
      .rst         (rst),
      .wr          (wr),
      .read_request(read_request),
      .read_ready  (read_ready),
      .nh_read     (nh_read),
      .nh_index    (key_head.nh[$clog2(NH_ENTRIES)-1:0]),
      .nh_ctrl     (nh_ctrl),
      .nh_slot     (nh_slot),
      .bucket_read (bucket_read),
      .bucket_index(bucket_index),
      .bucket      (bucket),
      .path_read   (path_read),
      .path_index  (path_index[$clog2(PATHS)-1:0]),
      .path        (path)
  );

  // NH READ
  logic [NH_STAGES-1:0] nh_valid;
  nh_stage_t [NH_STAGES-1:0] nh_stage;

  always_ff @(posedge clk) begin
    if (rst) begin
      nh_valid <= '0;
    end else begin
      nh_valid <= {nh_valid[NH_STAGES-2:0], key_pop};
    end
  end

  always_ff @(posedge clk) begin
    if (key_pop) begin
      nh_stage[0] <= issue;
    end
    for (int i = 1; i < NH_STAGES; i++) begin
      if (nh_valid[i-1]) begin
        nh_stage[i] <= nh_stage[i-1];
      end
    end
  end

  // SLOT SELECT
  nh_stage_t nh_last;
  logic slot_num;
  logic entry_hit;
  nhr_slot_t slot;
  logic [K_MAX-1:0] group_mask;
  logic group_fits;
  bucket_stage_t slot_result;

  assign nh_last = nh_stage[NH_STAGES-1];

  cal_epoch_select u_epoch_select (
      .ctrl    (nh_ctrl),
      .nibble  (nh_last.nibble),
      .epoch   (nh_last.epoch),
      .slot_num(slot_num),
      .hit     (entry_hit)
  );

  assign slot = nh_slot[slot_num];

  always_comb begin
    for (int b = 0; b < K_MAX; b++) begin
      group_mask[b] = (K_W'(b) < slot.k);
    end
  end

  // The base is a multiple of 2^k here and BUCKETS a multiple of 2^12, so the group fits exactly
  // when its base is below BUCKETS.
  assign group_fits = (slot.k <= K_W'(K_MAX)) && ((slot.index[K_MAX-1:0] & group_mask) == '0) &&
      (32'(slot.index) < BUCKETS);

  always_comb begin
    slot_result.seq   = nh_last.seq;
    slot_result.cause = nh_last.cause;
    slot_result.group = 1'b0;
    slot_result.path  = slot.index | PATH_IDX_W'(nh_last.hash & group_mask);
    if (nh_last.cause == NCAUSE_NONE) begin
      if (!entry_hit) begin
        slot_result.cause = NCAUSE_NH_MISS;
      end else if (slot.kind == SLOT_PATH) begin
        slot_result.path = slot.index;
      end else if (slot.kind == SLOT_GROUP) begin
        slot_result.group = 1'b1;
        if (!group_fits) begin
          slot_result.cause = NCAUSE_BUCKET_INVALID;
        end
      end else begin
        slot_result.cause = NCAUSE_NH_MISS;
      end
    end
  end

  logic select_valid;
  bucket_stage_t select_stage;

  always_ff @(posedge clk) begin
    if (rst) begin
      select_valid <= 1'b0;
    end else begin
      select_valid <= nh_valid[NH_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (nh_valid[NH_STAGES-1]) begin
      select_stage <= slot_result;
    end
  end

  // BUCKET READ
  // A GROUP slot carries its bucket address in the path field until the bucket gives the path.
  logic [BUCKET_STAGES-1:0] bucket_valid;
  bucket_stage_t [BUCKET_STAGES-1:0] bucket_stage;

  assign bucket_read  = select_valid && (select_stage.cause == NCAUSE_NONE) && select_stage.group;
  assign bucket_index = select_stage.path[$clog2(BUCKETS)-1:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      bucket_valid <= '0;
    end else begin
      bucket_valid <= {bucket_valid[BUCKET_STAGES-2:0], select_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      bucket_stage[0] <= select_stage;
    end
    for (int i = 1; i < BUCKET_STAGES; i++) begin
      if (bucket_valid[i-1]) begin
        bucket_stage[i] <= bucket_stage[i-1];
      end
    end
  end

  bucket_stage_t bucket_last;
  path_stage_t   bucket_result;

  assign bucket_last = bucket_stage[BUCKET_STAGES-1];

  always_comb begin
    bucket_result.seq   = bucket_last.seq;
    bucket_result.cause = bucket_last.cause;
    path_index          = bucket_last.path;
    if (bucket_last.group) begin
      path_index = bucket.path;
    end
    if (bucket_last.cause == NCAUSE_NONE) begin
      if (bucket_last.group && !bucket.valid) begin
        bucket_result.cause = NCAUSE_BUCKET_INVALID;
      end else if (32'(path_index) >= PATHS) begin
        bucket_result.cause = NCAUSE_PATH_INVALID;
      end
    end
  end

  assign path_read = bucket_valid[BUCKET_STAGES-1] && (bucket_result.cause == NCAUSE_NONE);

  // PATH READ
  logic [PATH_STAGES-1:0] path_valid;
  path_stage_t [PATH_STAGES-1:0] path_stage;

  always_ff @(posedge clk) begin
    if (rst) begin
      path_valid <= '0;
    end else begin
      path_valid <= {path_valid[PATH_STAGES-2:0], bucket_valid[BUCKET_STAGES-1]};
    end
  end

  always_ff @(posedge clk) begin
    if (bucket_valid[BUCKET_STAGES-1]) begin
      path_stage[0] <= bucket_result;
    end
    for (int i = 1; i < PATH_STAGES; i++) begin
      if (path_valid[i-1]) begin
        path_stage[i] <= path_stage[i-1];
      end
    end
  end

  // PROGRESS
  // A frame has completed its path read once its read data is registered
  logic path_done;

  assign path_done = path_valid[PATH_STAGES-2];

  cal_read_progress #(
      .PIPE(PIPE)
  ) u_progress (
      .clk    (clk),
      .rst    (rst),
      .advance(path_done),
      .rd_next(rd_next)
  );

  // PROTECTION SELECT
  path_stage_t path_last;
  logic primary_down;
  logic backup_down;
  nhr_result_t result;

  assign path_last = path_stage[PATH_STAGES-1];
  assign primary_down = down[path.primary.group];
  assign backup_down = down[path.backup.group];

  always_comb begin
    result.seq    = path_last.seq;
    result.cause  = path_last.cause;
    result.backup = 1'b0;
    result.dest   = '0;
    result.adj    = '0;
    if (path_last.cause == NCAUSE_NONE) begin
      if (!path.primary.valid) begin
        result.cause = NCAUSE_PATH_INVALID;
      end else if (!primary_down) begin
        result.dest = path.primary.dest;
        result.adj  = path.primary.adj;
      end else if (path.backup.valid && !backup_down) begin
        result.backup = 1'b1;
        result.dest   = path.backup.dest;
        result.adj    = path.backup.adj;
      end else begin
        result.cause = NCAUSE_PATH_DOWN;
      end
    end
  end

  logic done_valid;
  nhr_result_t done;

  always_ff @(posedge clk) begin
    if (rst) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= path_valid[PATH_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (path_valid[PATH_STAGES-1]) begin
      done <= result;
    end
  end

  // RESULT FIFO
  // The head entry is held in a register, so the merge and the output walk start from flops. The
  // entry after the head is read ahead, and a pop only selects the register's next value.
  localparam int unsigned RESULT_PTR_W = $clog2(NHR_RESULT_FIFO_DEPTH);
  localparam logic [RESULT_PTR_W-1:0] RESULT_LAST = RESULT_PTR_W'(NHR_RESULT_FIFO_DEPTH - 1);

  nhr_result_t result_store[NHR_RESULT_FIFO_DEPTH];  // the head entry as well

  logic [RESULT_PTR_W-1:0] result_wr_ptr;
  logic [RESULT_PTR_W-1:0] result_next_ptr;  // entry after the head
  logic result_empty;
  logic result_push;
  logic result_pop;
  nhr_result_t result_next;
  nhr_result_t result_head_q;

  assign result_push = done_valid && !result_full;
  assign result_pop  = res_pop && !result_empty;
  assign result_full = (result_level == RESULT_LEVEL_W'(NHR_RESULT_FIFO_DEPTH));
  assign result_next = result_store[result_next_ptr];

  // The pop arrives late from the output walk, so both next levels are ready before it and the pop
  // only selects one.
  logic [RESULT_LEVEL_W-1:0] result_level_popped;
  logic [RESULT_LEVEL_W-1:0] result_level_held;
  logic result_last;  // the head is the only entry

  assign result_level_popped = result_push ? result_level : result_level - 1'b1;
  assign result_level_held   = result_push ? result_level + 1'b1 : result_level;
  assign result_last         = result_level == RESULT_LEVEL_W'(1);

  always_ff @(posedge clk) begin
    if (rst) begin
      result_wr_ptr   <= '0;
      result_next_ptr <= RESULT_PTR_W'(1);
      result_level    <= '0;
      result_empty    <= 1'b1;
    end else begin
      if (result_push) begin
        result_wr_ptr <= (result_wr_ptr == RESULT_LAST) ? '0 : result_wr_ptr + 1'b1;
      end
      if (result_pop) begin
        result_next_ptr <= (result_next_ptr == RESULT_LAST) ? '0 : result_next_ptr + 1'b1;
      end
      result_level <= result_pop ? result_level_popped : result_level_held;
      result_empty <= result_pop ? result_last && !result_push : result_empty && !result_push;
    end
  end

  always_ff @(posedge clk) begin
    if (result_push) begin
      result_store[result_wr_ptr] <= done;
    end
  end

  // A push goes straight to the head register when it finds the FIFO empty or its last entry
  // popped.
  always_ff @(posedge clk) begin
    if (result_pop) begin
      result_head_q <= result_last ? done : result_next;
    end else if (result_empty) begin
      result_head_q <= done;
    end
  end

  assign res_valid = !result_empty;
  assign res       = result_head_q;

endmodule
