// Proof harness of the resolver's transaction rules and protection select.
module cal_nhr_formal_top
  import cal_pkg::*;
  import cal_nhr_pkg::*;
  import cal_update_states_pkg::*;
#(
    parameter int unsigned NH_ENTRIES  = 16,
    parameter int unsigned BUCKETS     = 2,
    parameter int unsigned PATHS       = 2,
    parameter int unsigned LATENCY     = 198,  // numbering to completed path read, assumed
    parameter bit          CHECK_ATOMIC = 1'b1,
    parameter bit          CHECK_DRAIN  = 1'b1,
    parameter bit          CHECK_BOUND  = 1'b1,
    parameter bit          CHECK_PROT   = 1'b1,
    parameter bit          INVARIANTS   = 1'b1  // clear for a bounded run of the properties alone
) (
    input logic clk,
    input logic rst,

    // SOFTWARE ROLE
    input logic     cmd_push,
    input nhr_cmd_t cmd_word,
    input logic     cmd_refuse,
    input logic     prot_refused,

    // REPLICA ROLE, for the tasks without replicas
    input logic [1:0] wr_ready,
    input logic [1:0] wr_idle,

    // READ SIDE OF THE REPLICAS
    input logic [1:0]                          read_request,
    input logic [1:0][$clog2(NH_ENTRIES)-1:0] read_index,
    input logic [1:0]                          bucket_read,
    input logic [1:0]                          path_read,

    // INGRESS AND LOOKUP ROLES
    input logic [1:0] numbered,  // windows completing this cycle
    input logic [1:0] advance,   // the pipe completes the path read of its next frame
    input logic       watch_read,

    // PIPE AND PROTECTION ROLES
    input logic                                req_valid,
    input nhr_req_t                            req,
    input logic                                pipe_wr_valid,
    input nhr_wr_t                             pipe_wr,
    input logic                                pipe_wr_sweep,
    input logic [PROT_LANES-1:0]               event_valid,
    input logic [PROT_LANES-1:0][GROUP_W-1:0] event_group,
    input logic                                prot_cmd_valid,
    input logic                                prot_cmd_up,
    input logic [GROUP_W-1:0]                  prot_cmd_group,
    input logic                                clear_valid,
    input logic [$clog2(PROT_WINDOWS)-1:0]     clear_window,
    input logic [31:0]                         clear_mask,

    // WATCHED FRAME, ENTRY AND GROUP, held for the whole run
    input logic [SEQ_W-1:0]                watch_seq,
    input logic [$clog2(NH_ENTRIES)-1:0]   watch_index,
    input logic [GROUP_W-1:0]              watch_group
);

  localparam int unsigned INDEX_W = $clog2(NH_ENTRIES);
  localparam int unsigned NIBBLE_W = $clog2(CTRL_PER_WORD);
  localparam int unsigned UNREAD_W = 8;
  localparam logic [UNREAD_W-1:0] FRAMES_MAX = UNREAD_W'(NHR_FRAMES_MAX);
  localparam int unsigned WAIT_W = $clog2(LATENCY + 4);
  localparam logic [WAIT_W-1:0] BOUND = WAIT_W'(LATENCY + 2);
  localparam int unsigned WORD_W = INDEX_W - NIBBLE_W;
  localparam int unsigned CTRL_WORDS = NH_ENTRIES / CTRL_PER_WORD;
  // The update engine sweeps the control words and its port the buckets and paths, in lockstep
  // when the three counts are equal.
  localparam bit SWEEP_LOCKSTEP = (BUCKETS <= CTRL_WORDS) && (PATHS <= CTRL_WORDS);

  // RESET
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

  // HELD CHOICES
  logic [SEQ_W-1:0] watch_seq_q;
  logic [INDEX_W-1:0] watch_index_q;
  logic [GROUP_W-1:0] watch_group_q;

  always_ff @(posedge clk) begin
    watch_seq_q   <= watch_seq;
    watch_index_q <= watch_index;
    watch_group_q <= watch_group;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (watch_seq == watch_seq_q && watch_index == watch_index_q &&
          watch_group == watch_group_q);
    end
  end

  if (!CHECK_PROT) begin : g_update
    cal_nhr_cmd_if commands ();
    cal_nhr_wr_if wr0 ();
    cal_nhr_wr_if wr1 ();
    cal_epoch_if epoch ();
    cal_nhr_prot_if prot ();

    // UPDATE ENGINE
    cal_nhr_update #(
        .NH_ENTRIES(NH_ENTRIES),
        .BUCKETS   (BUCKETS),
        .PATHS     (PATHS)
    ) u_update (
        .clk  (clk),
        .rst  (rst),
        .cmd  (commands.eng),
        .wr0  (wr0.eng),
        .wr1  (wr1.eng),
        .epoch(epoch.eng),
        .prot (prot.eng)
    );

    // A push while the FIFO is full is refused, and any other push may be refused as well.
    assign commands.push = cmd_push && !cmd_refuse && !commands.full && !rst;
    assign commands.cmd = cmd_word;
    assign commands.refused = cmd_push && (cmd_refuse || commands.full) && !rst;
    assign prot.cmd_refused = prot_refused;

    // UPDATE ENGINE PROBES
    // These are the only names read inside the update engine, so a change of its hierarchy is
    // followed here alone.
    logic flip;
    logic sweeping;
    logic [1:0] commit_state;
    logic [SEQ_W-1:0] engine_boundary;
    logic [1:0] pipe_passed;
    logic [2:0] seq_state;
    logic commit_ready;
    logic [2:0] pass_state;
    logic pass_abort;
    logic [2:0] rmw_state;
    logic [1:0] rmw_op;
    logic [INDEX_W-1:0] rmw_index;
    nhr_slot_t rmw_slot;
    cal_ctrl_word_t rmw_new_word;
    cal_ctrl_t rmw_new_ctrl;
    logic rmw_write_needed;
    logic [ILM_IDX_W-1:0] pending_index;
    logic pending_ctrl_we;
    cal_ctrl_word_t pending_ctrl;
    logic pending_slot_we;
    logic pending_slot_num;
    nhr_slot_t pending_slot;
    logic pending_write;
    logic [WORD_W-1:0] rmw_sweep_word;
    cal_ctrl_word_t shadow_word;  // at the watched index
    cal_ctrl_word_t shadow_rdata;
    logic port_sweep_run;
    logic port_sweep_drain;
    logic [WORD_W-1:0] port_sweep_word;

    assign flip = u_update.u_core.flip;
    assign sweeping = u_update.sweeping;
    assign commit_state = u_update.u_core.u_commit.state;
    assign engine_boundary = u_update.u_core.u_commit.boundary;
    assign pipe_passed = u_update.u_core.u_commit.pipe_passed;
    assign seq_state = u_update.u_core.u_seq.state;
    assign commit_ready = u_update.u_core.u_seq.commit_ready;
    assign pass_state = u_update.u_core.u_pass.state;
    assign pass_abort = u_update.u_core.u_pass.abort_pass;
    assign rmw_state = u_update.u_core.u_rmw.state;
    assign rmw_op = u_update.u_core.u_rmw.op;
    assign rmw_index = u_update.u_core.u_rmw.op_index;
    assign rmw_slot = u_update.u_core.u_rmw.op_slot;
    assign rmw_new_word = u_update.u_core.u_rmw.new_word;
    assign rmw_new_ctrl = u_update.u_core.u_rmw.new_ctrl;
    assign rmw_write_needed = u_update.u_core.u_rmw.write_needed;
    assign pending_index = u_update.u_core.u_rmw.pending.index;
    assign pending_ctrl_we = u_update.u_core.u_rmw.pending.ctrl_we;
    assign pending_ctrl = u_update.u_core.u_rmw.pending.ctrl;
    assign pending_slot_we = u_update.u_core.u_rmw.pending.slot_we;
    assign pending_slot_num = u_update.u_core.u_rmw.pending.slot_num;
    assign pending_slot = u_update.u_core.u_rmw.pending.slot;
    assign pending_write = u_update.u_core.u_rmw.pending_write;
    assign rmw_sweep_word = u_update.u_core.u_rmw.sweep_word;
    assign shadow_word = u_update.u_core.u_rmw.u_shadow.g_flops.store[watch_index[INDEX_W-1:NIBBLE_W]];
    assign shadow_rdata = u_update.u_core.u_rmw.shadow_rdata;
    assign port_sweep_run = u_update.u_port.sweep_run;
    assign port_sweep_drain = u_update.u_port.sweep_drain;
    assign port_sweep_word = WORD_W'(u_update.u_port.sweep_word);

    // REPLICAS
    // The atomicity task keeps both replicas with a free read side. The others take free
    // handshakes, which only adds behaviours, because the commit unit does not read the tables.
    if (CHECK_ATOMIC) begin : g_replicas
      cal_nhr_wr_if wr[2] ();

      for (genvar r = 0; r < 2; r++) begin : g_replica
        logic read_ready;
        cal_ctrl_word_t nh_ctrl;
        nhr_slot_t [1:0] nh_slot;
        nhr_bucket_t bucket;
        nhr_path_t path;

        cal_nhr_replica #(
            .NH_ENTRIES(NH_ENTRIES),
            .BUCKETS   (BUCKETS),
            .PATHS     (PATHS)
        ) u_replica (
            .clk         (clk),
            .rst         (rst),
            .wr          (wr[r].ram),
            .read_request(read_request[r]),
            .read_ready  (read_ready),
            .nh_read     (read_request[r] && read_ready),
            .nh_index    (read_index[r]),
            .nh_ctrl     (nh_ctrl),
            .nh_slot     (nh_slot),
            .bucket_read (bucket_read[r]),
            .bucket_index('0),
            .bucket      (bucket),
            .path_read   (path_read[r]),
            .path_index  ('0),
            .path        (path)
        );
      end

      assign wr[0].valid = wr0.valid;
      assign wr[0].wr    = wr0.wr;
      assign wr[0].sweep = wr0.sweep;
      assign wr0.ready   = wr[0].ready;
      assign wr0.idle    = wr[0].idle;
      assign wr[1].valid = wr1.valid;
      assign wr[1].wr    = wr1.wr;
      assign wr[1].sweep = wr1.sweep;
      assign wr1.ready   = wr[1].ready;
      assign wr1.idle    = wr[1].idle;
    end else begin : g_free_replicas
      assign wr0.ready = wr_ready[0];
      assign wr1.ready = wr_ready[1];
      assign wr0.idle  = wr_idle[0];
      assign wr1.idle  = wr_idle[1];
    end

    // NUMBERING
    // Windows complete at most three a beat and take consecutive numbers with the committed tag
    // of their cycle. Fewer than NHR_FRAMES_MAX frames are numbered and not yet read.
    logic [SEQ_W-1:0] seq_q;
    logic [1:0][UNREAD_W-1:0] unread;
    logic [1:0][UNREAD_W-1:0] arriving;
    logic [1:0][SEQ_W-1:0] rd_q;

    always_comb begin
      for (int p = 0; p < 2; p++) begin
        arriving[p] = '0;
        for (int j = 0; j < 3; j++) begin
          if (j < int'(numbered) && ((seq_q[0] ^ j[0]) == p[0])) begin
            arriving[p] = arriving[p] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        seq_q  <= '0;
        unread <= '0;
        rd_q   <= {SEQ_W'(1), SEQ_W'(0)};
      end else begin
        seq_q <= seq_q + SEQ_W'(numbered);
        for (int p = 0; p < 2; p++) begin
          unread[p] <= unread[p] + arriving[p] - UNREAD_W'(advance[p]);
          if (advance[p]) begin
            rd_q[p] <= rd_q[p] + SEQ_W'(2);
          end
        end
      end
    end

    // A pipe completes only numbered frames, in number order.
    always_comb begin
      if (!rst) begin
        assume (10'(unread[0]) + 10'(unread[1]) + 10'(arriving[0]) + 10'(arriving[1]) <=
            10'(FRAMES_MAX));
        for (int p = 0; p < 2; p++) begin
          assume (!advance[p] || unread[p] != '0);
        end
      end
    end

    assign epoch.seq_next = seq_q;
    assign epoch.rd_next  = rd_q;

    // WATCHED FRAME
    logic [SEQ_W-1:0] watch_ahead;
    logic watch_now;
    logic watch_pipe;
    logic watch_live;  // numbered, path read not yet complete
    logic watch_epoch;
    logic watch_below;  // numbered before the last boundary was latched
    logic latch;
    logic [SEQ_W-1:0] boundary;
    logic watch_done;

    assign watch_ahead = watch_seq - seq_q;
    assign watch_now = !rst && (watch_ahead < SEQ_W'(numbered));
    assign watch_pipe = watch_seq[0];
    assign watch_done = advance[watch_pipe] && (rd_q[watch_pipe] == watch_seq);

    always_ff @(posedge clk) begin
      if (rst) begin
        latch <= 1'b0;
      end else begin
        latch <= flip;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        watch_live  <= 1'b0;
        watch_below <= 1'b0;
      end else begin
        if (watch_now) begin
          watch_live  <= 1'b1;
          watch_epoch <= epoch.tag;
          watch_below <= 1'b0;
        end else begin
          if (watch_done) begin
            watch_live <= 1'b0;
          end
          if (latch && watch_live) begin
            watch_below <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (latch) begin
        boundary <= seq_q;
      end
    end

    // A read of the watched frame lies between its numbering and its completed path read.
    always_comb begin
      assume (!watch_read || (watch_live && !wr0.sweep && !rst));
    end

    // FRAME ACCOUNTING
    // Each pipe has read every frame of its parity below rd_next and none at or above it.
    logic [1:0][SEQ_W-1:0] rd_gap;
    logic [1:0][SEQ_W-1:0] rd_distance;
    logic [SEQ_W-1:0] watch_distance;

    always_comb begin
      for (int p = 0; p < 2; p++) begin
        rd_gap[p] = seq_q - rd_q[p] + 1'b1;
        rd_distance[p] = rd_q[p] - boundary;
      end
    end

    assign watch_distance = watch_seq - boundary;

    for (genvar p = 0; p < 2; p++) begin : g_account
      always_comb begin
        if (proving) begin
          account_parity : assert (rd_q[p][0] == 1'(p));
          account_unread :
          assert (rd_gap[p] == SEQ_W'({unread[p], 1'b0}) ||
              rd_gap[p] == SEQ_W'({unread[p], 1'b1}));
        end
      end
    end

    always_comb begin
      if (proving) begin
        account_limit : assert (10'(unread[0]) + 10'(unread[1]) <= 10'(FRAMES_MAX));
        if (watch_live) begin
          account_watched :
          assert (watch_seq - rd_q[watch_pipe] < SEQ_W'({unread[watch_pipe], 1'b0}));
        end
        latch_follows_flip : assert (latch == (commit_state == COMMIT_LATCH));
        if (commit_state == COMMIT_WAIT || commit_state == COMMIT_RETIRE) begin
          boundary_held : assert (engine_boundary == boundary);
          committed_held : assert (commands.last_state == TXN_COMMITTED);
        end
        if (commit_state == COMMIT_LATCH) begin
          passed_idle : assert (pipe_passed == '0);
        end
        if (watch_live && watch_below) begin
          below_waits :
          assert (commit_state == COMMIT_WAIT && !pipe_passed[watch_pipe] &&
              watch_distance[SEQ_W-1] && (boundary - watch_seq <= seq_q - watch_seq));
        end
      end
    end

    // DRAIN RULE
    // No frame numbered below the boundary reads a bucket or a path once its commit is RETIRED.
    if (CHECK_DRAIN) begin : g_drain
      always_comb begin
        if (checking && watch_read && watch_below) begin
          drain_retired : assert (commands.last_state != TXN_RETIRED);
        end
      end
    end

    // BOUNDARY BOUND
    // Every frame completes its path read within LATENCY cycles of its numbering. The frames below
    // a boundary are numbered by the cycle of the flip, so both pipes have read them LATENCY cycles
    // after it. LATENCY is the specification's 200 cycles less the two of the registered
    // comparison, and leaves margin over the 144 cycles that the pipes give and the simulation
    // checker asserts.
    if (CHECK_BOUND) begin : g_bound
      logic [WAIT_W-1:0] waited;

      always_ff @(posedge clk) begin
        if (rst) begin
          waited <= '0;
        end else if (flip) begin
          waited <= WAIT_W'(1);
        end else if (commit_state == COMMIT_LATCH || commit_state == COMMIT_WAIT) begin
          if (waited != '1) begin
            waited <= waited + 1'b1;
          end
        end
      end

      always_comb begin
        if (!rst && commit_state == COMMIT_WAIT && waited > WAIT_W'(LATENCY)) begin
          for (int p = 0; p < 2; p++) begin
            assume (!rd_distance[p][SEQ_W-1]);
          end
        end
      end

      always_comb begin
        if (proving) begin
          if (commit_state == COMMIT_LATCH) begin
            wait_latch : assert (waited == WAIT_W'(1));
          end
          if (commit_state == COMMIT_WAIT) begin
            wait_started : assert (waited >= WAIT_W'(2));
            if (waited > WAIT_W'(LATENCY + 1)) begin
              wait_passing : assert (pipe_passed == '1);
            end
          end
        end
        if (checking && commit_state == COMMIT_WAIT) begin
          boundary_bound : assert (waited <= BOUND);
        end
      end
    end

    // ATOMICITY
    // The watched entry as each replica's RAM holds it. At a flip every write has landed, and
    // the old and new views are taken there. A frame numbered below the boundary must find the
    // old view in its pipe's replica, and a frame at or past it the new one.
    if (CHECK_ATOMIC) begin : g_atomic
      typedef struct packed {
        logic      hit;
        nhr_slot_t slot;
      } view_t;

      typedef struct packed {
        cal_ctrl_t       ctrl;
        nhr_slot_t [1:0] slot;
      } entry_t;

      function automatic view_t view_of(entry_t entry, logic epoch_tag);
        logic staged;
        view_t view;
        staged = entry.ctrl.pend && (entry.ctrl.tag == epoch_tag);
        view.hit = staged || entry.ctrl.live;
        view.slot = view.hit ? entry.slot[staged ? !entry.ctrl.sel : entry.ctrl.sel] : '0;
        return view;
      endfunction

      // Out-of-range indices are dropped by the replica, so the whole index is compared.
      function automatic entry_t apply_write(entry_t entry, nhr_wr_t write,
                                             logic [INDEX_W-1:0] index);
        entry_t next;
        next = entry;
        if (write.ctrl_we && (write.nh_index[NH_IDX_W-1:NIBBLE_W] ==
                              (NH_IDX_W - NIBBLE_W)'(index[INDEX_W-1:NIBBLE_W]))) begin
          next.ctrl = write.ctrl[index[NIBBLE_W-1:0]];
        end
        if (write.slot_we && (write.nh_index == NH_IDX_W'(index))) begin
          next.slot[write.slot_num] = write.slot;
        end
        return next;
      endfunction

      logic [WORD_W-1:0] watch_word;
      logic [NIBBLE_W-1:0] watch_nibble;

      assign watch_word = watch_index[INDEX_W-1:NIBBLE_W];
      assign watch_nibble = watch_index[NIBBLE_W-1:0];

      // Replica probes
      localparam int unsigned QUEUE_LEVEL_W = $clog2(WRITE_QUEUE_DEPTH + 1);

      cal_ctrl_word_t [1:0] ram_ctrl;
      nhr_slot_t [1:0][1:0] ram_slot;
      logic [1:0] access_ctrl_we;
      logic [1:0][1:0] access_slot_we;
      logic [1:0][INDEX_W-1:0] access_index;
      cal_ctrl_word_t [1:0] access_ctrl;
      nhr_slot_t [1:0] access_slot;
      logic [1:0][QUEUE_LEVEL_W-1:0] queue_count;
      logic [1:0] queue_rd_ptr;
      logic [1:0] queue_wr_ptr;
      nhr_wr_t [1:0][1:0] queue_store;

      for (genvar r = 0; r < 2; r++) begin : g_ram
        assign ram_ctrl[r] = g_replicas.g_replica[r].u_replica.u_ctrl.g_flops.store[watch_word];
        for (genvar n = 0; n < 2; n++) begin : g_slot
          assign ram_slot[r][n] =
              g_replicas.g_replica[r].u_replica.g_slot[n].u_slot.g_flops.store[watch_index];
          assign queue_store[r][n] =
              g_replicas.g_replica[r].u_replica.u_write_queue.store[n];
        end
        assign access_ctrl_we[r] = g_replicas.g_replica[r].u_replica.nh_access_ctrl_we;
        assign access_slot_we[r] = g_replicas.g_replica[r].u_replica.nh_access_slot_we;
        assign access_index[r] = g_replicas.g_replica[r].u_replica.nh_access_index;
        assign access_ctrl[r] = g_replicas.g_replica[r].u_replica.nh_access_ctrl;
        assign access_slot[r] = g_replicas.g_replica[r].u_replica.nh_access_slot;
        assign queue_count[r] = g_replicas.g_replica[r].u_replica.u_write_queue.count;
        assign queue_rd_ptr[r] = g_replicas.g_replica[r].u_replica.u_write_queue.rd_ptr;
        assign queue_wr_ptr[r] = g_replicas.g_replica[r].u_replica.u_write_queue.wr_ptr;
      end

      // Watched entry in each replica after each write still on its way: the RAM, then the
      // access stage, then the queue from its head.
      entry_t [1:0][3:0] chain;

      always_comb begin
        for (int r = 0; r < 2; r++) begin
          nhr_wr_t access_write;
          access_write = '0;
          access_write.nh_index = NH_IDX_W'(access_index[r]);
          access_write.ctrl_we = access_ctrl_we[r];
          access_write.ctrl = access_ctrl[r];
          access_write.slot_we = |access_slot_we[r];
          access_write.slot_num = access_slot_we[r][1];
          access_write.slot = access_slot[r];
          chain[r][0].ctrl = ram_ctrl[r][watch_nibble];
          chain[r][0].slot = ram_slot[r];
          chain[r][1] = apply_write(chain[r][0], access_write, watch_index);
          chain[r][2] = chain[r][1];
          chain[r][3] = chain[r][1];
          if (queue_count[r] != '0) begin
            chain[r][2] = apply_write(chain[r][1], queue_store[r][queue_rd_ptr[r]], watch_index);
            chain[r][3] = chain[r][2];
          end
          if (queue_count[r] == QUEUE_LEVEL_W'(2)) begin
            chain[r][3] = apply_write(chain[r][2], queue_store[r][!queue_rd_ptr[r]], watch_index);
          end
        end
      end

      // IMAGE
      // The watched entry as the engine has handed it to both replicas. Both take the same
      // writes in the same cycle. Slots are known once written, the control word once swept.
      entry_t image;
      logic ctrl_known;
      logic [1:0] slot_known;

      always_ff @(posedge clk) begin
        if (rst) begin
          ctrl_known <= 1'b0;
          slot_known <= '0;
        end else if (wr0.valid) begin
          image <= apply_write(image, wr0.wr, watch_index);
          if (wr0.wr.ctrl_we && (wr0.wr.nh_index[NH_IDX_W-1:NIBBLE_W] ==
                                 (NH_IDX_W - NIBBLE_W)'(watch_word))) begin
            ctrl_known <= 1'b1;
          end
          if (wr0.wr.slot_we && (wr0.wr.nh_index == NH_IDX_W'(watch_index))) begin
            slot_known[wr0.wr.slot_num] <= 1'b1;
          end
        end
      end

      // Slots that the selector or a pending stage points at have been written
      logic pointed_known;

      assign pointed_known = (!image.ctrl.live || slot_known[image.ctrl.sel]) &&
          (!image.ctrl.pend || slot_known[!image.ctrl.sel]);

      // VIEWS AT THE FLIP
      view_t [1:0] old_view;
      view_t [1:0] new_view;
      view_t found;
      view_t expected;

      // Before the first commit every entry misses, as the sweep leaves it.
      always_ff @(posedge clk) begin
        if (rst) begin
          old_view <= '0;
          new_view <= '0;
        end else if (flip) begin
          for (int r = 0; r < 2; r++) begin
            old_view[r] <= view_of(chain[r][0], epoch.tag);
            new_view[r] <= view_of(chain[r][0], !epoch.tag);
          end
        end
      end

      assign found = view_of(chain[watch_pipe][0], watch_epoch);
      // In the cycle after the flip every frame still to read was numbered before the boundary.
      assign expected = (watch_below || latch) ? old_view[watch_pipe] : new_view[watch_pipe];

      always_comb begin
        if (checking && watch_read) begin
          commit_atomic : assert (found == expected);
        end
      end

      // INVARIANTS OF THE REPLICAS
      for (genvar r = 0; r < 2; r++) begin : g_replica_invariants
        always_comb begin
          if (proving) begin
            queue_bound : assert (queue_count[r] <= QUEUE_LEVEL_W'(WRITE_QUEUE_DEPTH));
            queue_pointers :
            assert (queue_wr_ptr[r] == (queue_rd_ptr[r] ^ (queue_count[r] == QUEUE_LEVEL_W'(1))));
            if (ctrl_known) begin
              image_ctrl_in_replica : assert (chain[r][3].ctrl == image.ctrl);
            end
          end
        end

        for (genvar n = 0; n < 2; n++) begin : g_slot
          always_comb begin
            if (proving && slot_known[n]) begin
              image_slot_in_replica : assert (chain[r][3].slot[n] == image.slot[n]);
            end
          end
        end

        // No write on its way changes what the committed epoch finds, and none is on its way
        // while the old epoch can still read.
        for (genvar k = 0; k < 4; k++) begin : g_chain
          always_comb begin
            if (proving && !sweeping) begin
              new_view_kept : assert (view_of(chain[r][k], epoch.tag) == new_view[r]);
              if (commit_state == COMMIT_LATCH || commit_state == COMMIT_WAIT) begin
                old_view_kept : assert (view_of(chain[r][k], !epoch.tag) == old_view[r]);
              end
            end
          end
        end
      end

      // INVARIANTS OF THE ENGINE
      always_comb begin
        if (proving) begin
          sweep_image :
          assert (!sweeping ? ctrl_known :
              (slot_known == '0 && (!ctrl_known || image.ctrl == '0)));
          if (!sweeping) begin
            image_pointed_known : assert (pointed_known);
          end
          if (rmw_state == RMW_SWEEP) begin
            sweep_ahead : assert (ctrl_known == (watch_word < rmw_sweep_word));
          end
          if (rmw_state == RMW_DRAIN) begin
            sweep_drained : assert (ctrl_known);
          end
          if (sweeping) begin
            sweep_alone :
            assert (seq_state == SEQ_SWEEP && commit_state == COMMIT_IDLE &&
                pass_state == PASS_IDLE && !commit_ready &&
                (rmw_state == RMW_SWEEP || rmw_state == RMW_DRAIN) &&
                old_view == '0 && new_view == '0);
          end
          if (ctrl_known) begin
            shadow_matches : assert (shadow_word[watch_nibble] == image.ctrl);
          end
          if ((rmw_state == RMW_MODIFY || rmw_state == RMW_WRITE) &&
              (rmw_index[INDEX_W-1:NIBBLE_W] == watch_word) && ctrl_known) begin
            shadow_read_matches : assert (shadow_rdata[watch_nibble] == image.ctrl);
          end
          if (rmw_state == RMW_WRITE) begin
            write_held :
            assert (pending_ctrl == rmw_new_word && pending_index == ILM_IDX_W'(rmw_index) &&
                pending_slot_num == !rmw_new_ctrl.sel &&
                pending_slot_we == (rmw_op == RMW_OP_STAGE) && pending_ctrl_we &&
                pending_slot == rmw_slot && pending_write == rmw_write_needed);
          end
          if (rmw_state == RMW_MODIFY || rmw_state == RMW_WRITE) begin
            rmw_before_commit : assert (!commit_ready);
          end
          if (pass_state != PASS_IDLE) begin
            pass_owner :
            assert (pass_abort ? (seq_state == SEQ_ABORT) : (commit_state == COMMIT_RETIRE));
          end
          if (commit_ready) begin
            commit_quiet :
            assert (seq_state == SEQ_COMMIT && commit_state == COMMIT_IDLE &&
                rmw_state == RMW_IDLE && pass_state == PASS_IDLE && wr0.idle && wr1.idle);
          end
          if (commit_state == COMMIT_LATCH || commit_state == COMMIT_WAIT) begin
            boundary_quiet :
            assert (rmw_state == RMW_IDLE && pass_state == PASS_IDLE && !commit_ready);
          end
        end
      end

      if (SWEEP_LOCKSTEP) begin : g_lockstep
        always_comb begin
          if (proving) begin
            sweep_lockstep :
            assert (port_sweep_run == (rmw_state == RMW_SWEEP) &&
                port_sweep_drain == (rmw_state == RMW_DRAIN) &&
                (!port_sweep_run || port_sweep_word == rmw_sweep_word));
          end
        end
      end

      // INVARIANTS OF THE WATCHED FRAME
      // A frame below the boundary carries the old tag, every other frame the committed one.
      always_comb begin
        if (proving && watch_live) begin
          watch_epoch_held : assert ((watch_epoch != epoch.tag) == (watch_below || latch));
        end
      end

      // Reach: a frame below a boundary reads old content that differs from the new, and a frame
      // past it reads the new content.
      always_comb begin
        if (checking) begin
          cover_flip : cover (flip);
        end
        if (checking && watch_read && old_view[watch_pipe] != new_view[watch_pipe]) begin
          cover_read_old : cover (watch_below);
          cover_read_new : cover (!watch_below && !latch);
        end
      end
    end
  end else begin : g_prot
    cal_nhr_prot_if prot ();
    cal_nhr_wr_if wr ();

    // PROTECTION STATE
    cal_nhr_prot u_prot (
        .clk       (clk),
        .rst       (rst),
        .prot_valid(event_valid),
        .prot_group(event_group),
        .prot      (prot.prot)
    );

    assign prot.cmd_valid    = prot_cmd_valid;
    assign prot.cmd_up       = prot_cmd_up;
    assign prot.cmd_group    = prot_cmd_group;
    assign prot.clear_valid  = clear_valid;
    assign prot.clear_window = clear_window;
    assign prot.clear_mask   = clear_mask;

    // PIPE
    // Requests, table writes and the sweep are free, so every table content and frame mix occurs.
    logic rd_next;
    logic res_valid;
    nhr_result_t res;

    assign wr.valid = pipe_wr_valid;
    assign wr.wr    = pipe_wr;
    assign wr.sweep = pipe_wr_sweep;

    cal_nhr_pipe #(
        .NH_ENTRIES(NH_ENTRIES),
        .BUCKETS   (BUCKETS),
        .PATHS     (PATHS),
        .PIPE      (1'b0)
    ) u_pipe (
        .clk      (clk),
        .rst      (rst),
        .req_valid(req_valid),
        .req      (req),
        .wr       (wr.ram),
        .down     (prot.down),
        .rd_next  (),
        .res_valid(res_valid),
        .res      (res),
        .res_pop  (1'b1)
    );

    // WATCHED GROUP
    // An event or a DOWN at the port in cycle t holds the group down for every frame whose select
    // stage is at t + 2 or later, until an UP has been taken.
    logic hit_event;
    logic hit_down;
    logic up_taken;
    logic held;  // set from the cycle after the event
    logic required;  // set from the second cycle after it

    always_comb begin
      hit_event = 1'b0;
      for (int l = 0; l < PROT_LANES; l++) begin
        hit_event |= event_valid[l] && (event_group[l] == watch_group);
      end
    end

    assign hit_down = prot_cmd_valid && !prot_cmd_up && (prot_cmd_group == watch_group);
    assign up_taken = prot_cmd_valid && prot_cmd_up && (prot_cmd_group == watch_group) &&
        !prot.cmd_refused;

    always_ff @(posedge clk) begin
      if (rst) begin
        held     <= 1'b1;
        required <= 1'b1;
      end else begin
        held     <= hit_event || hit_down || (held && !up_taken);
        required <= held;
      end
    end

    logic selecting;
    logic on_primary;

    assign selecting = u_pipe.path_valid[2] && (u_pipe.path_last.cause == NCAUSE_NONE);
    assign on_primary = (u_pipe.result.cause == NCAUSE_NONE) && !u_pipe.result.backup &&
        (u_pipe.path.primary.group == watch_group);

    always_comb begin
      if (proving) begin
        held_down : assert (!held || u_prot.down_state[watch_group]);
        required_down : assert (!required || prot.down[watch_group]);
      end
      if (checking) begin
        if (selecting) begin
          prot_select : assert (!(required && on_primary));
        end
      end
    end
  end

endmodule
