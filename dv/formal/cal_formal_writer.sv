// Harness model of the update engine that writes whatever the prover chooses.
module cal_formal_writer
  import cal_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = 16,
    parameter bit          CLEAR       = 1'b0  // sweep every control word to zero after reset
) (
    input logic                           clk,
    input logic                           rst,
    input logic                           write,
    input cal_ilm_wr_t                    word,
    input logic                           sweep,
    input logic                           tag,
    input logic             [LABEL_W-1:0] base,
          cal_ilm_wr_if.eng               wr0,
          cal_ilm_wr_if.eng               wr1,
          cal_epoch_if.eng                epoch
);

  localparam int unsigned WORDS = ILM_ENTRIES / CTRL_PER_WORD;
  localparam int unsigned WORD_W = $clog2(WORDS + 1);
  localparam int unsigned NIBBLE_W = $clog2(CTRL_PER_WORD);

  // CLEAR SWEEP
  logic [WORD_W-1:0] cleared;  // control words written since reset
  logic clearing;
  cal_ilm_wr_t clear_word;

  always_ff @(posedge clk) begin
    if (rst) begin
      cleared <= '0;
    end else if (clearing && wr0.ready && wr1.ready) begin
      cleared <= cleared + 1'b1;
    end
  end

  assign clearing = CLEAR && (cleared != WORD_W'(WORDS));

  // Lookups keep missing until the last clear write has landed
  logic landed;

  always_ff @(posedge clk) begin
    if (rst) begin
      landed <= !CLEAR;
    end else if (!clearing && wr0.idle && wr1.idle) begin
      landed <= 1'b1;
    end
  end

  always_comb begin
    clear_word         = '0;
    clear_word.ctrl_we = 1'b1;
    clear_word.index   = ILM_IDX_W'(cleared) << NIBBLE_W;
  end

  // WRITES
  // A write goes to both replicas in one cycle, and only when both can take it.
  logic both_ready;
  logic valid;

  assign both_ready = wr0.ready && wr1.ready;
  assign valid      = (write || clearing) && both_ready && !rst;
  assign wr0.valid  = valid;
  assign wr1.valid  = valid;
  assign wr0.wr     = clearing ? clear_word : word;
  assign wr1.wr     = clearing ? clear_word : word;
  assign wr0.sweep  = !landed || sweep;
  assign wr1.sweep  = !landed || sweep;

  // EPOCH
  assign epoch.tag  = tag;
  assign epoch.base = base;

endmodule
