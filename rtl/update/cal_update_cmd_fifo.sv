// Command FIFO with a poison flag on each entry.
module cal_update_cmd_fifo
  import cal_pkg::*;
#(
    parameter int unsigned DEPTH = CMD_FIFO_DEPTH,
    parameter type CMD_T = cal_cmd_t
) (
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   push,
    input  CMD_T                   push_cmd,
    input  logic                   refused,
    output logic                   full,
    output logic [CMD_LEVEL_W-1:0] level,
    output logic                   head_valid,
    output CMD_T                   head_cmd,
    output logic                   head_poison,
    input  logic                   pop,
    output logic                   poison_open
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [  DEPTH-1:0] poison;  // poison the transaction open after this command
  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [  PTR_W-1:0] tail_ptr;
  logic [LEVEL_W-1:0] count;
  logic               empty;
  logic               do_push;
  logic               do_pop;
  logic               tail_left;

  // COMMANDS
  cal_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(CMD_T))
  ) u_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (push),
      .push_data(push_cmd),
      .full     (full),
      .pop      (pop),
      .pop_data (head_cmd),
      .empty    (empty),
      .level    (count),
      .wr_ptr   (write_ptr),
      .rd_ptr   (read_ptr)
  );

  assign level = CMD_LEVEL_W'(count);
  assign head_valid = !empty;
  assign do_push = push && !full;
  assign do_pop = pop && head_valid;
  assign tail_ptr = (write_ptr == '0) ? LAST : write_ptr - 1'b1;

  // A refused push marks the newest command. When that command leaves in this
  // very cycle, or none is queued, the open transaction is poisoned directly.
  assign tail_left = (count == '0) || (count == LEVEL_W'(1) && do_pop);
  assign poison_open = refused && tail_left;

  // POISON FLAGS
  always_ff @(posedge clk) begin
    if (rst) begin
      poison <= '0;
    end else begin
      if (refused && !tail_left) begin
        poison[tail_ptr] <= 1'b1;
      end
      if (do_push) begin
        poison[write_ptr] <= 1'b0;
      end
    end
  end

  assign head_poison = poison[read_ptr];

endmodule
