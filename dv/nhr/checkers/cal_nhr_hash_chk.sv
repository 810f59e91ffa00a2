// Assertions on the flow hash lanes, its fixed latency and the keys it builds.
module cal_nhr_hash_chk
  import cal_nhr_pkg::*;
(
    input logic clk,
    input logic rst,

    // WINDOWS IN
    input logic        [1:0] window_valid,
    input nhr_window_t [1:0] window,

    // REQUESTS OUT
    input logic     [1:0] req_valid,
    input nhr_req_t [1:0] req,

    // KEYS, valid in the third stage
    input logic     [1:0] key_valid,
    input nhr_key_t [1:0] key
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned LANES = 2;
  localparam int unsigned LABEL_W = 20;
  localparam int unsigned LANES_W = HASH_LABELS * LABEL_W;

  // REQUEST EXPECTED FROM EACH WINDOW
  typedef struct packed {
    logic [cal_pkg::SEQ_W-1:0] seq;
    logic                      epoch;
    logic [cal_pkg::NH_W-1:0]  nh;
  } copied_t;

  logic    [LATENCY-1:0][LANES-1:0] expect_valid_q;
  copied_t [LATENCY-1:0][LANES-1:0] expect_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[LATENCY-2:0], window_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_q[0] <= {
      copied_t'({window[1].seq, window[1].epoch, window[1].nh}),
      copied_t'({window[0].seq, window[0].epoch, window[0].nh})
    };
    for (int s = 1; s < LATENCY; s++) begin
      expect_q[s] <= expect_q[s-1];
    end
  end

  // WINDOW CONTRACT
  window_lane_order :
  assert property (@(posedge clk) disable iff (rst) window_valid[1] |-> window_valid[0])
  else $error("window.valid[1] without window.valid[0]");

  window_pair_consecutive :
  assert property (@(posedge clk) disable iff (rst)
      window_valid[1] |-> window[1].seq == window[0].seq + 1'b1)
  else $error("window pair %0h, %0h not consecutive", window[0].seq, window[1].seq);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    window_length :
    assert property (@(posedge clk) disable iff (rst)
        window_valid[l] |-> window[l].len <= NHR_WINDOW_LEN_W'(NHR_WINDOW_BYTES))
    else $error("window lane %0d holds %0d bytes", l, window[l].len);

    // FIXED LATENCY AND COPIED FIELDS
    request_on_time :
    assert property (@(posedge clk) disable iff (rst) req_valid[l] == expect_valid_q[LATENCY-1][l])
    else $error("lane %0d request valid differs from its window four cycles before", l);

    request_copied :
    assert property (@(posedge clk) disable iff (rst)
        req_valid[l] |-> req[l].seq == expect_q[LATENCY-1][l].seq &&
                         req[l].epoch == expect_q[LATENCY-1][l].epoch &&
                         req[l].nh == expect_q[LATENCY-1][l].nh)
    else $error("lane %0d request %0h does not carry its window's fields", l, $sampled(req[l].seq));

    request_known :
    assert property (@(posedge clk) disable iff (rst) req_valid[l] |-> !$isunknown(req[l]))
    else $error("lane %0d request has unknown bits", l);

    // KEY SHAPE BY KIND
    key_kind_defined :
    assert property (@(posedge clk) disable iff (rst)
        key_valid[l] |-> key[l].kind inside {KIND_NONE, KIND_IPV4, KIND_IPV6, KIND_MAC, KIND_ENTROPY})
    else $error("lane %0d key kind %0d undefined", l, key[l].kind);

    key_zero_tail :
    assert property (@(posedge clk) disable iff (rst) key_valid[l] |-> key[l].zero == '0)
    else $error("lane %0d key bits 31:0 not zero", l);

    key_entropy_alone :
    assert property (@(posedge clk) disable iff (rst)
        key_valid[l] && key[l].kind == KIND_ENTROPY |->
        key[l][KEY_W-LABEL_W-1:$bits(
        nhr_key_kind_e
    )+32] == '0)
    else $error("lane %0d entropy key holds more than the entropy label", l);

    key_labels_only :
    assert property (@(posedge clk) disable iff (rst)
        key_valid[l] && key[l].kind == KIND_NONE |->
        key[l][KEY_W-LANES_W-1:$bits(
        nhr_key_kind_e
    )+32] == '0)
    else $error("lane %0d key of kind NONE holds payload fields", l);

    key_mac_alone :
    assert property (@(posedge clk) disable iff (rst)
        key_valid[l] && key[l].kind == KIND_MAC |->
        key[l].label == '0 && key[l].src[127:48] == '0 && key[l].dst[127:48] == '0 &&
        key[l].flow == '0 && key[l].proto == '0 && key[l].src_port == '0 &&
        key[l].dst_port == '0)
    else $error("lane %0d MAC key holds other fields", l);

    key_ipv4_shape :
    assert property (@(posedge clk) disable iff (rst)
        key_valid[l] && key[l].kind == KIND_IPV4 |->
        key[l].src[127:32] == '0 && key[l].dst[127:32] == '0 && key[l].flow == '0)
    else $error("lane %0d IPv4 key holds IPv6 fields", l);

    key_kinds_cover :
    cover property (@(posedge clk) disable iff (rst) key_valid[l] && key[l].kind == KIND_ENTROPY);
  end

  request_pair_cover :
  cover property (@(posedge clk) disable iff (rst) req_valid == 2'b11);

endmodule
