// Clear sweep of the resolver's tables and the merge of all writes into both replicas.
module cal_nhr_update_port
  import cal_pkg::*;
  import cal_nhr_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 16384,
    parameter int unsigned BUCKETS = 16384,
    parameter int unsigned PATHS = 4096
) (
    input logic clk,
    input logic rst,

    // CONTROL WORDS AND SLOTS
    input logic                           nh_valid,
    input logic           [ILM_IDX_W-1:0] nh_index,
    input logic                           nh_ctrl_we,
    input cal_ctrl_word_t                 nh_ctrl,
    input logic                           nh_slot_we,
    input logic                           nh_slot_num,
    input nhr_slot_t                      nh_slot,

    // PLAIN WRITES
    input  logic    plain_valid,
    input  nhr_wr_t plain_data,
    output logic    plain_ready,

    // REPLICAS
    input  logic    wr_ready,  // both queues have room
    input  logic    wr_idle,   // both queues empty and landed
    output logic    wr_valid,
    output nhr_wr_t wr_data,
    output logic    sweeping
);

  localparam int unsigned CTRL_WORDS = NH_ENTRIES / CTRL_PER_WORD;
  localparam int unsigned TABLE_WORDS = (BUCKETS > PATHS) ? BUCKETS : PATHS;
  localparam int unsigned SWEEP_WORDS = (TABLE_WORDS > CTRL_WORDS) ? TABLE_WORDS : CTRL_WORDS;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_WORDS);
  localparam logic [SWEEP_W-1:0] LAST_WORD = SWEEP_W'(SWEEP_WORDS - 1);
  localparam logic [SWEEP_W:0] BUCKET_WORDS = (SWEEP_W + 1)'(BUCKETS);
  localparam logic [SWEEP_W:0] PATH_WORDS = (SWEEP_W + 1)'(PATHS);

  logic sweep_run;
  logic sweep_drain;
  logic [SWEEP_W-1:0] sweep_word;

  // SWEEP
  // The read-modify-write clears the control words and the shadow in the same
  // cycles, from the same reset and on the same ready, so its word is this one.
  always_ff @(posedge clk) begin
    if (rst) begin
      sweep_run   <= 1'b1;
      sweep_drain <= 1'b0;
      sweep_word  <= '0;
    end else begin
      if (sweep_run && wr_ready) begin
        sweep_word <= sweep_word + 1'b1;
        if (sweep_word == LAST_WORD) begin
          sweep_run   <= 1'b0;
          sweep_drain <= 1'b1;
        end
      end
      if (sweep_drain && wr_idle) begin
        sweep_drain <= 1'b0;
      end
    end
  end

  assign sweeping = sweep_run || sweep_drain;

  // MERGE
  assign plain_ready = wr_ready && !nh_valid && !sweep_run;
  assign wr_valid = sweep_run ? wr_ready : (nh_valid || plain_valid);

  always_comb begin
    wr_data = plain_data;
    if (nh_valid || sweep_run) begin
      wr_data = '0;
    end
    if (nh_valid) begin
      wr_data.ctrl_we  = nh_ctrl_we;
      wr_data.slot_we  = nh_slot_we;
      wr_data.nh_index = nh_index;
      wr_data.ctrl     = nh_ctrl;
      wr_data.slot_num = nh_slot_num;
      wr_data.slot     = nh_slot;
    end
    if (sweep_run) begin
      wr_data.bucket_we    = ({1'b0, sweep_word} < BUCKET_WORDS);
      wr_data.bucket_index = BUCKET_IDX_W'(sweep_word);
      wr_data.path_we      = ({1'b0, sweep_word} < PATH_WORDS);
      wr_data.path_index   = PATH_IDX_W'(sweep_word);
    end
  end

endmodule
