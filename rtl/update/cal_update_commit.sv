// Committed tag and base, commit boundary and transaction status.
module cal_update_commit
  import cal_pkg::*;
(
    input logic clk,
    input logic rst,

    // TRANSACTION ENDS
    input logic                   flip,
    input logic                   flip_block,
    input logic [    LABEL_W-1:0] flip_base,
    input logic                   flip_log,
    input logic [TXN_COUNT_W-1:0] flip_count,
    input logic                   abort_end,

    // EPOCH
    output logic                          tag,
    output logic [LABEL_W-1:0]            epoch_base,
    input  logic [  SEQ_W-1:0]            seq_next,
    input  logic [  PIPES-1:0][SEQ_W-1:0] rd_next,

    // RETIRE PASS
    output logic                   retire_start,
    output logic                   retire_log,
    output logic [TXN_COUNT_W-1:0] retire_count,
    input  logic                   retire_done,
    output logic                   stage_open,    // boundary of the last commit has passed
    output logic                   retired,       // no commit waits for its retire pass

    // STATUS
    output logic           [TXN_ID_W-1:0] open_id,
    output logic           [TXN_ID_W-1:0] last_id,
    output logic           [   SEQ_W-1:0] last_boundary,
    output cal_txn_state_e                last_state,
    output logic           [ LABEL_W-1:0] base
);

  typedef enum logic [1:0] {
    C_IDLE,
    C_LATCH,
    C_WAIT,
    C_RETIRE
  } commit_state_e;

  commit_state_e state;
  logic [SEQ_W-1:0] boundary;
  logic [PIPES-1:0] pipe_passed;
  logic passed;
  logic [SEQ_W-1:0] distance[PIPES];

  // BOUNDARY PASSED
  // The comparison is registered and only armed in C_WAIT, so the first
  // result is taken one cycle after the boundary is latched.
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      distance[p] = rd_next[p] - boundary;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pipe_passed <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        pipe_passed[p] <= (state == C_WAIT) && !distance[p][SEQ_W-1];
      end
    end
  end

  assign passed = (state == C_WAIT) && (pipe_passed == '1);

  // STATE
  always_ff @(posedge clk) begin
    if (rst) begin
      state         <= C_IDLE;
      tag           <= 1'b0;
      epoch_base    <= '0;
      base          <= '0;
      boundary      <= '0;
      retire_log    <= 1'b0;
      retire_count  <= '0;
      open_id       <= '0;
      last_id       <= '0;
      last_boundary <= '0;
      last_state    <= TXN_NONE;
    end else begin
      unique case (state)
        C_IDLE: begin
          if (flip) begin
            tag          <= !tag;
            retire_log   <= flip_log;
            retire_count <= flip_count;
            open_id      <= open_id + 1'b1;
            last_id      <= open_id;
            last_state   <= TXN_COMMITTED;
            state        <= C_LATCH;
            if (flip_block) begin
              epoch_base <= flip_base;
            end
          end else if (abort_end) begin
            open_id    <= open_id + 1'b1;
            last_id    <= open_id;
            last_state <= TXN_ABORTED;
          end
        end
        C_LATCH: begin
          boundary      <= seq_next;
          last_boundary <= seq_next;
          state         <= C_WAIT;
        end
        C_WAIT: begin
          if (passed) begin
            base  <= epoch_base;
            state <= C_RETIRE;
          end
        end
        C_RETIRE: begin
          if (retire_done) begin
            last_state <= TXN_RETIRED;
            state      <= C_IDLE;
          end
        end
      endcase
    end
  end

  assign retire_start = passed;
  assign stage_open = (state == C_IDLE) || (state == C_RETIRE);
  assign retired = (state == C_IDLE);

endmodule
