// Bucket and path writes and the protection commands, in command order.
module cal_nhr_update_plain
  import cal_nhr_pkg::*;
(
    input logic clk,
    input logic rst,

    // SEQUENCER
    input  nhr_cmd_t                       current,
    input  logic                           local_valid,
    input  logic                           write_refused,
    input  logic                           hold,           // no new write command may start
    output logic                           local_done,
    output logic     [NHR_ERR_FLAGS_W-1:0] local_errors,
    output logic                           local_wrote,    // the finished command wrote the tables

    // REPLICA WRITES
    output logic    wr_valid,
    output nhr_wr_t wr_data,
    input  logic    wr_ready,  // both queues have room and the port is free
    input  logic    wr_idle,   // every earlier write has landed in both replicas

    // PROTECTION
    output logic               prot_valid,
    output logic               prot_up,
    output logic [GROUP_W-1:0] prot_group,
    input  logic               prot_refused
);

  // verilator lint_off UNUSEDSIGNAL
  // Each view reads only its own fields, and reserved bits are ignored
  nhr_cmd_bucket_t bucket;
  nhr_cmd_path_t path;
  nhr_cmd_group_t group;
  // verilator lint_on UNUSEDSIGNAL

  logic is_bucket;
  logic is_path;
  logic [1:0] entry;  // next bucket of a BUCKET command
  logic last_entry;
  logic go;

  assign bucket = current;
  assign path = current;
  assign group = current;
  assign is_bucket = (bucket.opcode == NCMD_BUCKET);
  assign is_path = (path.opcode == NCMD_PATH);
  assign last_entry = is_path || (entry == bucket.count);

  // A BUCKET that has started finishes even when the hold rises.
  assign go = wr_ready && (entry != '0 || !hold);

  // WRITE DATA
  always_comb begin
    wr_data = '0;
    if (is_bucket) begin
      wr_data.bucket_we    = 1'b1;
      wr_data.bucket_index = bucket.first + BUCKET_IDX_W'(entry);
      wr_data.bucket.valid = bucket.valid[entry];
      wr_data.bucket.path  = bucket.path[entry];
    end else begin
      wr_data.path_we            = 1'b1;
      wr_data.path_index         = path.index;
      wr_data.path.primary.valid = path.primary.valid;
      wr_data.path.primary.group = path.primary_group;
      wr_data.path.primary.adj   = path.primary.adj;
      wr_data.path.primary.dest  = path.primary.dest;
      wr_data.path.backup.valid  = path.backup.valid;
      wr_data.path.backup.group  = path.backup_group;
      wr_data.path.backup.adj    = path.backup.adj;
      wr_data.path.backup.dest   = path.backup.dest;
    end
  end

  // DECISIONS
  // DOWN and UP wait until every earlier write has landed, so that they take
  // effect in command order with the table writes.
  always_comb begin
    wr_valid     = 1'b0;
    local_done   = 1'b0;
    local_errors = '0;
    local_wrote  = 1'b0;
    prot_valid   = 1'b0;
    if (local_valid) begin
      if (is_bucket || is_path) begin
        if (write_refused) begin
          local_done = 1'b1;
          local_errors[NERR_WRITE_RANGE] = 1'b1;
        end else if (go) begin
          wr_valid    = 1'b1;
          local_done  = last_entry;
          local_wrote = last_entry;
        end
      end else if (wr_idle) begin
        prot_valid = 1'b1;
        local_done = 1'b1;
        local_errors[NERR_UP_REFUSED] = prot_up && prot_refused;
      end
    end
  end

  assign prot_up    = (group.opcode == NCMD_UP);
  assign prot_group = group.group;

  // BUCKET PROGRESS
  always_ff @(posedge clk) begin
    if (rst) begin
      entry <= '0;
    end else if (wr_valid && is_bucket) begin
      entry <= last_entry ? '0 : entry + 1'b1;
    end
  end

endmodule
