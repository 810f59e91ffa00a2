// One lane of the flow hash, with the request fields carried beside the parse and the CRC.
module cal_nhr_hash_lane
  import cal_nhr_pkg::*;
(
    input logic clk,
    input logic rst,

    // CONFIGURATION
    input logic [             15:0]       etype_mpls,
    input logic [              1:0][15:0] tag_type,
    input logic [HASH_FIELDS_W-1:0]       hash_fields,
    input logic [       HASH_W-1:0]       hash_seed,

    // WINDOW IN
    input logic                             window_valid,
    input logic [  cal_pkg::SEQ_W-1:0]      window_seq,
    input logic                             window_epoch,
    input logic [   cal_pkg::NH_W-1:0]      window_nh,
    input logic [NHR_WINDOW_LEN_W-1:0]      window_len,
    input logic [NHR_WINDOW_BYTES-1:0][7:0] window_bytes,

    // REQUEST OUT, four cycles later
    output logic     req_valid,
    output nhr_req_t req
);

  localparam int unsigned LATENCY = 4;

  typedef struct packed {
    logic [cal_pkg::SEQ_W-1:0] seq;
    logic                      epoch;
    logic [cal_pkg::NH_W-1:0]  nh;
  } fields_t;

  // PARSE AND CRC
  nhr_key_t              key;
  logic     [HASH_W-1:0] hash;

  cal_nhr_hash_parse u_parse (
      .clk        (clk),
      .etype_mpls (etype_mpls),
      .tag_type   (tag_type),
      .hash_fields(hash_fields),
      .len        (window_len),
      .bytes      (window_bytes),
      .key        (key)
  );

  cal_nhr_hash_crc u_crc (
      .clk (clk),
      .seed(hash_seed),
      .key (key),
      .hash(hash)
  );

  // REQUEST FIELDS
  logic    [LATENCY-1:0] valid_q;
  fields_t [LATENCY-1:0] fields_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], window_valid};
    end
  end

  always_ff @(posedge clk) begin
    fields_q <= {fields_q[LATENCY-2:0], fields_t'({window_seq, window_epoch, window_nh})};
  end

  assign req_valid = valid_q[LATENCY-1];

  always_comb begin
    req.seq   = fields_q[LATENCY-1].seq;
    req.epoch = fields_q[LATENCY-1].epoch;
    req.nh    = fields_q[LATENCY-1].nh;
    req.hash  = hash;
  end

endmodule
