// Bound checker for the parity banks and holding register of the two-port RAM.
module cal_rf_2p_parity_chk #(
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned AW      = $clog2(DEPTH),
    localparam int unsigned BANK_AW = AW - 1
) (
    input logic                          clk,
    input logic                          we,
    input logic [                AW-1:0] waddr,
    input logic [             WIDTH-1:0] wdata,
    input logic                          re,
    input logic [                AW-1:0] raddr,
    input logic [             WIDTH-1:0] rdata,
    input logic [             WIDTH-1:0] held_data,
    input logic                          read_held,
    input logic                          hold_write,
    input logic [                   1:0] bank_en,
    input logic [                   1:0] bank_we,
    input logic [1:0][BANK_AW-1:0] bank_addr,
    input logic [1:0][  WIDTH-1:0] bank_wdata
);

  // A bank write of this word at this address. The bank ports come in as arguments, so that an
  // assertion passes their sampled values.
  function automatic logic lands(input logic [AW-1:0] addr, input logic [WIDTH-1:0] data,
                                 input logic [1:0] write, input logic [1:0][BANK_AW-1:0] where,
                                 input logic [1:0][WIDTH-1:0] what);
    for (int b = 0; b < 2; b++) begin
      if (write[b] && (addr[0] == b[0]) && (where[b] == addr[AW-1:1]) && (what[b] == data)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  no_write_lost :
  assert property (@(posedge clk) we && !lands(waddr, wdata, bank_we, bank_addr, bank_wdata) |=> lands($past(waddr), $past(wdata), bank_we, bank_addr, bank_wdata))
  else $error("write to %0d reached no bank in its cycle or the next", $past(waddr));

  held_write_drains :
  assert property (@(posedge clk) hold_write |=> lands($past(waddr), $past(wdata), bank_we, bank_addr, bank_wdata))
  else $error("held write to %0d did not drain in the next cycle", $past(waddr));

  held_bank_free :
  assert property (@(posedge clk) hold_write |=> !(re && !read_held && (raddr[0] == $past(waddr[0]))))
  else $error("read of bank %0d while its held write waits", $past(waddr[0]));

  bypass_returns_held :
  assert property (@(posedge clk) read_held |=> rdata == $past(held_data))
  else $error("bypassed read of %0d did not return the held word", $past(raddr));

  read_takes_bank :
  assert property (@(posedge clk) re && !read_held |-> bank_en[raddr[0]] && !bank_we[raddr[0]] &&
      bank_addr[raddr[0]] == raddr[AW-1:1])
  else $error("read of %0d did not reach its bank", raddr);

  controls_known :
  assert property (@(posedge clk) !$isunknown({we, re}))
  else $error("unknown RAM control");

endmodule
