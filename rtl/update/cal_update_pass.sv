// Retire and abort pass over one transaction log.
module cal_update_pass
  import cal_pkg::*;
#(
    localparam int unsigned ENTRY_W = $clog2(TXN_MAX_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // START
    input logic                   start,
    input logic                   start_abort,
    input logic                   start_log,
    input logic [TXN_COUNT_W-1:0] start_count,

    // LOG READ
    output logic                 log_read,
    output logic                 log_sel,
    output logic [  ENTRY_W-1:0] log_entry,
    input  logic [ILM_IDX_W-1:0] log_index,

    // SHADOW OPERATIONS
    output logic                 op_valid,
    output logic                 op_abort,
    output logic [ILM_IDX_W-1:0] op_index,
    input  logic                 op_ready,
    input  logic                 op_done,

    input  logic wr_idle,
    output logic busy,
    output logic draining,
    output logic done
);

  typedef enum logic [2:0] {
    P_IDLE,
    P_FETCH,
    P_REQUEST,
    P_WAIT,
    P_DRAIN,
    P_DONE
  } pass_state_e;

  pass_state_e state;
  logic abort_pass;
  logic which_log;
  logic [TXN_COUNT_W-1:0] count;
  logic [TXN_COUNT_W-1:0] issued;
  logic more;

  assign more = (issued != count);

  // LOG READ
  // The next index is read as soon as the current one is taken, so it waits
  // in the log's read register while the shadow operation runs.
  always_comb begin
    log_read  = 1'b0;
    log_entry = issued[ENTRY_W-1:0];
    if (state == P_FETCH) begin
      log_read = 1'b1;
    end else if (state == P_REQUEST && op_ready && (issued + 1'b1 != count)) begin
      log_read  = 1'b1;
      log_entry = ENTRY_W'(issued + 1'b1);
    end
  end

  assign log_sel  = which_log;
  assign op_valid = (state == P_REQUEST);
  assign op_abort = abort_pass;
  assign op_index = log_index;

  // STATE
  always_ff @(posedge clk) begin
    if (rst) begin
      state      <= P_IDLE;
      abort_pass <= 1'b0;
      which_log  <= 1'b0;
      count      <= '0;
      issued     <= '0;
    end else begin
      unique case (state)
        P_IDLE: begin
          if (start) begin
            abort_pass <= start_abort;
            which_log  <= start_log;
            count      <= start_count;
            issued     <= '0;
            state      <= (start_count == '0) ? P_DRAIN : P_FETCH;
          end
        end
        P_FETCH: begin
          state <= P_REQUEST;
        end
        P_REQUEST: begin
          if (op_ready) begin
            issued <= issued + 1'b1;
            state  <= P_WAIT;
          end
        end
        P_WAIT: begin
          if (op_done) begin
            state <= more ? P_REQUEST : P_DRAIN;
          end
        end
        P_DRAIN: begin
          if (wr_idle) begin
            state <= P_DONE;
          end
        end
        default: begin
          state <= P_IDLE;
        end
      endcase
    end
  end

  assign busy = (state != P_IDLE);
  // The end is reported a cycle after the queues drained, to keep the idle
  // inputs off the status registers.
  assign draining = (state == P_DRAIN) || (state == P_DONE);
  assign done = (state == P_DONE);

endmodule
