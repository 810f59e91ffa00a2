// CYCLE COUNT SHARED BY THE CLASSES

class cal_nhr_tb_clock;
  longint cycle;
endclass

// AXI4-LITE MASTER

class cal_nhr_tb_axi_master;
  virtual cal_tb_axi_if vif;
  cal_nhr_tb_scoreboard scoreboard;
  cal_nhr_tb_clock clock;
  semaphore lock;
  int max_delay;              // cycles before a valid is raised
  int ready_delay;            // cycles before bready or rready is raised
  int timeout = 4000;
  longint writes;
  longint reads;
  longint held_writes;        // responses that waited for bready
  longint held_reads;         // responses that waited for rready
  longint write_cycle;        // edge of the last write's address and data handshake
  longint read_cycle;         // edge of the last read's data

  // Handshakes as the clocked loop sees them, in its own edge count
  bit address_taken;
  bit data_taken;
  bit [11:0] taken_addr;
  bit [31:0] taken_data;
  bit [3:0] taken_strb;
  longint write_taken_cycle;  // edge that took both halves of the last write
  longint read_taken_cycle;   // edge that took the last read address

  // PROT_FLAGS clears waiting for the edge at which they take effect
  localparam int CLEAR_EDGES = 2;
  typedef struct {
    int unsigned window;
    bit [31:0] mask;
    longint cycle;
  } clear_t;
  clear_t clears_due[$];

  function new();
    lock = new(1);
  endfunction

  task init();
    vif.master_cb.awvalid <= 1'b0;
    vif.master_cb.wvalid <= 1'b0;
    vif.master_cb.bready <= 1'b0;
    vif.master_cb.arvalid <= 1'b0;
    vif.master_cb.rready <= 1'b0;
    vif.master_cb.awprot <= 3'b000;
    vif.master_cb.arprot <= 3'b000;
  endtask

  // A PROT_FLAGS clear reaches the model at the edge it takes effect, CLEAR_EDGES after the edge that
  // took the write, ahead of the events of that edge
  function void observe(longint cycle);
    if (vif.master_cb.rst) begin
      address_taken = 0;
      data_taken = 0;
      clears_due.delete();
      return;
    end
    while (clears_due.size() != 0 && clears_due[0].cycle <= cycle) begin
      cal_nhr_ref_flag_clear(clears_due[0].window, clears_due[0].mask, 32'(clears_due[0].cycle));
      void'(clears_due.pop_front());
    end
    if (vif.master_cb.arvalid && vif.master_cb.arready) read_taken_cycle = cycle;
    if (vif.master_cb.awvalid && vif.master_cb.awready) begin
      address_taken = 1;
      taken_addr = vif.awaddr;
    end
    if (vif.master_cb.wvalid && vif.master_cb.wready) begin
      data_taken = 1;
      taken_data = vif.wdata;
      taken_strb = vif.wstrb;
    end
    if (!(address_taken && data_taken)) return;
    address_taken = 0;
    data_taken = 0;
    write_taken_cycle = cycle;
    if (taken_addr[11:2] >= REG_PROT_FLAGS[11:2] && taken_addr[11:2] < REG_PROT_FLAGS[11:2] + PROT_WINDOWS) begin
      bit [31:0] mask;
      for (int b = 0; b < 4; b++) mask[8*b+:8] = taken_strb[b] ? taken_data[8*b+:8] : 8'h00;
      clears_due.push_back('{window: 32'(taken_addr[11:2] - REG_PROT_FLAGS[11:2]), mask: mask,
                             cycle: cycle + CLEAR_EDGES});
    end
  endfunction

  task hang(string what);
    scoreboard.fail($sformatf("AXI %s got no answer in %0d cycles", what, timeout));
    $fatal(1, "TEST FAILED: register port hangs");
  endtask

  // A transfer counts only where valid and ready were both sampled high at one edge
  task write_raw(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp);
    bit address_done = 0;
    bit data_done = 0;
    int waited = 0;
    bit held;
    bit [1:0] held_resp;
    repeat ($urandom_range(max_delay)) @(vif.master_cb);
    vif.master_cb.awvalid <= 1'b1;
    vif.master_cb.awaddr <= addr;
    vif.master_cb.awprot <= 3'($urandom);
    vif.master_cb.wvalid <= 1'b1;
    vif.master_cb.wdata <= data;
    vif.master_cb.wstrb <= strb;
    while (!(address_done && data_done)) begin
      @(vif.master_cb);
      if (!address_done && vif.master_cb.awvalid && vif.master_cb.awready) begin
        address_done = 1;
        vif.master_cb.awvalid <= 1'b0;
      end
      if (!data_done && vif.master_cb.wvalid && vif.master_cb.wready) begin
        data_done = 1;
        vif.master_cb.wvalid <= 1'b0;
      end
      if (++waited > timeout) hang($sformatf("write of 0x%03h", addr));
    end
    write_cycle = clock.cycle;
    held = 0;
    repeat ($urandom_range(ready_delay)) begin
      @(vif.master_cb);
      if (vif.master_cb.bvalid && !held) begin
        held = 1;
        held_resp = vif.master_cb.bresp;
      end else if (held && (!vif.master_cb.bvalid || vif.master_cb.bresp != held_resp)) begin
        scoreboard.fail($sformatf("write response of 0x%03h dropped or changed before bready", addr));
      end
    end
    vif.master_cb.bready <= 1'b1;
    waited = 0;
    do begin
      @(vif.master_cb);
      if (++waited > timeout) hang($sformatf("write response of 0x%03h", addr));
    end while (!(vif.master_cb.bvalid && vif.master_cb.bready));
    resp = vif.master_cb.bresp;
    if (held) begin
      held_writes++;
      if (resp != held_resp) scoreboard.fail($sformatf("write response of 0x%03h changed before bready", addr));
    end
    vif.master_cb.bready <= 1'b0;
    writes++;
  endtask

  task read_raw(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int waited = 0;
    bit held;
    bit [31:0] held_data;
    bit [1:0] held_resp;
    repeat ($urandom_range(max_delay)) @(vif.master_cb);
    vif.master_cb.arvalid <= 1'b1;
    vif.master_cb.araddr <= addr;
    vif.master_cb.arprot <= 3'($urandom);
    do begin
      @(vif.master_cb);
      if (++waited > timeout) hang($sformatf("read of 0x%03h", addr));
    end while (!(vif.master_cb.arvalid && vif.master_cb.arready));
    vif.master_cb.arvalid <= 1'b0;
    held = 0;
    repeat ($urandom_range(ready_delay)) begin
      @(vif.master_cb);
      if (vif.master_cb.rvalid && !held) begin
        held = 1;
        held_data = vif.master_cb.rdata;
        held_resp = vif.master_cb.rresp;
      end else if (held && (!vif.master_cb.rvalid || vif.master_cb.rdata != held_data
                            || vif.master_cb.rresp != held_resp)) begin
        scoreboard.fail($sformatf("read answer of 0x%03h dropped or changed before rready", addr));
      end
    end
    vif.master_cb.rready <= 1'b1;
    waited = 0;
    do begin
      @(vif.master_cb);
      if (++waited > timeout) hang($sformatf("read data of 0x%03h", addr));
    end while (!(vif.master_cb.rvalid && vif.master_cb.rready));
    data = vif.master_cb.rdata;
    resp = vif.master_cb.rresp;
    if (held) begin
      held_reads++;
      if (data != held_data || resp != held_resp)
        scoreboard.fail($sformatf("read of 0x%03h answered 0x%08h/%0d while waiting, 0x%08h/%0d when taken", addr,
                                  held_data, held_resp, data, resp));
    end
    read_cycle = clock.cycle;
    vif.master_cb.rready <= 1'b0;
    reads++;
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb = 4'hF);
    lock.get();
    write_raw(addr, data, strb, resp);
    lock.put();
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    lock.get();
    read_raw(addr, data, resp);
    lock.put();
  endtask

  task write_ok(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp != RESP_OKAY) scoreboard.fail($sformatf("write of 0x%03h answered %0d", addr, resp));
  endtask

  task read_ok(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != RESP_OKAY) scoreboard.fail($sformatf("read of 0x%03h answered %0d", addr, resp));
  endtask

  // The low read latches the high half
  task read_counter(int index, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    bit [1:0] resp;
    lock.get();
    read_raw(12'(REG_COUNTER + 8 * index), low, resp);
    if (resp != RESP_OKAY) scoreboard.fail($sformatf("counter %0d low read answered %0d", index, resp));
    read_raw(12'(REG_COUNTER + 8 * index + 4), high, resp);
    if (resp != RESP_OKAY) scoreboard.fail($sformatf("counter %0d high read answered %0d", index, resp));
    lock.put();
    value = {high, low};
  endtask
endclass
