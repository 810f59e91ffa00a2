// Checkers bound into every FIFO and two-port RAM.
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

bind cal_rf_2p cal_rf_2p_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_rf_2p_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .wdata(wdata),
    .wmask(wmask),
    .re   (re),
    .raddr(raddr),
    .rdata(rdata)
);

bind cal_rf_2p_mapped cal_rf_2p_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_rf_2p_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .wdata(wdata),
    .wmask({WIDTH{1'b1}}),
    .re   (re),
    .raddr(raddr),
    .rdata(rdata)
);

bind cal_rf_2p_parity cal_rf_2p_parity_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_parity_chk (
    .clk       (clk),
    .we        (we),
    .waddr     (waddr),
    .wdata     (wdata),
    .re        (re),
    .raddr     (raddr),
    .rdata     (rdata),
    .held_data (held_data),
    .read_held (read_held),
    .hold_write(hold_write),
    .bank_en   (bank_en),
    .bank_we   (bank_we),
    .bank_addr (bank_addr),
    .bank_wdata(bank_wdata)
);
