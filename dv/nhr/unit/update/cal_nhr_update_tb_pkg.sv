// Command builders and the transaction-level model of the resolver's update commands.
package cal_nhr_update_tb_pkg;
  import cal_pkg::*;
  import cal_nhr_pkg::*;

  // COMMAND BUILDERS
  function automatic nhr_cmd_t op_cmd(nhr_cmd_op_e op);
    nhr_cmd_stage_t c;
    c = '0;
    c.opcode = op;
    return nhr_cmd_t'(c);
  endfunction

  function automatic nhr_cmd_t stage_cmd(int unsigned nh, nhr_slot_t slot);
    nhr_cmd_stage_t c;
    c = '0;
    c.opcode = NCMD_STAGE;
    c.nh = NH_IDX_W'(nh);
    c.kind = slot.kind;
    c.index = slot.index;
    c.k = slot.k;
    return nhr_cmd_t'(c);
  endfunction

  function automatic nhr_cmd_t bucket_cmd(int unsigned first, int unsigned count, logic [3:0] valid,
                                          logic [3:0][PATH_IDX_W-1:0] path);
    nhr_cmd_bucket_t c;
    c = '0;
    c.opcode = NCMD_BUCKET;
    c.first = BUCKET_IDX_W'(first);
    c.count = 2'(count - 1);
    c.valid = valid;
    c.path = path;
    return nhr_cmd_t'(c);
  endfunction

  function automatic nhr_cmd_t path_cmd(int unsigned index, nhr_path_t p);
    nhr_cmd_path_t c;
    c = '0;
    c.opcode = NCMD_PATH;
    c.index = PATH_IDX_W'(index);
    c.primary.valid = p.primary.valid;
    c.primary.adj = p.primary.adj;
    c.primary.dest = p.primary.dest;
    c.primary_group = p.primary.group;
    c.backup.valid = p.backup.valid;
    c.backup.adj = p.backup.adj;
    c.backup.dest = p.backup.dest;
    c.backup_group = p.backup.group;
    return nhr_cmd_t'(c);
  endfunction

  function automatic nhr_cmd_t group_cmd(bit up, int unsigned group);
    nhr_cmd_group_t c;
    c = '0;
    c.opcode = up ? NCMD_UP : NCMD_DOWN;
    c.group = GROUP_W'(group);
    return nhr_cmd_t'(c);
  endfunction

  // EXPECTED EFFECTS
  typedef enum int {
    W_STAGE,
    W_BUCKET,
    W_PATH
  } write_kind_e;

  // A table write that a command makes, in command order
  typedef struct {
    write_kind_e kind;
    int unsigned index;
    nhr_slot_t   slot;
    nhr_bucket_t bucket;
    nhr_path_t   path;
    int unsigned command;  // position of the command in push order
  } data_write_t;

  typedef struct {
    bit          up;
    int unsigned group;
    int unsigned writes_before;  // data writes of earlier commands
  } prot_cmd_t;

  typedef struct {
    bit          commit;
    int unsigned index[$];
    nhr_slot_t   slot[$];
  } txn_end_t;

  // Error expected from a command; an UP's flag is known only when it runs
  typedef struct {
    int unsigned bit_index;
    bit          up_pending;
  } error_t;

  // TRANSACTION-LEVEL MODEL
  class nhr_update_ref;
    int unsigned nh_entries;
    int unsigned buckets;
    int unsigned paths;

    bit poisoned;
    int unsigned order[$];  // distinct entries staged, in order
    nhr_slot_t staged[int unsigned];
    int unsigned ended;
    int unsigned commands;
    int unsigned data_writes;

    txn_end_t ends[$];
    error_t errors[$];
    data_write_t writes[$];
    prot_cmd_t prot_cmds[$];
    nhr_bucket_t bucket_table[int unsigned];
    nhr_path_t path_table[int unsigned];

    function new(int unsigned nh_entries, int unsigned buckets, int unsigned paths);
      this.nh_entries = nh_entries;
      this.buckets = buckets;
      this.paths = paths;
      reset();
    endfunction

    function void reset();
      poisoned = 1'b0;
      order.delete();
      staged.delete();
      ended = 0;
      commands = 0;
      data_writes = 0;
      ends.delete();
      errors.delete();
      writes.delete();
      prot_cmds.delete();
      bucket_table.delete();
      path_table.delete();
    endfunction

    function void flag(int unsigned b);
      error_t e;
      e.bit_index  = b;
      e.up_pending = 1'b0;
      errors.push_back(e);
    endfunction

    function bit slot_ok(nhr_slot_t s);
      longint unsigned size;
      case (s.kind)
        2'd0: return 1'b1;
        2'd1: return s.index < paths;
        2'd2: begin
          if (s.k > K_MAX) return 1'b0;
          size = longint'(1) << s.k;
          if ((longint'(s.index) % size) != 0) return 1'b0;
          return longint'(s.index) + size <= buckets;
        end
        default: return 1'b0;
      endcase
    endfunction

    function void add_write(write_kind_e kind, int unsigned index, nhr_slot_t slot,
                            nhr_bucket_t bucket, nhr_path_t path);
      data_write_t w;
      w.kind = kind;
      w.index = index;
      w.slot = slot;
      w.bucket = bucket;
      w.path = path;
      w.command = commands;
      writes.push_back(w);
      data_writes++;
    endfunction

    function void end_txn(bit commit);
      txn_end_t t;
      t.commit = commit && !poisoned;
      if (t.commit) begin
        foreach (order[i]) begin
          t.index.push_back(order[i]);
          t.slot.push_back(staged[order[i]]);
        end
      end
      ends.push_back(t);
      ended++;
      poisoned = 1'b0;
      order.delete();
      staged.delete();
    endfunction

    // A refused push poisons the transaction open after the last command taken
    function void refused_push();
      poisoned = 1'b1;
    endfunction

    function void apply(nhr_cmd_t c);
      nhr_cmd_stage_t st;
      nhr_cmd_bucket_t bu;
      nhr_cmd_path_t pa;
      nhr_cmd_group_t gr;
      nhr_slot_t slot;
      nhr_bucket_t b;
      nhr_path_t p;
      bit bad;
      prot_cmd_t pc;
      error_t e;
      st = c;
      bu = c;
      pa = c;
      gr = c;
      case (st.opcode)
        NCMD_NOP: begin
        end
        NCMD_STAGE: begin
          slot.kind = st.kind;
          slot.index = st.index;
          slot.k = st.k;
          if (poisoned) flag(NERR_REFUSED_POISONED);
          else if (st.nh >= nh_entries) begin
            flag(NERR_STAGE_RANGE);
            poisoned = 1'b1;
          end else if (!slot_ok(slot)) begin
            flag(NERR_STAGE_SLOT);
            poisoned = 1'b1;
          end else if (!staged.exists(st.nh) && order.size() == TXN_MAX_ENTRIES) begin
            flag(NERR_STAGE_LIMIT);
            poisoned = 1'b1;
          end else begin
            if (!staged.exists(st.nh)) order.push_back(st.nh);
            staged[st.nh] = slot;
            add_write(W_STAGE, st.nh, slot, '0, '0);
          end
        end
        NCMD_COMMIT: end_txn(1'b1);
        NCMD_ABORT: end_txn(1'b0);
        NCMD_BUCKET: begin
          bad = int'(bu.first) + int'(bu.count) >= buckets;
          for (int i = 0; i <= int'(bu.count); i++) begin
            if (bu.valid[i] && bu.path[i] >= paths) bad = 1'b1;
          end
          if (bad) flag(NERR_WRITE_RANGE);
          else begin
            for (int i = 0; i <= int'(bu.count); i++) begin
              b.valid = bu.valid[i];
              b.path = bu.path[i];
              bucket_table[int'(bu.first)+i] = b;
              add_write(W_BUCKET, int'(bu.first) + i, '0, b, '0);
            end
          end
        end
        NCMD_PATH: begin
          if (pa.index >= paths) flag(NERR_WRITE_RANGE);
          else begin
            p.primary.valid = pa.primary.valid;
            p.primary.group = pa.primary_group;
            p.primary.adj = pa.primary.adj;
            p.primary.dest = pa.primary.dest;
            p.backup.valid = pa.backup.valid;
            p.backup.group = pa.backup_group;
            p.backup.adj = pa.backup.adj;
            p.backup.dest = pa.backup.dest;
            path_table[pa.index] = p;
            add_write(W_PATH, pa.index, '0, '0, p);
          end
        end
        NCMD_DOWN, NCMD_UP: begin
          pc.up = (gr.opcode == NCMD_UP);
          pc.group = gr.group;
          pc.writes_before = data_writes;
          prot_cmds.push_back(pc);
          if (pc.up) begin
            e.bit_index  = NERR_UP_REFUSED;
            e.up_pending = 1'b1;
            errors.push_back(e);
          end
        end
        default: flag(NERR_BAD_OPCODE);
      endcase
      commands++;
    endfunction
  endclass

endpackage
