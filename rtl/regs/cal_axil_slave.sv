// AXI4-Lite slave front shared by the register blocks: one write and one read at a time.
module cal_axil_slave
  import cal_pkg::*;
  import cal_regs_pkg::*;
(
    input logic clk,
    input logic rst,
    cal_axil_if.slv axi,
    output logic write_exec,  // decode and apply the held write this cycle
    output logic [AXI_ADDR_W-1:0] write_addr,
    output logic [AXI_DATA_W-1:0] strobe_mask,
    output logic [AXI_DATA_W-1:0] write_bits,  // strobed bytes of the write data
    input logic write_slverr,
    output logic [AXI_ADDR_W-1:0] read_addr,  // held from the cycle after arready
    output logic read_capture,  // read_data is registered this cycle
    input logic [AXI_DATA_W-1:0] read_data,
    input logic read_slverr
);

  localparam int unsigned ADDR_W = AXI_ADDR_W;
  localparam int unsigned DATA_W = AXI_DATA_W;
  localparam int unsigned STRB_W = AXI_STRB_W;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_SELECT,
    RD_DATA,
    RD_RESPOND
  } read_state_e;

  // WRITE CHANNEL
  logic                         serving_q;  // ready allowed, clear from reset
  logic                         aw_held;
  logic                         w_held;
  logic        [    ADDR_W-1:2] aw_word_q;
  logic        [    DATA_W-1:0] w_data_q;
  logic        [    STRB_W-1:0] w_strb_q;
  logic                         bvalid_q;
  logic        [AXI_RESP_W-1:0] bresp_q;

  // READ CHANNEL
  read_state_e                  read_state;
  logic        [    ADDR_W-1:0] ar_addr_q;
  logic        [    DATA_W-1:0] rdata_q;
  logic        [AXI_RESP_W-1:0] rresp_q;

  // READY AFTER RESET
  // The ready outputs come from flops, so that no path runs from rst straight to a port. They are
  // low from the first clock edge with rst high until one cycle after rst falls.
  always_ff @(posedge clk) begin
    if (rst) begin
      serving_q <= 1'b0;
    end else begin
      serving_q <= 1'b1;
    end
  end

  // WRITE ADDRESS AND DATA HOLD
  assign axi.awready = serving_q && !aw_held;
  assign axi.wready  = serving_q && !w_held;
  assign write_exec  = aw_held && w_held && !bvalid_q;
  assign write_addr  = {aw_word_q, 2'b00};

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_held   <= 1'b0;
      w_held    <= 1'b0;
      aw_word_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
    end else begin
      if (axi.awvalid && axi.awready) begin
        aw_held   <= 1'b1;
        aw_word_q <= axi.awaddr[ADDR_W-1:2];
      end else if (write_exec) begin
        aw_held <= 1'b0;
      end
      if (axi.wvalid && axi.wready) begin
        w_held   <= 1'b1;
        w_data_q <= axi.wdata;
        w_strb_q <= axi.wstrb;
      end else if (write_exec) begin
        w_held <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      strobe_mask[b*8+:8] = {8{w_strb_q[b]}};
    end
  end

  assign write_bits = w_data_q & strobe_mask;

  // WRITE RESPONSE
  always_ff @(posedge clk) begin
    if (rst) begin
      bvalid_q <= 1'b0;
      bresp_q  <= AXI_RESP_OKAY;
    end else if (write_exec) begin
      bvalid_q <= 1'b1;
      bresp_q  <= write_slverr ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (axi.bready) begin
      bvalid_q <= 1'b0;
    end
  end

  assign axi.bvalid  = bvalid_q;
  assign axi.bresp   = bresp_q;

  // READ CHANNEL
  // Reads take a fixed three cycles so that a value selected from the held address, a counter for
  // example, has a cycle of its own before the data is registered.
  assign axi.arready = serving_q && (read_state == RD_IDLE);

  always_ff @(posedge clk) begin
    if (rst) begin
      read_state <= RD_IDLE;
      ar_addr_q  <= '0;
      rdata_q    <= '0;
      rresp_q    <= AXI_RESP_OKAY;
    end else begin
      case (read_state)
        RD_IDLE: begin
          if (axi.arvalid && axi.arready) begin
            ar_addr_q  <= axi.araddr;
            read_state <= RD_SELECT;
          end
        end
        RD_SELECT: begin
          read_state <= RD_DATA;
        end
        RD_DATA: begin
          rdata_q    <= read_data;
          rresp_q    <= read_slverr ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          read_state <= RD_RESPOND;
        end
        RD_RESPOND: begin
          if (axi.rready) begin
            read_state <= RD_IDLE;
          end
        end
        default: begin
          read_state <= RD_IDLE;
        end
      endcase
    end
  end

  assign read_capture = (read_state == RD_DATA);
  assign read_addr    = ar_addr_q;
  assign axi.rvalid   = (read_state == RD_RESPOND);
  assign axi.rdata    = rdata_q;
  assign axi.rresp    = rresp_q;

endmodule
