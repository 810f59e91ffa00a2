// CRC-32 of the hash key, split into the remainders of the key halves and their sum.
module cal_nhr_hash_crc
  import cal_nhr_pkg::*;
(
    input logic clk,

    input logic [HASH_W-1:0] seed,
    input logic [ KEY_W-1:0] key,

    // HASH, two cycles after the key
    output logic [HASH_W-1:0] hash
);

  localparam int unsigned HALF_W = KEY_W / 2;

  // Bit-serial register update, data bit HALF_W-1 first
  function automatic logic [HASH_W-1:0] crc_update(input logic [HASH_W-1:0] start,
                                                   input logic [HALF_W-1:0] data);
    logic [HASH_W-1:0] crc;
    logic              feedback;
    crc = start;
    for (int i = HALF_W - 1; i >= 0; i--) begin
      feedback = crc[HASH_W-1] ^ data[i];
      crc = (crc << 1) ^ (CRC32_POLY & {HASH_W{feedback}});
    end
    return crc;
  endfunction

  // CONSTANT TABLES
  // The update is linear, so each remainder bit is the parity of the inputs in its row. The rows
  // are built from the update of single bits, because the serial form synthesizes to a chain of
  // XORs hundreds deep, while a parity of the row's bits becomes a balanced tree.
  function automatic logic [HASH_W-1:0][HALF_W-1:0] data_rows();
    logic [HASH_W-1:0] column;
    data_rows = '0;
    for (int i = 0; i < HALF_W; i++) begin
      column = crc_update('0, HALF_W'(1) << i);
      for (int b = 0; b < HASH_W; b++) begin
        data_rows[b][i] = column[b];
      end
    end
  endfunction

  // Rows of the register moved across zero data, once or twice
  function automatic logic [HASH_W-1:0][HASH_W-1:0] advance_rows(input int unsigned halves);
    logic [HASH_W-1:0] column;
    advance_rows = '0;
    for (int j = 0; j < HASH_W; j++) begin
      column = HASH_W'(1) << j;
      for (int h = 0; h < halves; h++) begin
        column = crc_update(column, '0);
      end
      for (int b = 0; b < HASH_W; b++) begin
        advance_rows[b][j] = column[b];
      end
    end
  endfunction

  localparam logic [HASH_W-1:0][HALF_W-1:0] DATA_ROWS = data_rows();
  localparam logic [HASH_W-1:0][HASH_W-1:0] HALF_ROWS = advance_rows(1);
  localparam logic [HASH_W-1:0][HASH_W-1:0] SEED_ROWS = advance_rows(2);

  // STAGE 3: REMAINDERS
  // Both halves start from zero, and the seed crosses the whole key.
  logic [HASH_W-1:0] upper_q;
  logic [HASH_W-1:0] lower_q;
  logic [HASH_W-1:0] seed_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < HASH_W; b++) begin
      upper_q[b] <= ^(key[KEY_W-1:HALF_W] & DATA_ROWS[b]);
      lower_q[b] <= ^(key[HALF_W-1:0] & DATA_ROWS[b]);
      seed_q[b]  <= ^(seed & SEED_ROWS[b]);
    end
  end

  // STAGE 4: SUM
  // The upper remainder still has to cross the lower half of the key.
  always_ff @(posedge clk) begin
    for (int b = 0; b < HASH_W; b++) begin
      hash[b] <= lower_q[b] ^ seed_q[b] ^ (^(upper_q & HALF_ROWS[b]));
    end
  end

endmodule
