// Bound checker for transactions: commit boundary, retire writes and result order.
module cal_txn_chk
  import cal_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES = 65536
) (
    input logic clk,
    input logic rst,

    // COMMANDS AND EPOCH
    input logic                   cmd_push,
    // verilator lint_off UNUSEDSIGNAL
    // The reserved bits of a command play no part in the rules
    input cal_cmd_t               cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic                   cmd_refused,
    input logic                   epoch_tag,
    input logic     [LABEL_W-1:0] epoch_base,

    // DESCRIPTORS AND LOOKUPS
    input logic            [1:0] desc_valid,
    input cal_desc_t       [1:0] desc,
    input logic            [1:0] req_valid,
    input logic            [1:0] req_ready,
    input logic            [1:0] rsp_valid,
    input cal_lookup_rsp_t [1:0] rsp,

    // REPLICA WRITES
    input logic        [1:0] wr_valid,
    input logic        [1:0] wr_ready,
    input logic        [1:0] wr_sweep,
    input cal_ilm_wr_t [1:0] wr,

    // RESULTS, PER PIPE AND MERGED
    input logic        [1:0] pipe_valid,
    input cal_result_t [1:0] pipe_res,
    input logic        [1:0] pipe_pop,
    input logic        [1:0] result_valid,
    input cal_result_t [1:0] result_res,
    input logic        [1:0] result_pop
);

  localparam int unsigned PIPES = 2;
  localparam int unsigned INDEX_W = $clog2(ILM_ENTRIES);
  localparam int unsigned NIBBLE_W = $clog2(CTRL_PER_WORD);
  localparam logic [LABEL_W-1:0] FIRST_LABEL = LABEL_W'(RESERVED_LABELS);
  localparam logic [SEQ_W-1:0] PIPE_STRIDE = SEQ_W'(2);

  typedef struct packed {
    logic      hit;
    cal_slot_t slot;
  } view_t;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    view_t              view;   // committed by the commands
    view_t              image;  // given by the replica image
  } frame_t;

  function automatic logic defined_op(logic [2:0] op);
    return (op != OP_INVALID) && (op <= OP_SWAP_PUSH2);
  endfunction

  function automatic logic same_view(view_t a, view_t b);
    return (a.hit == b.hit) && (!a.hit || (a.slot == b.slot));
  endfunction

  // TRANSACTION MODEL
  // The commands are followed in push order, which is the order the engine runs them in. Each
  // committing COMMIT queues its staged entries, and the next flip of the committed tag makes
  // them the content of every frame numbered from then on.
  cal_slot_t committed[logic [INDEX_W-1:0]];  // an entry not present is not live
  cal_slot_t open_content[logic [INDEX_W-1:0]];
  logic [31:0] open_id;
  logic open_poisoned;
  logic open_block;
  logic [LABEL_W-1:0] open_base;
  logic [LABEL_W-1:0] order_base;  // committed base after every pushed COMMIT
  logic [LABEL_W-1:0] committed_base;
  logic tag_q;

  int unsigned pending_size[$];
  logic pending_block[$];
  logic [LABEL_W-1:0] pending_base[$];
  logic [INDEX_W-1:0] pending_index[$];
  cal_slot_t pending_slot[$];

  frame_t frames[logic [SEQ_W-1:0]];

  function automatic view_t committed_view(logic [INDEX_W-1:0] index);
    view_t view;
    view = '0;
    if (committed.exists(index)) begin
      view.slot = committed[index];
      view.hit  = defined_op(view.slot.op);
    end
    return view;
  endfunction

  // REPLICA IMAGE
  // Built from the writes both replicas take. An entry not present has not been written since
  // reset.
  cal_ctrl_t image_ctrl [logic [INDEX_W-1:0]];
  cal_slot_t image_slot0[logic [INDEX_W-1:0]];
  cal_slot_t image_slot1[logic [INDEX_W-1:0]];

  function automatic logic image_view(logic [INDEX_W-1:0] index, logic tag, output view_t view);
    cal_ctrl_t ctrl;
    logic staged;
    logic number;
    view = '0;
    if (!image_ctrl.exists(index)) begin
      return 1'b0;
    end
    ctrl   = image_ctrl[index];
    staged = ctrl.pend && (ctrl.tag == tag);
    number = staged ? !ctrl.sel : ctrl.sel;
    if (!staged && !ctrl.live) begin
      return 1'b1;
    end
    if (number ? !image_slot1.exists(index) : !image_slot0.exists(index)) begin
      return 1'b0;
    end
    view.slot = number ? image_slot1[index] : image_slot0[index];
    view.hit  = defined_op(view.slot.op);
    return 1'b1;
  endfunction

  // Results of the checks made at each edge, asserted in the following cycle
  logic [PIPES-1:0] frame_due;
  logic [PIPES-1:0] frame_newer;
  logic [PIPES-1:0] frame_ok;
  logic [PIPES-1:0] frame_image_ok;
  logic [PIPES-1:0][SEQ_W-1:0] frame_seq;
  logic [PIPES-1:0][INDEX_W-1:0] frame_index;
  view_t [PIPES-1:0] frame_expected;
  logic announced_ok;
  logic base_ok;
  logic retire_ok;
  logic [INDEX_W-1:0] retire_index;
  logic image_ok;
  logic [INDEX_W-1:0] image_index;

  // The model updates its tables in order within the edge, so it uses blocking assignments.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    logic [LABEL_W:0] difference;
    logic in_block;
    logic [INDEX_W-1:0] index;
    view_t seen;
    view_t earlier[CTRL_PER_WORD];
    logic known[CTRL_PER_WORD];
    view_t later;
    frame_t frame;
    logic [INDEX_W-1:0] word_first;
    logic [LABEL_W-1:0] base;
    logic [INDEX_W-1:0] published[$];
    logic written;  // the slot the entry points at has been written

    frame_due    <= '0;
    announced_ok <= 1'b1;
    base_ok      <= 1'b1;
    retire_ok    <= 1'b1;
    image_ok     <= 1'b1;
    published.delete();

    if (rst) begin
      committed.delete();
      open_content.delete();
      frames.delete();
      image_ctrl.delete();
      image_slot0.delete();
      image_slot1.delete();
      pending_size.delete();
      pending_block.delete();
      pending_base.delete();
      pending_index.delete();
      pending_slot.delete();
      open_id        = '0;
      open_poisoned  = 1'b0;
      open_block     = 1'b0;
      open_base      = '0;
      order_base     = '0;
      committed_base = '0;
      tag_q          = 1'b0;
    end else begin
      // Lookups answered this cycle, against the content their number entitles them to
      for (int p = 0; p < PIPES; p++) begin
        if (rsp_valid[p] && frames.exists(rsp[p].seq)) begin
          frame = frames[rsp[p].seq];
          seen.hit = rsp[p].hit;
          seen.slot = rsp[p].slot;
          frame_due[p] <= rsp[p].read;
          frame_ok[p] <= same_view(seen, frame.view);
          frame_image_ok[p] <= same_view(seen, frame.image);
          frame_newer[p] <= !same_view(committed_view(frame.index), frame.view);
          frame_seq[p] <= rsp[p].seq;
          frame_index[p] <= frame.index;
          frame_expected[p] <= frame.view;
          frames.delete(rsp[p].seq);
        end
      end

      // A flip of the committed tag publishes the oldest committing COMMIT
      if (epoch_tag != tag_q) begin
        if (pending_size.size() == 0) begin
          announced_ok <= 1'b0;
        end else begin
          for (int unsigned n = pending_size.pop_front(); n > 0; n--) begin
            index = pending_index.pop_front();
            committed[index] = pending_slot.pop_front();
            published.push_back(index);
          end
          base = pending_base.pop_front();
          if (pending_block.pop_front()) begin
            committed_base = base;
          end
        end
      end
      tag_q = epoch_tag;
      base_ok <= (epoch_base == committed_base);

      // The image gives the committed epoch the content just published
      foreach (published[n]) begin
        index = published[n];
        if (image_ctrl.exists(index)) begin
          if (!image_view(index, epoch_tag, seen) || !same_view(seen, committed_view(index))) begin
            image_ok    <= 1'b0;
            image_index <= index;
          end
        end
      end

      // Frames numbered this cycle take the content in force now
      for (int d = 0; d < 2; d++) begin
        if (desc_valid[d]) begin
          difference = {1'b0, desc[d].hdr.label} - {1'b0, desc[d].base};
          in_block   = !difference[LABEL_W] && (difference[LABEL_W-1:INDEX_W] == '0);
          if (in_block) begin
            frame.index = difference[INDEX_W-1:0];
            frame.view  = committed_view(frame.index);
            if (!image_view(frame.index, desc[d].epoch, frame.image)) begin
              frame.image = '0;
            end
            frames[desc[d].seq] = frame;
          end
        end
      end

      // Replica writes, against the content the committed epoch finds
      if (wr_valid[0]) begin
        word_first = {wr[0].index[INDEX_W-1:NIBBLE_W], NIBBLE_W'(0)};
        for (int n = 0; n < CTRL_PER_WORD; n++) begin
          known[n] = image_view(word_first + INDEX_W'(n), epoch_tag, earlier[n]);
        end
        if (wr[0].ctrl_we) begin
          for (int n = 0; n < CTRL_PER_WORD; n++) begin
            image_ctrl[word_first+INDEX_W'(n)] = wr[0].ctrl[n];
          end
        end
        if (wr[0].slot_we) begin
          index = wr[0].index[INDEX_W-1:0];
          if (wr[0].slot_num) begin
            image_slot1[index] = wr[0].slot;
          end else begin
            image_slot0[index] = wr[0].slot;
          end
        end
        for (int n = 0; n < CTRL_PER_WORD; n++) begin
          index = word_first + INDEX_W'(n);
          if (image_ctrl.exists(index)) begin
            written = image_view(index, epoch_tag, later);
            if (!written || !same_view(later, committed_view(index))) begin
              image_ok    <= 1'b0;
              image_index <= index;
            end
          end
        end
        for (int n = 0; n < CTRL_PER_WORD; n++) begin
          if (known[n] && (!image_view(
                  word_first + INDEX_W'(n), epoch_tag, later
              ) || !same_view(
                  later, earlier[n]
              ))) begin
            retire_ok    <= 1'b0;
            retire_index <= word_first + INDEX_W'(n);
          end
        end
      end

      // Commands in push order
      if (cmd_refused) begin
        open_poisoned = 1'b1;
      end
      if (cmd_push) begin
        difference = {1'b0, cmd.label} - {1'b0, open_block ? open_base : order_base};
        in_block   = !difference[LABEL_W] && (difference[LABEL_W-1:INDEX_W] == '0);
        case (cmd.opcode)
          CMD_BLOCK: begin
            if (open_poisoned || (open_content.size() != 0)) begin
              open_poisoned = 1'b1;
            end else begin
              open_block = 1'b1;
              open_base  = cmd.label;
            end
          end
          CMD_STAGE: begin
            if (open_poisoned || (cmd.label < FIRST_LABEL) || !in_block || (!open_content.exists(
                    difference[INDEX_W-1:0]
                ) && (open_content.size() == TXN_MAX_ENTRIES))) begin
              open_poisoned = 1'b1;
            end else begin
              open_content[difference[INDEX_W-1:0]] = '{
                  op: cmd.op,
                  swap_label: cmd.swap_label,
                  push_label1: cmd.push_label1,
                  push_label2: cmd.push_label2,
                  nh: cmd.nh,
                  ttl_pipe: cmd.ttl_pipe,
                  tc_set: cmd.tc_set,
                  tc: cmd.tc
              };
            end
          end
          CMD_COMMIT, CMD_ABORT: begin
            if ((cmd.opcode == CMD_COMMIT) && !open_poisoned) begin
              pending_size.push_back(open_content.size());
              foreach (open_content[e]) begin
                pending_index.push_back(e);
                pending_slot.push_back(open_content[e]);
              end
              pending_block.push_back(open_block);
              pending_base.push_back(open_base);
              if (open_block) begin
                order_base = open_base;
              end
            end
            open_content.delete();
            open_id       = open_id + 1'b1;
            open_poisoned = 1'b0;
            open_block    = 1'b0;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // verilator lint_on BLKSEQ

  // COMMIT BOUNDARY
  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    commit_before_boundary :
    assert property (@(posedge clk) disable iff (rst) frame_due[p] && frame_newer[p] |-> frame_ok[p])
    else
      $error(
          "frame %0h below a later boundary read new content of entry %0d (expected hit %0b nh %0h)",
          frame_seq[p],
          frame_index[p],
          frame_expected[p].hit,
          frame_expected[p].slot.nh
      );

    commit_from_boundary :
    assert property (@(posedge clk) disable iff (rst) frame_due[p] && !frame_newer[p] |-> frame_ok[p])
    else
      $error(
          "frame %0h did not read the content committed for entry %0d (expected hit %0b nh %0h)",
          frame_seq[p],
          frame_index[p],
          frame_expected[p].hit,
          frame_expected[p].slot.nh
      );
  end

  // Each frame finds what the replica image gave its epoch when it was numbered
  for (genvar p = 0; p < PIPES; p++) begin : g_atomic
    commit_atomic :
    assert property (@(posedge clk) disable iff (rst) frame_due[p] |-> frame_image_ok[p])
    else
      $error(
          "frame %0h read content of entry %0d that its epoch did not have when numbered",
          frame_seq[p],
          frame_index[p]
      );

    lookup_defined_op :
    assert property (@(posedge clk) disable iff (rst)
        rsp_valid[p] && rsp[p].hit |-> (rsp[p].slot.op != OP_INVALID) &&
        (rsp[p].slot.op <= OP_SWAP_PUSH2))
    else $error("replica %0d answered a hit with undefined operation %0d", p, rsp[p].slot.op);
  end

  commit_announced :
  assert property (@(posedge clk) disable iff (rst) announced_ok)
  else $error("committed tag flipped with no committing COMMIT pushed");

  commit_base :
  assert property (@(posedge clk) disable iff (rst) base_ok)
  else $error("epoch base differs from the base of the last commit");

  for (genvar d = 0; d < 2; d++) begin : g_desc
    commit_epoch_sampled :
    assert property (@(posedge clk) disable iff (rst)
        desc_valid[d] |-> (desc[d].epoch == epoch_tag) && (desc[d].base == epoch_base))
    else $error("descriptor %0h did not take the epoch and base of its cycle", desc[d].seq);
  end

  // RETIRE AND FOLD WRITES
  retire_invisible :
  assert property (@(posedge clk) disable iff (rst) retire_ok)
  else $error("a write changed what the committed epoch finds in entry %0d", retire_index);

  // The committed epoch finds in the image exactly the content the commands committed, in a slot
  // that has been written
  commit_image :
  assert property (@(posedge clk) disable iff (rst) image_ok)
  else
    $error("the committed epoch finds in entry %0d other content than was committed", image_index);

  writes_mirrored :
  assert property (@(posedge clk) disable iff (rst)
      (wr_valid[0] == wr_valid[1]) && (wr_sweep[0] == wr_sweep[1]) &&
      (!wr_valid[0] || (wr[0] === wr[1])))
  else $error("replica writes differ");

  writes_when_ready :
  assert property (@(posedge clk) disable iff (rst) wr_valid[0] |-> (wr_ready == 2'b11))
  else $error("write pushed while a replica queue is full");

  // PROGRESS
  // A frame meets at most one forced write slot at the key FIFO head and is answered four cycles
  // after the replica takes it, so a pipe that holds frames answers within this many cycles.
  localparam int unsigned RSP_GAP_MAX = 6;
  logic [PIPES-1:0][SEQ_W-1:0] waiting;
  logic [PIPES-1:0] to_pipe;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      to_pipe[p] = (desc_valid[0] && (desc[0].seq[0] == p[0])) ||
          (desc_valid[1] && (desc[1].seq[0] == p[0]));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        waiting[p] <= waiting[p] + SEQ_W'(to_pipe[p]) - SEQ_W'(rsp_valid[p]);
      end
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_progress
    progress_request :
    assert property (@(posedge clk) disable iff (rst)
        req_valid[p] && !req_ready[p] |=> req_ready[p])
    else $error("pipe %0d request waited two cycles", p);

    progress_answer :
    assert property (@(posedge clk) disable iff (rst)
        waiting[p] != '0 |-> ##[0:RSP_GAP_MAX] rsp_valid[p])
    else $error("pipe %0d held frames for %0d cycles without an answer", p, RSP_GAP_MAX + 1);
  end

  // ORDER
  logic [PIPES-1:0][SEQ_W-1:0] rsp_next;
  logic [PIPES-1:0][SEQ_W-1:0] leave_next;
  logic [SEQ_W-1:0] taken_next;
  logic [1:0] taken;

  assign taken = result_pop & result_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_next <= '0;
      for (int p = 0; p < PIPES; p++) begin
        rsp_next[p]   <= SEQ_W'(p);
        leave_next[p] <= SEQ_W'(p);
      end
    end else begin
      taken_next <= taken_next + SEQ_W'(taken[0]) + SEQ_W'(taken[1]);
      for (int p = 0; p < PIPES; p++) begin
        if (rsp_valid[p]) begin
          rsp_next[p] <= rsp_next[p] + PIPE_STRIDE;
        end
        if (pipe_pop[p]) begin
          leave_next[p] <= leave_next[p] + PIPE_STRIDE;
        end
      end
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_order
    order_replica :
    assert property (@(posedge clk) disable iff (rst) rsp_valid[p] |-> rsp[p].seq == rsp_next[p])
    else $error("replica %0d answered %0h, expected %0h", p, rsp[p].seq, rsp_next[p]);

    order_pipe :
    assert property (@(posedge clk) disable iff (rst)
        pipe_valid[p] |-> pipe_res[p].seq == leave_next[p])
    else $error("pipe %0d handed on %0h, expected %0h", p, pipe_res[p].seq, leave_next[p]);
  end

  order_merge_first :
  assert property (@(posedge clk) disable iff (rst)
      result_valid[0] |-> result_res[0].seq == taken_next)
  else $error("result %0h offered first, expected %0h", result_res[0].seq, taken_next);

  order_merge_second :
  assert property (@(posedge clk) disable iff (rst)
      result_valid[1] |-> result_res[1].seq == taken_next + 1'b1)
  else $error("result %0h offered second, expected %0h", result_res[1].seq, taken_next + 1'b1);

endmodule
