// Proof harness around the update engine alone, for the content the commands commit.
module cal_formal_content
  import cal_pkg::*;
  import cal_update_states_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = 16,
    parameter bit          INVARIANTS  = 1'b1  // clear for a bounded run of the property alone
) (
    input logic clk,
    input logic rst,

    // SOFTWARE ROLE
    input logic     cmd_push,
    input cal_cmd_t cmd_word,
    input logic     cmd_refuse, // the registers refuse a push while ERR_PUSH_FULL is set

    // REPLICA ROLE
    input logic [1:0] wr_ready,
    input logic [1:0] wr_idle,

    // LOOKUP ROLE
    input logic [SEQ_W-1:0]            seq_next,
    input logic [      1:0][SEQ_W-1:0] rd_next,

    // WATCHED ENTRY, held for the whole run
    input logic [$clog2(ILM_ENTRIES)-1:0] watch_index
);

  localparam int unsigned INDEX_W = $clog2(ILM_ENTRIES);
  localparam int unsigned NIBBLE_W = $clog2(CTRL_PER_WORD);
  localparam int unsigned WORD_W = INDEX_W - NIBBLE_W;
  localparam int unsigned CTRL_WORDS = ILM_ENTRIES / CTRL_PER_WORD;
  localparam int unsigned ENTRY_W = $clog2(TXN_MAX_ENTRIES);
  localparam int unsigned CMD_PTR_W = $clog2(CMD_FIFO_DEPTH);
  localparam logic [LABEL_W-1:0] FIRST_LABEL = LABEL_W'(RESERVED_LABELS);
  localparam logic [TXN_COUNT_W-1:0] LIMIT = TXN_COUNT_W'(TXN_MAX_ENTRIES);
  localparam logic [TXN_COUNT_W-1:0] ENTRIES = TXN_COUNT_W'(ILM_ENTRIES);

  cal_ilm_wr_if ilm_wr0 ();
  cal_ilm_wr_if ilm_wr1 ();
  cal_epoch_if epoch ();
  cal_cmd_if commands ();

  // RESET
  // Registers without a reset start from any value and keep theirs through a later reset.
  logic first_cycle;
  logic checking;

  cal_formal_reset u_reset (
      .clk        (clk),
      .rst        (rst),
      .first_cycle(first_cycle),
      .checking   (checking)
  );

  logic proving;  // invariants checked

  assign proving = checking && INVARIANTS;

  // WATCHED ENTRY
  logic [ INDEX_W-1:0] watch_index_q;
  logic [  WORD_W-1:0] watch_word;
  logic [NIBBLE_W-1:0] watch_nibble;

  always_ff @(posedge clk) begin
    watch_index_q <= watch_index;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (watch_index == watch_index_q);
    end
  end

  assign watch_word   = watch_index[INDEX_W-1:NIBBLE_W];
  assign watch_nibble = watch_index[NIBBLE_W-1:0];

  // ENGINE
  cal_update_engine #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_engine (
      .clk  (clk),
      .rst  (rst),
      .cmd  (commands.eng),
      .wr0  (ilm_wr0.eng),
      .wr1  (ilm_wr1.eng),
      .epoch(epoch.eng)
  );

  // The replicas take a write whenever they show ready, and say idle freely. The lookup side
  // numbers frames and reports reads freely, so the boundary passes at any time after it is
  // latched. Content does not depend on either.
  assign ilm_wr0.ready    = wr_ready[0];
  assign ilm_wr1.ready    = wr_ready[1];
  assign ilm_wr0.idle     = wr_idle[0];
  assign ilm_wr1.idle     = wr_idle[1];
  assign epoch.seq_next   = seq_next;
  assign epoch.rd_next    = rd_next;

  // SOFTWARE ROLE
  // A push while the FIFO is full is refused, and any other push may be refused as well. A refused
  // push reaches the engine as refused alone.
  assign commands.push    = cmd_push && !cmd_refuse && !commands.full && !rst;
  assign commands.cmd     = cmd_word;
  assign commands.refused = cmd_push && (cmd_refuse || commands.full) && !rst;

  always_comb begin
    assume (cmd_word.reserved == '0);
  end

  // VIEWS
  typedef struct packed {
    logic            live;
    logic [2:0]      op;
    logic [NH_W-1:0] nh;
  } content_t;

  function automatic content_t slot_content(cal_slot_t slot);
    return {1'b1, slot.op, slot.nh};
  endfunction

  function automatic logic same_content(content_t a, content_t b);
    return (a.op == b.op) && (a.nh == b.nh);
  endfunction

  // REPLICA IMAGE
  // The watched entry as both replicas hold it once every write handed over has landed
  cal_ilm_wr_t write;
  logic write_word;
  logic write_slot;
  cal_ctrl_t image_ctrl;
  logic image_ctrl_known;
  content_t [1:0] image_slot;
  logic [1:0] image_slot_known;

  assign write = ilm_wr0.wr;
  assign write_word = ilm_wr0.valid && write.ctrl_we &&
      (write.index[INDEX_W-1:NIBBLE_W] == watch_word);
  assign write_slot = ilm_wr0.valid && write.slot_we && (write.index[INDEX_W-1:0] == watch_index);

  always_ff @(posedge clk) begin
    if (rst) begin
      image_ctrl_known <= 1'b0;
      image_slot_known <= '0;
    end else begin
      if (write_word) begin
        image_ctrl       <= write.ctrl[watch_nibble];
        image_ctrl_known <= 1'b1;
      end
      if (write_slot) begin
        image_slot[write.slot_num]       <= slot_content(write.slot);
        image_slot_known[write.slot_num] <= 1'b1;
      end
    end
  end

  // COMMAND MODEL
  // The transaction rules applied to each command as it leaves the command FIFO. The FIFO proof
  // gives that commands leave in push order, and that a refused push shows as the poison flag of
  // the command it followed, or poisons the open transaction at once when none is queued.
  logic popping;
  cal_cmd_t head;
  logic head_poison;
  logic poison_open;

  assign popping = u_engine.u_core.u_fifo.do_pop;
  assign head = u_engine.u_core.head_cmd;
  assign head_poison = u_engine.u_core.head_poison;
  assign poison_open = u_engine.u_core.poison_open;

  logic model_poisoned;
  logic model_block;
  logic [LABEL_W-1:0] model_base;  // of the open transaction's BLOCK
  logic model_any;  // the open transaction staged an entry
  logic model_watched;  // the open transaction staged the watched entry
  content_t model_staged;
  content_t model_committed;
  logic [LABEL_W-1:0] model_committed_base;

  logic [LABEL_W-1:0] model_newest;
  logic [LABEL_W:0] model_difference;
  logic model_in_block;
  logic model_stage;
  logic model_stage_refused;
  logic model_block_taken;
  logic model_block_refused;
  logic model_commit;
  logic model_end;

  assign model_newest = model_block ? model_base : model_committed_base;
  assign model_difference = {1'b0, head.label} - {1'b0, model_newest};
  assign model_in_block = !model_difference[LABEL_W] && (model_difference[LABEL_W-1:INDEX_W] == '0);
  assign model_stage = popping && (head.opcode == CMD_STAGE) && !model_poisoned &&
      (head.label >= FIRST_LABEL) && model_in_block;
  assign model_stage_refused = popping && (head.opcode == CMD_STAGE) && !model_stage;
  assign model_block_taken = popping && (head.opcode == CMD_BLOCK) && !model_poisoned && !model_any;
  assign model_block_refused = popping && (head.opcode == CMD_BLOCK) && !model_block_taken;
  assign model_commit = popping && (head.opcode == CMD_COMMIT) && !model_poisoned;
  assign model_end = popping && ((head.opcode == CMD_COMMIT) || (head.opcode == CMD_ABORT));

  always_ff @(posedge clk) begin
    if (rst) begin
      model_poisoned       <= 1'b0;
      model_block          <= 1'b0;
      model_any            <= 1'b0;
      model_watched        <= 1'b0;
      model_committed      <= '0;
      model_committed_base <= '0;
    end else begin
      if (model_end) begin
        model_block   <= 1'b0;
        model_any     <= 1'b0;
        model_watched <= 1'b0;
        if (model_commit) begin
          if (model_watched) begin
            model_committed <= model_staged;
          end
          if (model_block) begin
            model_committed_base <= model_base;
          end
        end
      end
      if (model_block_taken) begin
        model_block <= 1'b1;
        model_base  <= head.label;
      end
      if (model_stage) begin
        model_any <= 1'b1;
        if (model_difference[INDEX_W-1:0] == watch_index) begin
          model_watched <= 1'b1;
          model_staged  <= {1'b1, head.op, head.nh};
        end
      end

      // A refusal poisons the transaction open after the command that leaves with it
      if ((popping && head_poison) || poison_open || model_stage_refused || model_block_refused) begin
        model_poisoned <= 1'b1;
      end else if (model_end) begin
        model_poisoned <= 1'b0;
      end
    end
  end

  // THE PROPERTY
  // What the committed epoch finds in the watched entry of the replica image: the staged slot when
  // pend is set with the committed tag, else the active slot when live, else nothing.
  logic committed_tag;
  logic image_staged_committed;
  logic image_staged_open;
  logic image_found;
  logic image_known;
  logic image_number;  // slot the committed epoch takes
  content_t image_content;

  assign committed_tag = epoch.tag;
  assign image_staged_committed = image_ctrl.pend && (image_ctrl.tag == committed_tag);
  assign image_staged_open = image_ctrl.pend && (image_ctrl.tag != committed_tag);
  assign image_found = image_staged_committed || image_ctrl.live;
  assign image_number = image_staged_committed ^ image_ctrl.sel;
  assign image_content = image_slot[image_number];
  assign image_known = (!image_ctrl.live || image_slot_known[image_ctrl.sel]) &&
      (!image_ctrl.pend || image_slot_known[!image_ctrl.sel]);

  always_comb begin
    if (checking && image_ctrl_known) begin
      content_image :
      assert (image_known && (image_found == model_committed.live) && (!image_found || same_content(
          image_content, model_committed
      )));
    end
    if (checking) begin
      content_base : assert (epoch.base == model_committed_base);
    end
  end

  // ENGINE PROBES
  logic [2:0] seq_state;
  logic [2:0] rmw_state;
  logic [1:0] rmw_op;
  logic [INDEX_W-1:0] rmw_index;
  logic [2:0] pass_state;
  logic [1:0] commit_state;
  logic sweeping;
  logic rmw_busy;
  logic open_tag;
  cal_cmd_t current;
  cal_ctrl_word_t [CTRL_WORDS-1:0] shadow;
  cal_ctrl_t shadow_watch;
  logic log_sel;
  logic [TXN_COUNT_W-1:0] open_count;
  logic retire_log;
  logic [TXN_COUNT_W-1:0] retire_count;
  logic pass_abort;
  logic pass_log;
  logic [TXN_COUNT_W-1:0] pass_count;
  logic [TXN_COUNT_W-1:0] pass_issued;
  logic [LABEL_W-1:0] engine_newest;
  logic [LABEL_W:0] engine_difference;

  assign seq_state = u_engine.u_core.u_seq.state;
  assign rmw_state = u_engine.u_core.u_rmw.state;
  assign rmw_op = u_engine.u_core.u_rmw.op;
  assign rmw_index = u_engine.u_core.u_rmw.op_index;
  assign pass_state = u_engine.u_core.u_pass.state;
  assign commit_state = u_engine.u_core.u_commit.state;
  assign sweeping = u_engine.sweeping;
  assign rmw_busy = (rmw_state == RMW_MODIFY) || (rmw_state == RMW_WRITE);
  assign open_tag = !committed_tag;
  assign current = u_engine.u_core.u_seq.current;
  assign log_sel = u_engine.u_core.u_seq.log_sel;
  assign open_count = u_engine.u_core.u_seq.open_count;
  assign retire_log = u_engine.u_core.u_commit.retire_log;
  assign retire_count = u_engine.u_core.u_commit.retire_count;
  assign pass_abort = u_engine.u_core.u_pass.abort_pass;
  assign pass_log = u_engine.u_core.u_pass.which_log;
  assign pass_count = u_engine.u_core.u_pass.count;
  assign pass_issued = u_engine.u_core.u_pass.issued;
  assign engine_newest = u_engine.u_decode.open_block ? u_engine.u_decode.open_base :
      u_engine.u_core.u_commit.epoch_base;
  assign engine_difference = {1'b0, current.label} - {1'b0, engine_newest};

  for (genvar w = 0; w < CTRL_WORDS; w++) begin : g_shadow
    assign shadow[w] = u_engine.u_core.u_rmw.u_shadow.g_flops.store[w];

    always_comb begin
      if (proving && ((rmw_state == RMW_DRAIN) ||
                       ((rmw_state == RMW_SWEEP) && (WORD_W'(w) < u_engine.u_core.u_rmw.sweep_word)))) begin
        sweep_shadow : assert (shadow[w] == '0);
      end
    end
  end

  assign shadow_watch = shadow[watch_word][watch_nibble];

  // Entries of the transaction logs read by the invariants: the pass's next and current entry,
  // and each entry's place in the open log and in the log being retired
  localparam int unsigned LOG_READS = 2 + 2 * ILM_ENTRIES;

  logic [LOG_READS-1:0] log_which;
  logic [LOG_READS-1:0][ENTRY_W-1:0] log_entry;
  logic [LOG_READS-1:0][ILM_IDX_W-1:0] log_value;

  for (genvar r = 0; r < LOG_READS; r++) begin : g_log
    assign log_value[r] = log_which[r] ? u_engine.u_core.u_log.g_log[1].u_log.g_flops.store[log_entry[r]] :
        u_engine.u_core.u_log.g_log[0].u_log.g_flops.store[log_entry[r]];
  end

  // Entries pending in the open transaction, over the whole shadow
  logic [TXN_COUNT_W-1:0] open_pending;

  always_comb begin
    open_pending = '0;
    for (int w = 0; w < CTRL_WORDS; w++) begin
      for (int n = 0; n < CTRL_PER_WORD; n++) begin
        open_pending = open_pending + TXN_COUNT_W'(shadow[w][n].pend && (shadow[w][n].tag == open_tag));
      end
    end
  end

  // PROOF AIDS
  // Where the engine logged each entry in the open transaction and in the transaction being
  // retired. These follow the engine and only serve the invariants.
  logic [ILM_ENTRIES-1:0][ENTRY_W-1:0] open_position;
  logic [ILM_ENTRIES-1:0][ENTRY_W-1:0] retire_position;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ILM_ENTRIES; e++) begin
      if (u_engine.u_core.log_write && (u_engine.u_core.log_write_index == ILM_IDX_W'(e))) begin
        open_position[e] <= u_engine.u_core.log_write_entry;
      end
    end
    if (u_engine.u_core.flip) begin
      retire_position <= open_position;
    end
  end

  assign log_which[0] = pass_log;
  assign log_entry[0] = pass_issued[ENTRY_W-1:0];
  assign log_which[1] = pass_log;
  assign log_entry[1] = ENTRY_W'(pass_issued - 1'b1);

  // The pass has not yet written the entries from this position on
  logic [2*ILM_ENTRIES-1:0][TXN_COUNT_W-1:0] before_at;
  logic [2*ILM_ENTRIES-1:0] pass_before;

  for (genvar e = 0; e < ILM_ENTRIES; e++) begin : g_entry_log
    assign log_which[2+e] = log_sel;
    assign log_entry[2+e] = open_position[e];
    assign before_at[e] = TXN_COUNT_W'(open_position[e]);
    assign log_which[2+ILM_ENTRIES+e] = retire_log;
    assign log_entry[2+ILM_ENTRIES+e] = retire_position[e];
    assign before_at[ILM_ENTRIES+e] = TXN_COUNT_W'(retire_position[e]);
  end

  for (genvar b = 0; b < 2 * ILM_ENTRIES; b++) begin : g_before
    assign pass_before[b] = (pass_state == PASS_FETCH) ||
        ((pass_state == PASS_REQUEST) && (before_at[b] >= pass_issued)) ||
        ((pass_state == PASS_WAIT) && (before_at[b] + 1'b1 >= pass_issued));
  end

  // INVARIANTS
  logic shadow_open;

  assign shadow_open = shadow_watch.pend && (shadow_watch.tag == open_tag);

  always_comb begin
    if (proving) begin
      // Clear sweep
      if (sweeping) begin
        sweep_sequencer :
        assert (seq_state == SEQ_SWEEP && commit_state == COMMIT_IDLE && pass_state == PASS_IDLE &&
            open_count == '0 && !u_engine.u_decode.open_block && !committed_tag && !log_sel &&
            !u_engine.u_core.u_seq.commit_ready);
        sweep_model :
        assert (!model_block && !model_any && !model_watched && !model_committed.live &&
            model_committed_base == '0 && epoch.base == '0);
        sweep_image : assert (image_slot_known == '0 && (!image_ctrl_known || image_ctrl == '0));
      end else begin
        sweep_done : assert (image_ctrl_known);
      end
      if (rmw_state == RMW_SWEEP) begin
        sweep_ahead : assert (image_ctrl_known == (watch_word < u_engine.u_core.u_rmw.sweep_word));
      end
      if (seq_state == SEQ_SWEEP && !sweeping) begin
        sweep_left :
        assert (rmw_state == RMW_IDLE && commit_state == COMMIT_IDLE &&
            pass_state == PASS_IDLE && open_count == '0 && !u_engine.u_decode.open_block &&
            !model_block && !model_any && !model_watched && !u_engine.u_core.u_seq.commit_ready);
      end
      if (rmw_state == RMW_DRAIN) begin
        sweep_drained : assert (image_ctrl_known);
      end
      if (rmw_state <= RMW_DRAIN) begin
        sweep_rmw : assert (sweeping);
      end
      rmw_state_valid : assert (rmw_state <= RMW_WRITE);
      pass_state_valid : assert (pass_state <= PASS_DONE);

      // Image, shadow and the operation in flight
      if (image_ctrl_known) begin
        shadow_image : assert (shadow_watch == image_ctrl);
      end
      if (rmw_busy) begin
        shadow_read :
        assert (u_engine.u_core.u_rmw.shadow_rdata == shadow[rmw_index[INDEX_W-1:NIBBLE_W]]);
      end
      if (rmw_state == RMW_WRITE) begin
        write_held :
        assert (u_engine.u_core.u_rmw.pending.ctrl == u_engine.u_core.u_rmw.new_word &&
            u_engine.u_core.u_rmw.pending.index == ILM_IDX_W'(rmw_index) &&
            u_engine.u_core.u_rmw.pending.slot_num == !u_engine.u_core.u_rmw.new_ctrl.sel &&
            u_engine.u_core.u_rmw.pending.slot_we == (rmw_op == RMW_OP_STAGE) &&
            u_engine.u_core.u_rmw.pending.ctrl_we && u_engine.u_core.u_rmw.pending.slot == u_engine.u_core.u_rmw.op_slot &&
            u_engine.u_core.u_rmw.pending_write == u_engine.u_core.u_rmw.write_needed &&
            u_engine.u_core.u_rmw.pending_logged == u_engine.u_core.u_rmw.logged &&
            u_engine.u_core.u_rmw.pending_refused == u_engine.u_core.u_rmw.refused);
      end
      if (rmw_busy) begin
        rmw_op_valid : assert (rmw_op <= RMW_OP_ABORT);
      end

      // Command FIFO pointers
      fifo_pointers :
      assert (u_engine.u_core.u_fifo.count <= CMD_FIFO_DEPTH && u_engine.u_core.u_fifo.write_ptr ==
          u_engine.u_core.u_fifo.read_ptr + CMD_PTR_W'(u_engine.u_core.u_fifo.count));

      // Sequencer against the FIFO head and the open transaction
      if (seq_state != SEQ_SWEEP && seq_state != SEQ_IDLE) begin
        current_is_head : assert (u_engine.u_core.head_valid && current == head);
      end
      if (seq_state == SEQ_DECODE || seq_state == SEQ_CHECK || seq_state == SEQ_STAGE) begin
        newest_held : assert (u_engine.u_decode.newest_base == engine_newest);
      end
      if (seq_state == SEQ_CHECK || seq_state == SEQ_STAGE) begin
        checks_held :
        assert (u_engine.u_decode.reserved == (current.label < FIRST_LABEL) &&
            u_engine.u_decode.out_of_block == (engine_difference[LABEL_W] ||
                (engine_difference[LABEL_W-1:INDEX_W] != '0)) &&
            u_engine.u_decode.stage_index == engine_difference[INDEX_W-1:0]);
      end
      stage_with_rmw : assert ((seq_state == SEQ_STAGE) == (rmw_busy && rmw_op == RMW_OP_STAGE));
      if (seq_state == SEQ_STAGE) begin
        stage_held :
        assert (current.opcode == CMD_STAGE && !u_engine.u_core.u_seq.open_poisoned &&
            !u_engine.u_decode.reserved && !u_engine.u_decode.out_of_block &&
            rmw_index == u_engine.u_decode.stage_index &&
            u_engine.u_core.u_rmw.op_slot == u_engine.u_decode.stage_slot &&
            u_engine.u_core.u_rmw.op_at_limit == (open_count == LIMIT));
      end
      if (seq_state == SEQ_COMMIT) begin
        commit_held : assert (current.opcode == CMD_COMMIT && !u_engine.u_core.u_seq.open_poisoned);
      end
      if (seq_state == SEQ_ABORT_WAIT || seq_state == SEQ_ABORT) begin
        abort_held :
        assert (current.opcode == CMD_ABORT ||
            (current.opcode == CMD_COMMIT && u_engine.u_core.u_seq.open_poisoned));
      end
      if (u_engine.u_core.u_seq.commit_ready) begin
        commit_ready_quiet :
        assert (seq_state == SEQ_COMMIT && rmw_state == RMW_IDLE && commit_state == COMMIT_IDLE &&
            pass_state == PASS_IDLE);
      end

      // Model against the open transaction
      model_open :
      assert (model_poisoned == u_engine.u_core.u_seq.open_poisoned &&
          model_block == u_engine.u_decode.open_block &&
          (!model_block || model_base == u_engine.u_decode.open_base) &&
          model_any == (open_count != '0) && model_committed_base == u_engine.u_core.u_commit.epoch_base);
      open_count_bound : assert (open_count <= ENTRIES);
      if (seq_state != SEQ_ABORT) begin
        open_count_pending : assert (open_count <= open_pending);
      end
      log_follows_tag : assert (log_sel == committed_tag);

      // Commit and pass states
      if (commit_state != COMMIT_IDLE) begin
        retire_other_log : assert (retire_log == !log_sel && retire_count <= ENTRIES);
      end
      if (commit_state == COMMIT_LATCH || commit_state == COMMIT_WAIT) begin
        commit_quiet : assert (rmw_state == RMW_IDLE && pass_state == PASS_IDLE);
      end
      if (commit_state == COMMIT_RETIRE) begin
        retire_pass :
        assert (pass_state != PASS_IDLE && !pass_abort && pass_log == retire_log &&
            pass_count == retire_count);
      end
      if (seq_state == SEQ_ABORT) begin
        abort_pass :
        assert (pass_state != PASS_IDLE && pass_abort && pass_log == log_sel &&
            pass_count == open_count && commit_state == COMMIT_IDLE);
      end
      if (pass_state != PASS_IDLE) begin
        pass_owner :
        assert (pass_abort ? (seq_state == SEQ_ABORT) : (commit_state == COMMIT_RETIRE));
        pass_issued_bound : assert (pass_issued <= pass_count);
      end
      if (pass_state == PASS_FETCH) begin
        pass_fetch : assert (pass_issued == '0 && pass_count != '0);
      end
      if (pass_state == PASS_REQUEST) begin
        pass_request :
        assert (pass_issued < pass_count && u_engine.u_core.log_read_index == log_value[0]);
      end
      pass_with_rmw : assert ((pass_state == PASS_WAIT) == (rmw_busy && rmw_op != RMW_OP_STAGE));
      if (pass_state == PASS_WAIT) begin
        pass_wait :
        assert (pass_issued != '0 &&
            rmw_op == (pass_abort ? RMW_OP_ABORT : RMW_OP_RETIRE) &&
            rmw_index == log_value[1][INDEX_W-1:0] &&
            (pass_issued == pass_count ||
             u_engine.u_core.log_read_index == log_value[0]));
      end
      if (pass_state == PASS_DRAIN || pass_state == PASS_DONE) begin
        pass_finished : assert (pass_issued == pass_count);
      end
      if (rmw_busy) begin
        rmw_before_commit : assert (!u_engine.u_core.u_seq.commit_ready);
      end

      // The watched entry in the open transaction
      if (!sweeping && seq_state != SEQ_ABORT) begin
        open_staged : assert (shadow_open == model_watched);
      end
      if (!sweeping && shadow_open) begin
        open_content :
        assert (model_staged.live && image_slot_known[!shadow_watch.sel] && same_content(
            image_slot[!shadow_watch.sel], model_staged
        ));
      end
    end
  end

  // Every entry pending in the open transaction is in its log, and an abort pass has yet to reach
  // it. Every entry pending in the committed transaction is in the log being retired, and the
  // retire pass has yet to reach it. The first keeps the entry count honest, which the BLOCK and
  // limit rules read, and the second clears the committed tag before the next flip.
  for (genvar e = 0; e < ILM_ENTRIES; e++) begin : g_entry
    cal_ctrl_t ctrl;

    assign ctrl = shadow[e/CTRL_PER_WORD][e%CTRL_PER_WORD];

    always_comb begin
      if (proving && !sweeping && ctrl.pend && (ctrl.tag == open_tag)) begin
        open_logged :
        assert (TXN_COUNT_W'(open_position[e]) < open_count && log_value[2+e] == ILM_IDX_W'(e));
        if (seq_state == SEQ_ABORT) begin
          abort_ahead : assert (pass_before[e]);
        end
      end
      if (proving && !sweeping && ctrl.pend && (ctrl.tag == committed_tag)) begin
        retire_ahead :
        assert (commit_state != COMMIT_IDLE &&
            TXN_COUNT_W'(retire_position[e]) < retire_count &&
            log_value[2+ILM_ENTRIES+e] == ILM_IDX_W'(e) &&
            (commit_state != COMMIT_RETIRE || pass_before[ILM_ENTRIES+e]));
      end
    end
  end

  // Reach: a commit of the watched entry, its retire, fold and abort writes, and a later commit
  // that replaces committed content
  logic retire_write;
  logic fold_write;
  logic abort_write;
  cal_ctrl_t next_ctrl;

  assign next_ctrl = write.ctrl[watch_nibble];
  assign retire_write = write_word && image_staged_committed && !next_ctrl.pend &&
      (next_ctrl.sel != image_ctrl.sel);
  assign fold_write = write_word && image_staged_committed && next_ctrl.pend &&
      (next_ctrl.tag != committed_tag);
  assign abort_write = write_word && image_staged_open && !next_ctrl.pend &&
      (next_ctrl.sel == image_ctrl.sel);

  always_comb begin
    if (checking && !sweeping && image_ctrl_known) begin
      cover_commit_watched : cover (u_engine.u_core.flip && model_watched);
      cover_retire_write : cover (retire_write);
      cover_fold_write : cover (fold_write);
      cover_abort_write : cover (abort_write);
      cover_recommit : cover (u_engine.u_core.flip && model_watched && model_committed.live);
    end
  end

endmodule
