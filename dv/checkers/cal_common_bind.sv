// Checkers bound into every FIFO.
bind cal_fifo cal_fifo_chk #(
    .DEPTH(DEPTH),
    .FLOPS(1'b1)
) u_fifo_chk (
    .clk   (clk),
    .rst   (rst),
    .push  (push),
    .full  (full),
    .pop   (pop),
    .empty (empty),
    .level (level),
    .wr_ptr(wr_ptr),
    .rd_ptr(rd_ptr)
);

bind cal_fifo_ram cal_fifo_chk #(
    .DEPTH(DEPTH),
    .FLOPS(1'b0)
) u_fifo_chk (
    .clk   (clk),
    .rst   (rst),
    .push  (push),
    .full  (full),
    .pop   (pop),
    .empty (empty),
    .level (level),
    .wr_ptr(wr_ptr),
    .rd_ptr(rd_ptr)
);

bind cal_fifo_ram cal_fifo_ram_chk #(
    .DEPTH(DEPTH)
) u_fifo_ram_chk (
    .clk         (clk),
    .rst         (rst),
    .ram_write   (ram_write),
    .wr_ptr      (wr_ptr),
    .ram_read    (ram_read),
    .rd_ptr      (rd_ptr),
    .bypass      (bypass),
    .read_pending(read_pending),
    .out_count   (out_count)
);
