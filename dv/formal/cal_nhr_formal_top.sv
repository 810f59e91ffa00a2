// Proof harness of the resolver's transaction rules and protection select.
module cal_nhr_formal_top
  import cal_pkg::*;
  import cal_nhr_pkg::*;
#(
    parameter int unsigned NH_ENTRIES  = 16,
    parameter int unsigned BUCKETS     = 2,
    parameter int unsigned PATHS       = 2,
    parameter int unsigned LATENCY     = 144,  // numbering to completed path read, assumed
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

  // Commit unit states, as encoded in cal_update_commit
  localparam logic [1:0] COMMIT_LATCH = 2'd1;
  localparam logic [1:0] COMMIT_WAIT = 2'd2;
  localparam logic [1:0] COMMIT_RETIRE = 2'd3;

  // RESET
  // The run starts in reset, and reset may come again in any later cycle.
  logic first_cycle = 1'b1;
  logic started = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst) begin
      started <= 1'b1;
    end
  end

  always_comb begin
    if (first_cycle) begin
      assume (rst);
    end
  end

  assign checking = started && !rst;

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
        latch <= u_update.flip;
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

    // ENGINE PROBES
    logic [1:0] commit_state;
    logic [SEQ_W-1:0] engine_boundary;
    logic [1:0] pipe_passed;

    assign commit_state = u_update.u_commit.state;
    assign engine_boundary = u_update.u_commit.boundary;
    assign pipe_passed = u_update.u_commit.pipe_passed;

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
    // after it.
    if (CHECK_BOUND) begin : g_bound
      logic [WAIT_W-1:0] waited;

      always_ff @(posedge clk) begin
        if (rst) begin
          waited <= '0;
        end else if (u_update.flip) begin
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

      function automatic view_t entry_view(cal_ctrl_word_t ctrl, nhr_slot_t [1:0] slots,
                                           logic [NIBBLE_W-1:0] nibble, logic epoch_tag);
        cal_ctrl_t entry;
        logic staged;
        view_t view;
        entry = ctrl[nibble];
        staged = entry.pend && (entry.tag == epoch_tag);
        view.hit = staged || entry.live;
        view.slot = view.hit ? slots[staged ? !entry.sel : entry.sel] : '0;
        return view;
      endfunction

      cal_ctrl_word_t [1:0] ram_ctrl;
      nhr_slot_t [1:0][1:0] ram_slot;
      view_t [1:0] old_view;
      view_t [1:0] new_view;
      view_t [1:0] now_old;
      view_t [1:0] now_new;
      view_t found;
      view_t expected;

      logic [INDEX_W-NIBBLE_W-1:0] watch_word;

      assign watch_word = watch_index[INDEX_W-1:NIBBLE_W];

      for (genvar r = 0; r < 2; r++) begin : g_ram
        assign ram_ctrl[r] = g_replicas.g_replica[r].u_replica.u_ctrl.g_flops.store[watch_word];
        for (genvar n = 0; n < 2; n++) begin : g_slot
          assign ram_slot[r][n] =
              g_replicas.g_replica[r].u_replica.g_slot[n].u_slot.g_flops.store[watch_index];
        end
      end

      always_comb begin
        for (int r = 0; r < 2; r++) begin
          now_old[r] = entry_view(ram_ctrl[r], ram_slot[r], watch_index[NIBBLE_W-1:0], epoch.tag);
          now_new[r] = entry_view(ram_ctrl[r], ram_slot[r], watch_index[NIBBLE_W-1:0], !epoch.tag);
        end
      end

      // Before the first commit every entry misses, as the sweep leaves it.
      always_ff @(posedge clk) begin
        if (rst) begin
          old_view <= '0;
          new_view <= '0;
        end else if (u_update.flip) begin
          old_view <= now_old;
          new_view <= now_new;
        end
      end

      assign found = entry_view(ram_ctrl[watch_pipe], ram_slot[watch_pipe],
                                watch_index[NIBBLE_W-1:0], watch_epoch);
      // In the cycle after the flip every frame still to read was numbered before the boundary.
      assign expected = (watch_below || latch) ? old_view[watch_pipe] : new_view[watch_pipe];

      always_comb begin
        if (checking && watch_read) begin
          commit_atomic : assert (found == expected);
        end
      end

      // Reach: a frame below a boundary reads old content that differs from the new, and a frame
      // past it reads the new content.
      always_comb begin
        if (checking) begin
          cover_flip : cover (u_update.flip);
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
