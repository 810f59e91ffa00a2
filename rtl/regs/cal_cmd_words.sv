// Command words CMD0 to CMD3, the push with its refusal rule, and the sticky error flags.
module cal_cmd_words #(
    parameter  int unsigned ERR_W         = 7,
    parameter  int unsigned PUSH_FULL_BIT = 0,
    localparam int unsigned DATA_W        = 32,
    localparam int unsigned WORDS         = 4
) (
    input logic clk,
    input logic rst,

    // DECODED REGISTER WRITE
    input  logic              write_exec,
    input  logic [ WORDS-1:0] write_word,   // CMD0 to CMD3 addressed
    input  logic              write_err,    // ERR_FLAGS addressed
    input  logic [DATA_W-1:0] strobe_mask,
    input  logic [DATA_W-1:0] write_bits,
    output logic              push_refuse,  // the CMD3 write answers SLVERR

    // READ VIEWS
    output logic [WORDS-1:0][DATA_W-1:0] words,
    output logic [ERR_W-1:0]             err_flags,

    // COMMAND FIFO
    input  logic                    full,
    input  logic [       ERR_W-1:0] err_set,
    output logic                    push,
    output logic                    refused,
    output logic [WORDS*DATA_W-1:0] command
);

  localparam int unsigned OPCODE_WORD = WORDS - 1;

  logic push_accept;
  logic push_q;
  logic refused_q;
  logic [ERR_W-1:0] err_flags_q;
  logic [WORDS-1:0][DATA_W-1:0] words_q;
  logic [WORDS-1:0][DATA_W-1:0] words_new;

  // PUSH DECISION
  // A push is refused while the FIFO is full and, after a refusal, until software clears the flag
  assign push_refuse = write_word[OPCODE_WORD] && (full || err_flags_q[PUSH_FULL_BIT]);
  assign push_accept = write_word[OPCODE_WORD] && !push_refuse;

  // WORDS
  // Only the strobed bytes change. The opcode word changes only with an accepted push.
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      words_new[w] = (words_q[w] & ~strobe_mask) | write_bits;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      words_q <= '0;
    end else if (write_exec) begin
      for (int w = 0; w < OPCODE_WORD; w++) begin
        if (write_word[w]) begin
          words_q[w] <= words_new[w];
        end
      end
      if (push_accept) begin
        words_q[OPCODE_WORD] <= words_new[OPCODE_WORD];
      end
    end
  end

  // PUSH
  always_ff @(posedge clk) begin
    if (rst) begin
      push_q    <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      push_q    <= write_exec && push_accept;
      refused_q <= write_exec && push_refuse;
    end
  end

  // ERROR FLAGS
  // A flag raised in the cycle software clears it stays set, so no error is lost.
  always_ff @(posedge clk) begin
    if (rst) begin
      err_flags_q <= '0;
    end else begin
      err_flags_q <= (err_flags_q & ~((write_exec && write_err) ? write_bits[ERR_W-1:0] : '0))
          | err_set
          | (ERR_W'(write_exec && push_refuse) << PUSH_FULL_BIT);
    end
  end

  assign words     = words_q;
  assign err_flags = err_flags_q;
  assign push      = push_q;
  assign refused   = refused_q;
  assign command   = words_q;

endmodule
