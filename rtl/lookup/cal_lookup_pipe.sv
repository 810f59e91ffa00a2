// One lookup pipe: key checks, key FIFO, replica requests and the result FIFO.
module cal_lookup_pipe
  import cal_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = 65536,
    parameter bit          PIPE        = 1'b0
) (
    input  logic                          clk,
    input  logic                          rst,
    input  logic                          desc_valid,
    input  cal_desc_t                     desc,
    output logic                          key_release,
           cal_lookup_if.pipe             lookup,
    output logic              [SEQ_W-1:0] rd_next,
    output logic                          res_valid,
    output cal_result_t                   res,
    input  logic                          res_pop
);

  localparam int unsigned INDEX_W = $clog2(ILM_ENTRIES);
  localparam int unsigned DIFF_W = LABEL_W + 1;
  localparam int unsigned RESERVED_W = $clog2(RESERVED_LABELS);
  localparam logic [TTL_W-1:0] TTL_LAST_HOP = TTL_W'(1);
  // Covers the replica's four cycles from request to response
  localparam int unsigned META_FIFO_DEPTH = 8;
  localparam logic [3:0] IP_VERSION_4 = 4'd4;
  localparam logic [3:0] IP_VERSION_6 = 4'd6;

  // Fields the result needs that the replica does not carry
  typedef struct packed {
    cal_cause_e cause;
    cal_hdr_t   hdr;
  } key_meta_t;

  typedef struct packed {
    cal_lookup_req_t req;
    key_meta_t       meta;
  } key_t;

  localparam int unsigned KEY_W = $bits(key_t);
  localparam int unsigned META_W = $bits(key_meta_t);
  localparam int unsigned RESULT_W = $bits(cal_result_t);
  localparam int unsigned KEY_LEVEL_W = $clog2(KEY_FIFO_DEPTH + 1);
  localparam int unsigned META_LEVEL_W = $clog2(META_FIFO_DEPTH + 1);
  localparam int unsigned RESULT_LEVEL_W = $clog2(RESULT_FIFO_DEPTH + 1);

  // DESCRIPTOR STAGE
  logic in_valid;
  cal_desc_t in_desc;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= desc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_valid) begin
      in_desc <= desc;
    end
  end

  // KEY CHECKS
  logic [DIFF_W-1:0] diff;
  logic below_base;
  logic beyond_block;
  logic reserved;
  logic expired;
  cal_cause_e key_cause;
  key_t key;

  assign diff = {1'b0, in_desc.hdr.label} - {1'b0, in_desc.base};
  assign below_base = diff[DIFF_W-1];
  assign beyond_block = (diff[LABEL_W-1:INDEX_W] != '0);
  assign reserved = (in_desc.hdr.label[LABEL_W-1:RESERVED_W] == '0);
  assign expired = (in_desc.hdr.ttl <= TTL_LAST_HOP);

  always_comb begin
    if (in_desc.cause != CAUSE_NONE) begin
      key_cause = in_desc.cause;
    end else if (reserved) begin
      key_cause = CAUSE_RESERVED_LABEL;
    end else if (expired) begin
      key_cause = CAUSE_TTL_EXPIRED;
    end else if (below_base || beyond_block) begin
      key_cause = CAUSE_OUT_OF_BLOCK;
    end else begin
      key_cause = CAUSE_NONE;
    end
  end

  always_comb begin
    key.req.seq = in_desc.seq;
    key.req.read = (key_cause == CAUSE_NONE);
    key.req.epoch = in_desc.epoch;
    key.req.index = ILM_IDX_W'(diff[INDEX_W-1:0]);
    key.meta.cause = key_cause;
    key.meta.hdr = in_desc.hdr;
  end

  // KEY FIFO

  key_t key_head;
  logic key_empty;
  logic key_pop;

  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checkers: admission keeps every FIFO of the pipe within its depth.
  logic key_full;
  logic [KEY_LEVEL_W-1:0] key_level;
  logic meta_full;
  logic meta_empty;
  logic [META_LEVEL_W-1:0] meta_level;
  logic result_full;
  logic [RESULT_LEVEL_W-1:0] result_level;
  // verilator lint_on UNUSEDSIGNAL

  cal_fifo #(
      .DEPTH(KEY_FIFO_DEPTH),
      .WIDTH(KEY_W)
  ) u_key_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (in_valid),
      .push_data(key),
      .full     (key_full),
      .pop      (key_pop),
      .pop_data (key_head),
      .empty    (key_empty),
      .level    (key_level),
      .wr_ptr   (),
      .rd_ptr   ()
  );

  assign lookup.req_valid = !key_empty;
  assign lookup.req = key_head.req;
  assign key_pop = lookup.req_valid && lookup.req_ready;

  // PROGRESS
  // The pipe's keys carry every number of its parity in order, so rd_next counts the pops.
  always_ff @(posedge clk) begin
    if (rst) begin
      key_release <= 1'b0;
    end else begin
      key_release <= key_pop;
    end
  end

  cal_read_progress #(
      .PIPE(PIPE)
  ) u_progress (
      .clk    (clk),
      .rst    (rst),
      .advance(key_pop),
      .rd_next(rd_next)
  );

  // META FIFO

  key_meta_t meta_head;

  cal_fifo #(
      .DEPTH(META_FIFO_DEPTH),
      .WIDTH(META_W)
  ) u_meta_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (key_pop),
      .push_data(key_head.meta),
      .full     (meta_full),
      .pop      (lookup.rsp_valid),
      .pop_data (meta_head),
      .empty    (meta_empty),
      .level    (meta_level),
      .wr_ptr   (),
      .rd_ptr   ()
  );

  // RESULT FORMATION
  logic pop_payload;
  cal_result_t result;

  assign pop_payload = (lookup.rsp.slot.op == OP_POP) && meta_head.hdr.bos &&
      (meta_head.hdr.ip_ver != IP_VERSION_4) && (meta_head.hdr.ip_ver != IP_VERSION_6);

  always_comb begin
    result.seq = lookup.rsp.seq;
    result.slot_num = lookup.rsp.slot_num;
    result.slot = lookup.rsp.slot;
    result.hdr = meta_head.hdr;
    if (!lookup.rsp.read) begin
      result.cause = meta_head.cause;
    end else if (!lookup.rsp.hit) begin
      result.cause = CAUSE_ILM_MISS;
    end else if (pop_payload) begin
      result.cause = CAUSE_POP_PAYLOAD;
    end else begin
      result.cause = CAUSE_NONE;
    end
  end

  // RESULT FIFO

  cal_result_t result_head;
  logic result_empty;

  cal_fifo_ram #(
      .DEPTH(RESULT_FIFO_DEPTH),
      .WIDTH(RESULT_W)
  ) u_result_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (lookup.rsp_valid),
      .push_data(result),
      .full     (result_full),
      .pop      (res_pop),
      .pop_data (result_head),
      .empty    (result_empty),
      .level    (result_level)
  );

  assign res_valid = !result_empty;
  assign res = result_head;

endmodule
