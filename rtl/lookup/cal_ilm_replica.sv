// One ILM replica: control and slot columns, write queue and epoch slot selection.
module cal_ilm_replica
  import cal_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = 65536
) (
    input logic             clk,
    input logic             rst,
          cal_lookup_if.ram lookup,
          cal_ilm_wr_if.ram wr
);

  localparam int unsigned INDEX_W = $clog2(ILM_ENTRIES);
  localparam int unsigned CTRL_WORDS = ILM_ENTRIES / CTRL_PER_WORD;
  localparam int unsigned NIBBLE_W = $clog2(CTRL_PER_WORD);
  localparam int unsigned WR_W = $bits(cal_ilm_wr_t);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(WRITE_QUEUE_DEPTH + 1);
  localparam int unsigned SLOTS = 2;

  // Lookup fields that travel beside the RAM access
  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic                read;      // request was a lookup, not a token
    logic                ram_read;  // the RAM was read for it
    logic                epoch;
    logic [NIBBLE_W-1:0] nibble;
  } lookup_tag_t;

  // WRITE QUEUE
  cal_ilm_wr_t queue_head;
  logic queue_full;
  logic queue_empty;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic [QUEUE_LEVEL_W-1:0] queue_level;
  // verilator lint_on UNUSEDSIGNAL
  logic write_now;

  cal_fifo #(
      .DEPTH(WRITE_QUEUE_DEPTH),
      .WIDTH(WR_W)
  ) u_write_queue (
      .clk      (clk),
      .rst      (rst),
      .push     (wr.valid),
      .push_data(wr.wr),
      .full     (queue_full),
      .pop      (write_now),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .level    (queue_level),
      .wr_ptr   (),
      .rd_ptr   ()
  );

  assign wr.ready = !queue_full;

  // RESERVED WRITE SLOT AND ISSUE
  // Tokens and lookups during the sweep never touch the RAM, so they pass even in a write cycle.
  logic read_request;
  logic accept;
  logic ram_read;

  assign read_request = lookup.req_valid && lookup.req.read && !wr.sweep;

  cal_write_slot #(
      .PERIOD(WRITE_SLOT_PERIOD)
  ) u_write_slot (
      .clk          (clk),
      .rst          (rst),
      .write_waiting(!queue_empty),
      .read_request (read_request),
      .write_now    (write_now),
      .read_ready   (lookup.req_ready)
  );

  assign accept   = lookup.req_valid && lookup.req_ready;
  assign ram_read = accept && read_request;

  // ADDRESS STAGE
  logic access_valid;
  lookup_tag_t access_tag;
  logic [INDEX_W-1:0] access_index;
  logic access_ctrl_we;
  logic [SLOTS-1:0] access_slot_we;
  cal_ctrl_word_t access_ctrl;
  cal_slot_t access_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      access_valid   <= 1'b0;
      access_ctrl_we <= 1'b0;
      access_slot_we <= '0;
    end else begin
      access_valid <= accept;
      access_ctrl_we <= write_now && queue_head.ctrl_we;
      access_slot_we[0] <= write_now && queue_head.slot_we && !queue_head.slot_num;
      access_slot_we[1] <= write_now && queue_head.slot_we && queue_head.slot_num;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      access_tag.seq      <= lookup.req.seq;
      access_tag.read     <= lookup.req.read;
      access_tag.ram_read <= read_request;
      access_tag.epoch    <= lookup.req.epoch;
      access_tag.nibble   <= lookup.req.index[NIBBLE_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (write_now) begin
      access_index <= queue_head.index[INDEX_W-1:0];
      access_ctrl  <= queue_head.ctrl;
      access_slot  <= queue_head.slot;
    end else if (ram_read) begin
      access_index <= lookup.req.index[INDEX_W-1:0];
    end
  end

  // MACRO COLUMNS
  logic access_ram_read;
  cal_ctrl_word_t ctrl_rdata;
  cal_slot_t [SLOTS-1:0] slot_rdata;

  assign access_ram_read = access_valid && access_tag.ram_read;

  cal_sram_sp #(
      .DEPTH(CTRL_WORDS),
      .WIDTH(CTRL_WORD_W)
  ) u_ctrl (
      .clk  (clk),
      .en   (access_ram_read || access_ctrl_we),
      .we   (access_ctrl_we),
      .addr (access_index[INDEX_W-1:NIBBLE_W]),
      .wdata(access_ctrl),
      .rdata(ctrl_rdata)
  );

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    cal_sram_sp #(
        .DEPTH(ILM_ENTRIES),
        .WIDTH(SLOT_W)
    ) u_slot (
        .clk  (clk),
        .en   (access_ram_read || access_slot_we[s]),
        .we   (access_slot_we[s]),
        .addr (access_index),
        .wdata(access_slot),
        .rdata(slot_rdata[s])
    );
  end

  // MACRO STAGE
  logic macro_valid;
  lookup_tag_t macro_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      macro_valid <= 1'b0;
    end else begin
      macro_valid <= access_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (access_valid) begin
      macro_tag <= access_tag;
    end
  end

  // READ DATA STAGE
  logic data_valid;
  lookup_tag_t data_tag;
  cal_ctrl_word_t data_ctrl;
  cal_slot_t [SLOTS-1:0] data_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      data_valid <= 1'b0;
    end else begin
      data_valid <= macro_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (macro_valid) begin
      data_tag <= macro_tag;
    end
    if (macro_valid && macro_tag.ram_read) begin
      data_ctrl <= ctrl_rdata;
      data_slot <= slot_rdata;
    end
  end

  // SLOT SELECTION
  logic entry_num;
  logic entry_hit;
  logic select_num;
  cal_slot_t select_slot;
  logic select_hit;

  cal_epoch_select u_epoch_select (
      .ctrl    (data_ctrl),
      .nibble  (data_tag.nibble),
      .epoch   (data_tag.epoch),
      .slot_num(entry_num),
      .hit     (entry_hit)
  );

  always_comb begin
    select_num  = entry_num;
    select_slot = data_slot[select_num];
    // Operations 5 to 7 are undefined and miss like INVALID
    select_hit  = entry_hit && (select_slot.op != OP_INVALID) && (select_slot.op <= OP_SWAP_PUSH2);
    if (!select_hit) begin
      select_slot = '0;
    end
    if (!data_tag.ram_read) begin
      select_num  = 1'b0;
      select_slot = '0;
      select_hit  = 1'b0;
    end
  end

  // RESPONSE
  always_ff @(posedge clk) begin
    if (rst) begin
      lookup.rsp_valid <= 1'b0;
    end else begin
      lookup.rsp_valid <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      lookup.rsp.seq      <= data_tag.seq;
      lookup.rsp.read     <= data_tag.read;
      lookup.rsp.hit      <= select_hit;
      lookup.rsp.slot_num <= select_num;
      lookup.rsp.slot     <= select_slot;
    end
  end

  // Idle once the queue is empty and the last write has passed the address stage into the macros
  assign wr.idle = queue_empty && !access_ctrl_we && (access_slot_we == '0);

endmodule
