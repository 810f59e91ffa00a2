// Resolver command decode: opcodes, stage checks and the range checks of plain writes.
module cal_nhr_update_decode
  import cal_nhr_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 16384,
    parameter int unsigned BUCKETS = 16384,
    parameter int unsigned PATHS = 4096,
    localparam int unsigned INDEX_W = $clog2(NH_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // SEQUENCER
    input  nhr_cmd_t                        current,
    input  logic                            decode,
    output logic                            is_nop,
    output logic                            is_stage,
    output logic                            is_commit,
    output logic                            is_abort,
    output logic                            is_local,
    output logic      [NHR_ERR_FLAGS_W-1:0] stage_errors,
    output logic      [        INDEX_W-1:0] stage_index,
    output nhr_slot_t                       stage_slot,

    // PLAIN WRITES
    output logic write_refused
);

  localparam int unsigned SPAN_W = BUCKET_IDX_W + 1;
  localparam logic [SPAN_W-1:0] NH_LIMIT = SPAN_W'(NH_ENTRIES);
  localparam logic [SPAN_W-1:0] BUCKET_LIMIT = SPAN_W'(BUCKETS);
  localparam logic [SPAN_W-1:0] PATH_LIMIT = SPAN_W'(PATHS);

  // verilator lint_off UNUSEDSIGNAL
  // Each view reads only its own fields, and reserved bits are ignored
  nhr_cmd_stage_t stage;
  nhr_cmd_bucket_t bucket;
  nhr_cmd_path_t path;
  // verilator lint_on UNUSEDSIGNAL

  logic range_bad;
  logic slot_bad;
  logic bucket_bad;
  logic path_bad;
  logic [SPAN_W-1:0] group_end;
  logic [BUCKET_IDX_W-1:0] group_mask;
  logic [SPAN_W-1:0] bucket_last;

  assign stage = current;
  assign bucket = current;
  assign path = current;

  // OPCODES
  assign is_nop = (stage.opcode == NCMD_NOP);
  assign is_stage = (stage.opcode == NCMD_STAGE);
  assign is_commit = (stage.opcode == NCMD_COMMIT);
  assign is_abort = (stage.opcode == NCMD_ABORT);
  assign is_local  = (stage.opcode == NCMD_BUCKET) || (stage.opcode == NCMD_PATH) ||
      (stage.opcode == NCMD_DOWN) || (stage.opcode == NCMD_UP);

  // STAGE CHECKS
  // A group of 2^k buckets must start on a multiple of 2^k and end inside the table.
  assign group_end = {1'b0, stage.index} + (SPAN_W'(1) << stage.k);
  assign group_mask = (BUCKET_IDX_W'(1) << stage.k) - 1'b1;

  always_comb begin
    unique case (stage.kind)
      SLOT_DROP: begin
        slot_bad = 1'b0;
      end
      SLOT_PATH: begin
        slot_bad = ({1'b0, stage.index} >= PATH_LIMIT);
      end
      SLOT_GROUP: begin
        slot_bad = (stage.k > K_W'(K_MAX)) || ((stage.index & group_mask) != '0) ||
            (group_end > BUCKET_LIMIT);
      end
      default: begin
        slot_bad = 1'b1;
      end
    endcase
  end

  assign range_bad   = ({1'b0, stage.nh} >= NH_LIMIT);

  // PLAIN WRITE CHECKS
  assign bucket_last = {1'b0, bucket.first} + SPAN_W'(bucket.count);

  always_comb begin
    bucket_bad = (bucket_last >= BUCKET_LIMIT);
    for (int e = 0; e < 4; e++) begin
      if (e <= int'(bucket.count) && bucket.valid[e] && {1'b0, bucket.path[e]} >= PATH_LIMIT) begin
        bucket_bad = 1'b1;
      end
    end
  end

  assign path_bad = ({1'b0, path.index} >= PATH_LIMIT);

  // REGISTERED VERDICTS
  logic stage_range;
  logic stage_slot_bad;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_range    <= 1'b0;
      stage_slot_bad <= 1'b0;
      write_refused  <= 1'b0;
    end else if (decode) begin
      stage_range    <= range_bad;
      stage_slot_bad <= slot_bad;
      write_refused  <= (stage.opcode == NCMD_BUCKET) ? bucket_bad : path_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (decode) begin
      stage_index <= stage.nh[INDEX_W-1:0];
    end
  end

  // Range first, then the slot
  always_comb begin
    stage_errors = '0;
    stage_errors[NERR_STAGE_RANGE] = stage_range;
    stage_errors[NERR_STAGE_SLOT] = !stage_range && stage_slot_bad;
  end

  assign stage_slot.kind  = stage.kind;
  assign stage_slot.index = stage.index;
  assign stage_slot.k     = stage.k;

endmodule
