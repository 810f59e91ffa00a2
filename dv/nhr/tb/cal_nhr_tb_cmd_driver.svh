// COMMAND DRIVER

class cal_nhr_tb_cmd_driver;
  cal_nhr_tb_axi_master axi;
  cal_nhr_tb_scoreboard scoreboard;
  cal_nhr_tb_clock clock;
  bit allow_full;             // pushes may meet a full FIFO
  int end_timeout = 40000;    // cycles for a transaction to end
  int poll_gap = 4;

  longint pushes;
  longint table_writes;       // stages and plain writes pushed
  longint commits;
  longint aborts;
  int unsigned last_boundary;
  int unsigned last_txn;
  longint last_push_cycle;
  longint last_settle_cycle;

  task wait_cycles(int count);
    repeat (count) @(axi.vif.master_cb);
  endtask

  // COMMAND WORDS

  function bit [127:0] opcode_word(int opcode);
    bit [127:0] word = '0;
    word[127:124] = 4'(opcode);
    return word;
  endfunction

  function bit [127:0] stage_word(int nh, int slot_type, int index, int k = 0);
    bit [127:0] word = opcode_word(OPCODE_STAGE);
    word[15:0] = 16'(nh);
    word[47:32] = 16'(index);
    word[51:48] = 4'(k);
    word[53:52] = 2'(slot_type);
    return word;
  endfunction

  // One to four consecutive buckets
  function bit [127:0] bucket_word(int first, int paths[$], bit valid[$]);
    bit [127:0] word = opcode_word(OPCODE_BUCKET);
    word[15:0] = 16'(first);
    word[17:16] = 2'(paths.size() - 1);
    foreach (paths[i]) begin
      word[20+i] = valid[i];
      word[32+16*i+:16] = 16'(paths[i]);
    end
    return word;
  endfunction

  function bit [127:0] path_word(int index, bit primary_valid, int primary_dest, int primary_adj,
                                 int primary_group, bit backup_valid, int backup_dest, int backup_adj,
                                 int backup_group);
    bit [127:0] word = opcode_word(OPCODE_PATH);
    word[15:0] = 16'(index);
    word[43:32] = 12'(primary_dest);
    word[59:44] = 16'(primary_adj);
    word[60] = primary_valid;
    word[75:64] = 12'(backup_dest);
    word[91:76] = 16'(backup_adj);
    word[92] = backup_valid;
    word[105:96] = 10'(primary_group);
    word[115:106] = 10'(backup_group);
    return word;
  endfunction

  function bit [127:0] group_word(int opcode, int group);
    bit [127:0] word = opcode_word(opcode);
    word[9:0] = 10'(group);
    return word;
  endfunction

  // STATUS

  // A read of level zero tells the model that every command pushed so far has taken effect
  task read_status(output bit [31:0] status);
    axi.read_ok(REG_CMD_STATUS, status);
    if (status[4:0] == 0 && !status[8]) begin
      cal_nhr_ref_settle(32'(axi.read_cycle + 1));
      last_settle_cycle = axi.read_cycle + 1;
    end
  endtask

  task wait_room();
    bit [31:0] status;
    int waited = 0;
    forever begin
      read_status(status);
      if (!status[8] && status[4:0] < COMMAND_FIFO_DEPTH) return;
      wait_cycles(poll_gap);
      waited += poll_gap + 4;
      if (waited > end_timeout) begin
        scoreboard.fail("command FIFO stays full");
        return;
      end
    end
  endtask

  task wait_settled();
    bit [31:0] status;
    int waited = 0;
    forever begin
      read_status(status);
      if (status[4:0] == 0 && !status[8]) return;
      wait_cycles(poll_gap);
      waited += poll_gap + 4;
      if (waited > end_timeout) begin
        scoreboard.fail($sformatf("commands never take effect (CMD_STATUS 0x%08h)", status));
        $fatal(1, "TEST FAILED: command FIFO hangs");
      end
    end
  endtask

  // PUSH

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
    axi.write_raw(REG_CMD3, command[127:96], 4'hF, resp);

    // One cycle early, because the edge count and the handshake are sampled by different processes
    last_push_cycle = axi.write_cycle - 1;
    result = cal_nhr_ref_push(command[31:0], command[63:32], command[95:64], command[127:96],
                              allow_full && resp == RESP_SLVERR && (cal_nhr_ref_err_flags() & ERR_PUSH_FULL) == 0,
                              32'(last_push_cycle));
    axi.lock.put();
    if (result < 0) begin
      scoreboard.fail($sformatf("model refuses the push of opcode %0d (answer %0d, result %0d)", command[127:124],
                                resp, result));
      return;
    end
    slverr = (result & REF_PUSH_SLVERR) != 0;
    if ((resp == RESP_SLVERR) != slverr)
      scoreboard.fail($sformatf("CMD3 push of opcode %0d answered %0d, model expects %s", command[127:124], resp,
                                slverr ? "SLVERR" : "OKAY"));
    pushes++;
    if (command[127:124] inside {OPCODE_STAGE, OPCODE_BUCKET, OPCODE_PATH}) table_writes++;
  endtask

  task stage(int nh, int slot_type, int index, int k = 0);
    int result;
    push(stage_word(nh, slot_type, index, k), result);
  endtask

  task buckets(int first, int paths[$], bit valid[$]);
    int result;
    push(bucket_word(first, paths, valid), result);
  endtask

  task path(int index, bit primary_valid, int primary_dest, int primary_adj, int primary_group,
            bit backup_valid = 0, int backup_dest = 0, int backup_adj = 0, int backup_group = 0);
    int result;
    push(path_word(index, primary_valid, primary_dest, primary_adj, primary_group, backup_valid, backup_dest,
                   backup_adj, backup_group), result);
  endtask

  task down(int group);
    int result;
    push(group_word(OPCODE_DOWN, group), result);
  endtask

  task up(int group);
    int result;
    push(group_word(OPCODE_UP, group), result);
  endtask

  // TRANSACTIONS

  // Wait for the transaction to end, then read what it left. The boundary depends on timing, so it
  // is read from the design and the model checks every frame against it.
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
    if ((result & REF_PUSH_COMMITS) != 0) begin
      if (value[1:0] != STATE_COMMITTED && value[1:0] != STATE_RETIRED)
        scoreboard.fail($sformatf("LAST_STATE %0d after commit of transaction %0d", value[1:0], txn));
      axi.read_ok(REG_LAST_BOUNDARY, value);
      last_boundary = value;
      if (cal_nhr_ref_boundary(txn, value) != 0)
        scoreboard.fail($sformatf("model refuses boundary %0d of transaction %0d", value, txn));
      commits++;
    end else begin
      if (value[1:0] != STATE_ABORTED)
        scoreboard.fail($sformatf("LAST_STATE %0d after abort of transaction %0d", value[1:0], txn));
      aborts++;
    end
  endtask

  task commit(output int result);
    int unsigned txn = cal_nhr_ref_open_id();
    push(opcode_word(OPCODE_COMMIT), result);
    finish(txn, result);
  endtask

  task abort(output int result);
    int unsigned txn = cal_nhr_ref_open_id();
    push(opcode_word(OPCODE_ABORT), result);
    finish(txn, result);
  endtask

  // Returns the cycle RETIRED was read
  task wait_retired(int unsigned txn, output longint seen_cycle);
    bit [31:0] state;
    bit [31:0] id;
    int waited = 0;
    forever begin
      axi.read_ok(REG_LAST_ID, id);
      axi.read_ok(REG_LAST_STATE, state);
      if (id == txn && state[1:0] == STATE_RETIRED) begin
        seen_cycle = axi.read_cycle;
        if (cal_nhr_ref_retired(txn, 32'(seen_cycle)) != 0)
          scoreboard.fail($sformatf("model says transaction %0d cannot be RETIRED at cycle %0d", txn, seen_cycle));
        return;
      end
      wait_cycles(poll_gap);
      waited += poll_gap + 8;
      if (waited > end_timeout) begin
        scoreboard.fail($sformatf("transaction %0d never reaches RETIRED (LAST_ID %0d, LAST_STATE %0d)", txn, id,
                                  state[1:0]));
        return;
      end
    end
  endtask

  // Commit and wait for RETIRED, the fence after in-place writes
  task commit_retire();
    int result;
    longint seen_cycle;
    commit(result);
    if ((result & REF_PUSH_COMMITS) != 0) wait_retired(last_txn, seen_cycle);
    wait_settled();
  endtask

  task clear_errors(int unsigned mask);
    axi.write_ok(REG_ERR_FLAGS, mask);
    cal_nhr_ref_err_clear(mask);
  endtask

  // PROTECTION VIEWS

  // The register master tells the model at the edge that takes the write
  task clear_flags(int window, int unsigned mask);
    axi.write_ok(12'(REG_PROT_FLAGS + 4 * window), mask);
  endtask

  task check_protection();
    bit [31:0] value;
    int unsigned unsure;
    for (int w = 0; w < PROT_WINDOWS; w++) begin
      axi.read_ok(12'(REG_PROT_DOWN + 4 * w), value);
      unsure = cal_nhr_ref_prot_unsure(w);
      if (((value ^ cal_nhr_ref_prot_down(w)) & ~unsure) != 0)
        scoreboard.fail($sformatf("PROT_DOWN(%0d) 0x%08h, model 0x%08h (open 0x%08h)", w, value, cal_nhr_ref_prot_down(w),
                                  unsure));
      axi.read_ok(12'(REG_PROT_FLAGS + 4 * w), value);
      if (((value ^ cal_nhr_ref_prot_flags(w)) & ~unsure) != 0)
        scoreboard.fail($sformatf("PROT_FLAGS(%0d) 0x%08h, model 0x%08h (open 0x%08h)", w, value,
                                  cal_nhr_ref_prot_flags(w), unsure));
    end
  endtask

  // Compare the transaction registers with the model once every command has taken effect
  task check_status();
    bit [31:0] value;
    int unsigned unsure;
    wait_settled();
    axi.read_ok(REG_OPEN_ID, value);
    if (value != cal_nhr_ref_open_id()) scoreboard.fail($sformatf("OPEN_ID %0d, model %0d", value, cal_nhr_ref_open_id()));
    axi.read_ok(REG_OPEN_STATUS, value);
    if (value != cal_nhr_ref_open_status())
      scoreboard.fail($sformatf("OPEN_STATUS 0x%08h, model 0x%08h", value, cal_nhr_ref_open_status()));
    axi.read_ok(REG_LAST_ID, value);
    if (value != cal_nhr_ref_last_id()) scoreboard.fail($sformatf("LAST_ID %0d, model %0d", value, cal_nhr_ref_last_id()));
    axi.read_ok(REG_LAST_STATE, value);
    if (!(value == cal_nhr_ref_last_state() || (cal_nhr_ref_last_state() == STATE_COMMITTED && value == STATE_RETIRED)))
      scoreboard.fail($sformatf("LAST_STATE %0d, model %0d", value, cal_nhr_ref_last_state()));
    axi.read_ok(REG_LAST_BOUNDARY, value);
    if (value != cal_nhr_ref_last_boundary())
      scoreboard.fail($sformatf("LAST_BOUNDARY %0d, model %0d", value, cal_nhr_ref_last_boundary()));
    axi.read_ok(REG_ERR_FLAGS, value);
    unsure = cal_nhr_ref_err_unsure();
    if (((value ^ cal_nhr_ref_err_flags()) & ~unsure) != 0)
      scoreboard.fail($sformatf("ERR_FLAGS 0x%02h, model 0x%02h (open 0x%02h)", value, cal_nhr_ref_err_flags(), unsure));
  endtask

  // Expect an exact set of error flags from the commands since the last clear, then clear them
  task expect_errors(int unsigned flags, string what);
    bit [31:0] value;
    wait_settled();
    axi.read_ok(REG_ERR_FLAGS, value);
    if (value != flags) scoreboard.fail($sformatf("%s: ERR_FLAGS 0x%02h, expected 0x%02h", what, value, flags));
    if (cal_nhr_ref_err_flags() != flags)
      scoreboard.fail($sformatf("%s: model ERR_FLAGS 0x%02h, test expects 0x%02h", what, cal_nhr_ref_err_flags(), flags));
    clear_errors(ERR_ALL);
  endtask
endclass
