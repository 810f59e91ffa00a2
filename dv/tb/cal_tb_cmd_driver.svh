// ILM COMMAND DRIVER

class cal_tb_cmd_driver;
  cal_tb_axi_master axi;
  cal_tb_scoreboard scoreboard;
  bit allow_full;             // pushes may meet a full FIFO
  int end_timeout = 40000;    // cycles for a transaction to end
  int poll_gap = 4;

  longint pushes;
  longint commits;
  longint aborts;
  int unsigned last_boundary;
  int unsigned last_txn;
  int last_state;

  function bit [127:0] opcode_word(int opcode, int unsigned label = 0);
    bit [127:0] word = '0;
    word[19:0] = label[19:0];
    word[127:124] = 4'(opcode);
    return word;
  endfunction

  task wait_cycles(int count);
    repeat (count) @(axi.vif.master_cb);
  endtask

  // Keep the FIFO short of full unless a test fills it
  task wait_room();
    bit [31:0] status;
    int waited = 0;
    forever begin
      axi.read_ok(REG_CMD_STATUS, status);
      if (!status[8] && status[4:0] < COMMAND_FIFO_DEPTH) return;
      wait_cycles(poll_gap);
      waited += poll_gap + 4;
      if (waited > end_timeout) begin
        scoreboard.fail("command FIFO stays full");
        return;
      end
    end
  endtask

  task push(bit [127:0] command, output int result);
    bit [1:0] resp;
    bit slverr;
    if (!allow_full) wait_room();
    axi.lock.get();
    axi.write_raw(REG_CMD0, command[31:0], 4'hF, resp);
    if (resp != RESP_OKAY) scoreboard.fail("CMD0 write refused");
    axi.write_raw(REG_CMD1, command[63:32], 4'hF, resp);
    if (resp != RESP_OKAY) scoreboard.fail("CMD1 write refused");
    axi.write_raw(REG_CMD2, command[95:64], 4'hF, resp);
    if (resp != RESP_OKAY) scoreboard.fail("CMD2 write refused");

    // The model hears a push before the device can act on it, so no frame is judged on stale content
    if (!allow_full) begin
      result = cal_ref_push(command[31:0], command[63:32], command[95:64], command[127:96], 0);
      axi.write_raw(REG_CMD3, command[127:96], 4'hF, resp);
    end else begin
      axi.write_raw(REG_CMD3, command[127:96], 4'hF, resp);
      result = cal_ref_push(command[31:0], command[63:32], command[95:64], command[127:96],
                            resp == RESP_SLVERR && (cal_ref_err_flags() & ERR_PUSH_FULL) == 0);
    end
    axi.lock.put();
    slverr = (result & REF_PUSH_SLVERR) != 0;
    if ((resp == RESP_SLVERR) != slverr)
      scoreboard.fail($sformatf("CMD3 push of opcode %0d answered %0d, model expects %s", command[127:124],
                                resp, slverr ? "SLVERR" : "OKAY"));
    pushes++;
  endtask

  task block(int unsigned base, output int result);
    push(opcode_word(OPCODE_BLOCK, base), result);
  endtask

  task stage(cal_tb_entry entry, output int result);
    push(entry.command(), result);
  endtask

  // Wait for the transaction to end, then read what it left. The boundary depends on timing, so it
  // is read from the device and the model decides from it which content each frame must see.
  task finish(int unsigned txn, int result);
    bit [31:0] value;
    int waited = 0;
    if ((result & (REF_PUSH_COMMITS | REF_PUSH_ABORTS)) == 0) return;
    forever begin
      axi.read_ok(REG_OPEN_ID, value);
      if (value != txn) break;
      wait_cycles(poll_gap);
      waited += poll_gap + 4;
      if (waited > end_timeout) begin
        scoreboard.fail($sformatf("transaction %0d does not end", txn));
        $fatal(1, "TEST FAILED: commit hangs");
      end
    end
    axi.read_ok(REG_LAST_ID, value);
    if (value != txn) scoreboard.fail($sformatf("LAST_ID %0d after transaction %0d ended", value, txn));
    last_txn = txn;
    axi.read_ok(REG_LAST_STATE, value);
    last_state = value[1:0];
    if ((result & REF_PUSH_COMMITS) != 0) begin
      if (last_state != STATE_COMMITTED && last_state != STATE_RETIRED)
        scoreboard.fail($sformatf("LAST_STATE %0d after commit of transaction %0d", last_state, txn));
      axi.read_ok(REG_LAST_BOUNDARY, value);
      last_boundary = value;
      if (cal_ref_boundary(txn, value) != 0)
        scoreboard.fail($sformatf("model refuses boundary %0d of transaction %0d", value, txn));
      scoreboard.boundary_updates++;
      commits++;
    end else begin
      if (last_state != STATE_ABORTED)
        scoreboard.fail($sformatf("LAST_STATE %0d after abort of transaction %0d", last_state, txn));
      aborts++;
    end
  endtask

  task commit(output int result);
    int unsigned txn = cal_ref_open_id();
    push(opcode_word(OPCODE_COMMIT), result);
    finish(txn, result);
  endtask

  task abort(output int result);
    int unsigned txn = cal_ref_open_id();
    push(opcode_word(OPCODE_ABORT), result);
    finish(txn, result);
  endtask

  task wait_retired(int unsigned txn);
    bit [31:0] state;
    bit [31:0] id;
    int waited = 0;
    forever begin
      axi.read_ok(REG_LAST_ID, id);
      axi.read_ok(REG_LAST_STATE, state);
      if (id == txn && state[1:0] == STATE_RETIRED) return;
      wait_cycles(poll_gap);
      waited += poll_gap + 8;
      if (waited > end_timeout) begin
        scoreboard.fail($sformatf("transaction %0d never reaches RETIRED (LAST_ID %0d, LAST_STATE %0d)",
                                  txn, id, state[1:0]));
        return;
      end
    end
  endtask

  task clear_errors(int unsigned mask);
    axi.write_ok(REG_ERR_FLAGS, mask);
    cal_ref_err_clear(mask);
  endtask

  // Compare the transaction registers with the model once every command has run
  task check_status();
    bit [31:0] value;
    int waited = 0;
    forever begin
      axi.read_ok(REG_CMD_STATUS, value);
      if (value[4:0] == 0) break;
      wait_cycles(poll_gap);
      if ((waited += poll_gap + 4) > end_timeout) break;
    end
    wait_cycles(64);
    axi.read_ok(REG_OPEN_ID, value);
    if (value != cal_ref_open_id())
      scoreboard.fail($sformatf("OPEN_ID %0d, model %0d", value, cal_ref_open_id()));
    axi.read_ok(REG_OPEN_STATUS, value);
    if (value != cal_ref_open_status())
      scoreboard.fail($sformatf("OPEN_STATUS 0x%08h, model 0x%08h", value, cal_ref_open_status()));
    axi.read_ok(REG_LAST_ID, value);
    if (value != cal_ref_last_id())
      scoreboard.fail($sformatf("LAST_ID %0d, model %0d", value, cal_ref_last_id()));
    axi.read_ok(REG_LAST_STATE, value);
    if (!(value == cal_ref_last_state() || (cal_ref_last_state() == STATE_COMMITTED && value == STATE_RETIRED)))
      scoreboard.fail($sformatf("LAST_STATE %0d, model %0d", value, cal_ref_last_state()));
    axi.read_ok(REG_LAST_BOUNDARY, value);
    if (value != cal_ref_last_boundary())
      scoreboard.fail($sformatf("LAST_BOUNDARY %0d, model %0d", value, cal_ref_last_boundary()));
    axi.read_ok(REG_BASE, value);
    if (value != cal_ref_base()) scoreboard.fail($sformatf("BASE %0d, model %0d", value, cal_ref_base()));
    axi.read_ok(REG_ERR_FLAGS, value);
    if (value != cal_ref_err_flags())
      scoreboard.fail($sformatf("ERR_FLAGS 0x%02h, model 0x%02h", value, cal_ref_err_flags()));
  endtask
endclass
