// Transaction reference model of the update engine and command helpers.
package cal_update_tb_pkg;
  import cal_pkg::*;

  // One transaction end, in command order
  class txn_end;
    bit                        commit;  // else aborted
    bit                        has_block;
    logic        [LABEL_W-1:0] base;
    int unsigned               index                   [$];
    cal_slot_t                 slot                    [$];
  endclass

  // Command stream as software pushes it. A refused push poisons whatever
  // transaction is open after the last accepted command.
  class update_ref;
    int unsigned               entries;
    logic        [LABEL_W-1:0] committed_base;
    logic        [LABEL_W-1:0] open_base;
    bit                        has_block;
    bit                        poisoned;
    cal_slot_t                 staged[int unsigned];
    int unsigned               order                [$];
    txn_end                    ends                 [$];
    int unsigned               errors               [$];
    int unsigned               ended;

    function new(int unsigned entries);
      this.entries = entries;
      reset();
    endfunction

    function void reset();
      committed_base = '0;
      ended = 0;
      ends.delete();
      errors.delete();
      clear_open();
    endfunction

    function void clear_open();
      has_block = 1'b0;
      open_base = '0;
      poisoned  = 1'b0;
      staged.delete();
      order.delete();
    endfunction

    function logic [LABEL_W-1:0] newest_base();
      return has_block ? open_base : committed_base;
    endfunction

    function void refuse(int unsigned bit_pos, bit poison);
      errors.push_back(bit_pos);
      if (poison) poisoned = 1'b1;
    endfunction

    function void finish(bit commit);
      txn_end t = new();
      t.commit = commit;
      t.has_block = has_block;
      t.base = open_base;
      foreach (order[i]) begin
        t.index.push_back(order[i]);
        t.slot.push_back(staged[order[i]]);
      end
      ends.push_back(t);
      if (commit && has_block) committed_base = open_base;
      ended++;
      clear_open();
    endfunction

    function void apply(cal_cmd_t c);
      logic [LABEL_W-1:0] base;
      int unsigned index;
      cal_slot_t slot;
      base = newest_base();
      case (c.opcode)
        CMD_NOP: ;
        CMD_BLOCK: begin
          if (poisoned) refuse(ERR_REFUSED_POISONED, 1'b0);
          else if (order.size() != 0) refuse(ERR_BLOCK_AFTER_STAGE, 1'b1);
          else begin
            has_block = 1'b1;
            open_base = c.label;
          end
        end
        CMD_STAGE: begin
          if (poisoned) refuse(ERR_REFUSED_POISONED, 1'b0);
          else if (c.label < RESERVED_LABELS) refuse(ERR_STAGE_RESERVED, 1'b1);
          else if (c.label < base || c.label - base >= entries)
            refuse(ERR_STAGE_OUT_OF_BLOCK, 1'b1);
          else begin
            index = c.label - base;
            if (!staged.exists(index) && order.size() == TXN_MAX_ENTRIES) begin
              refuse(ERR_STAGE_LIMIT, 1'b1);
            end else begin
              slot.op = c.op;
              slot.swap_label = c.swap_label;
              slot.push_label1 = c.push_label1;
              slot.push_label2 = c.push_label2;
              slot.nh = c.nh;
              slot.ttl_pipe = c.ttl_pipe;
              slot.tc_set = c.tc_set;
              slot.tc = c.tc;
              if (!staged.exists(index)) order.push_back(index);
              staged[index] = slot;
            end
          end
        end
        CMD_COMMIT: finish(!poisoned);
        CMD_ABORT: finish(1'b0);
        default: refuse(ERR_BAD_OPCODE, 1'b0);
      endcase
    endfunction

    function void refused_push();
      poisoned = 1'b1;
    endfunction
  endclass

  // COMMANDS
  function automatic cal_cmd_t stage_cmd(logic [LABEL_W-1:0] label, logic [15:0] tag_value);
    cal_cmd_t c;
    c = '0;
    c.opcode = CMD_STAGE;
    c.label = label;
    c.op = cal_op_e'(3'($urandom_range(1, 4)));
    c.swap_label = LABEL_W'($urandom);
    c.push_label1 = LABEL_W'($urandom);
    c.push_label2 = LABEL_W'($urandom);
    c.nh = tag_value;
    c.ttl_pipe = 1'($urandom);
    c.tc_set = 1'($urandom);
    c.tc = TC_W'($urandom);
    return c;
  endfunction

  function automatic cal_cmd_t block_cmd(logic [LABEL_W-1:0] base);
    cal_cmd_t c;
    c = '0;
    c.opcode = CMD_BLOCK;
    c.label = base;
    return c;
  endfunction

  function automatic cal_cmd_t op_cmd(cal_cmd_op_e opcode);
    cal_cmd_t c;
    c = '0;
    c.opcode = opcode;
    return c;
  endfunction

endpackage
