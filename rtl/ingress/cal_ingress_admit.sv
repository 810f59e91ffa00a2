// Admission credits: data buffer room, frames in flight and key FIFO places per pipe.
module cal_ingress_admit
  import cal_pkg::*;
  import cal_ingress_pkg::*;
(
    input logic clk,
    input logic rst,

    // DATA BUFFER
    input logic [DBUF_LEVEL_W-1:0] dbuf_free,
    input logic                    write_now,  // beat presented this cycle

    // CREDITS RETURNED
    input logic [       PIPES-1:0] key_release,
    input logic [PIPE_COUNT_W-1:0] frame_release,

    // DECISIONS OF THE CURRENT BEAT
    input  logic [ADMIT_W-1:0] admit_count,
    output logic               admit_first_ok,
    output logic               admit_second_ok,
    output logic               room_ge1,
    output logic               room_ge2
);

  logic [DBUF_LEVEL_W-1:0] free_q;
  logic                    write_prev_q;
  logic [ IN_FLIGHT_W-1:0] in_flight_q;
  logic [   KEY_CNT_W-1:0] keys_q                                       [PIPES];
  logic                    parity_q;  // pipe of the next admitted frame

  // ROOM ESTIMATE
  // The registered free count misses the beat written last cycle and the one presented now.
  logic [  DBUF_LEVEL_W:0] unseen;

  assign unseen   = (DBUF_LEVEL_W + 1)'(write_now) + (DBUF_LEVEL_W + 1)'(write_prev_q);
  assign room_ge1 = (DBUF_LEVEL_W + 1)'(free_q) >= unseen + (DBUF_LEVEL_W + 1)'(DBUF_RESERVE);
  assign room_ge2 = (DBUF_LEVEL_W + 1)'(free_q) >= unseen + (DBUF_LEVEL_W + 1)'(DBUF_RESERVE + 1);

  // ADMISSION CHECKS
  logic first_in_flight_ok;
  logic second_in_flight_ok;
  logic first_key_ok;
  logic second_key_ok;

  assign first_in_flight_ok  = in_flight_q < IN_FLIGHT_W'(MAX_IN_FLIGHT);
  assign second_in_flight_ok = in_flight_q < IN_FLIGHT_W'(MAX_IN_FLIGHT - 1);
  assign first_key_ok        = keys_q[parity_q] < KEY_CNT_W'(KEY_FIFO_DEPTH);
  assign second_key_ok       = keys_q[!parity_q] < KEY_CNT_W'(KEY_FIFO_DEPTH);

  assign admit_first_ok      = room_ge2 && first_in_flight_ok && first_key_ok;
  assign admit_second_ok     = admit_first_ok && second_in_flight_ok && second_key_ok;

  // COUNTERS
  logic [PIPES-1:0] admit_pipe;

  always_comb begin
    admit_pipe = '0;
    admit_pipe[parity_q] = admit_count != '0;
    admit_pipe[!parity_q] = admit_count == ADMIT_W'(2);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      free_q       <= '0;
      write_prev_q <= 1'b0;
      in_flight_q  <= '0;
      keys_q[0]    <= '0;
      keys_q[1]    <= '0;
      parity_q     <= 1'b0;
    end else begin
      free_q       <= dbuf_free;
      write_prev_q <= write_now;
      in_flight_q  <= in_flight_q + IN_FLIGHT_W'(admit_count) - IN_FLIGHT_W'(frame_release);
      for (int p = 0; p < PIPES; p++) begin
        keys_q[p] <= keys_q[p] + KEY_CNT_W'(admit_pipe[p]) - KEY_CNT_W'(key_release[p]);
      end
      parity_q <= parity_q ^ admit_count[0];
    end
  end

endmodule
