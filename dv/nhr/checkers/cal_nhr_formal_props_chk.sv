// Bound checker of the resolver's proved transaction and protection properties.
module cal_nhr_formal_props_chk
  import cal_pkg::*;
  import cal_nhr_pkg::*;
#(
    parameter int unsigned NH_ENTRIES = 16384,
    parameter int unsigned LATENCY    = 144,  // numbering to completed path read
    parameter int unsigned BOUND      = 200   // flip to the boundary passing
) (
    input logic clk,
    input logic rst,

    // UPDATE ENGINE
    input logic                 flip,
    input logic                 tag,
    input logic [SEQ_W-1:0]     seq_next,
    input logic [1:0]           commit_state,
    input cal_txn_state_e       last_state,
    input logic [SEQ_W-1:0]     last_boundary,
    input logic                 wr_valid,
    input nhr_wr_t              wr,

    // PIPES
    input logic        [1:0]            key_pop,
    input logic        [1:0][NH_W-1:0]  key_nh,
    input logic        [1:0]            nh_done,       // slot select of a frame
    input logic        [1:0][SEQ_W-1:0] nh_seq,
    input logic        [1:0]            nh_epoch,
    input nhr_cause_e  [1:0]            nh_cause,
    input logic        [1:0]            entry_hit,
    input nhr_slot_t   [1:0]            slot,
    input logic        [1:0]            bucket_read,
    input logic        [1:0][SEQ_W-1:0] bucket_seq,
    input logic        [1:0]            path_read,
    input logic        [1:0][SEQ_W-1:0] path_seq,
    input logic        [1:0]            path_done,
    input logic        [1:0][SEQ_W-1:0] path_done_seq,
    input logic        [1:0][SEQ_W-1:0] rd_next,
    input logic        [1:0]            selecting,     // protection select of a frame that reads
    input nhr_result_t [1:0]            result,
    input logic        [1:0][GROUP_W-1:0] primary_group,

    // PROTECTION
    input logic [PROT_LANES-1:0]              event_valid,
    input logic [PROT_LANES-1:0][GROUP_W-1:0] event_group,
    input logic                               cmd_valid,
    input logic                               cmd_up,
    input logic [GROUP_W-1:0]                 cmd_group,
    input logic                               cmd_refused
);

  localparam int unsigned INDEX_W = $clog2(NH_ENTRIES);
  localparam int unsigned NIBBLE_W = $clog2(CTRL_PER_WORD);
  localparam int unsigned CTRL_WORDS = NH_ENTRIES / CTRL_PER_WORD;
  localparam int unsigned AGE_SLOTS = 256;  // above the frames a resolver holds
  localparam logic [1:0] COMMIT_RETIRE = 2'd3;

  typedef struct packed {
    logic      hit;
    nhr_slot_t slot;
  } view_t;

  // NH IMAGE
  // Both replicas take the same writes, and at a flip every write has landed in both.
  cal_ctrl_word_t image_ctrl[CTRL_WORDS];
  nhr_slot_t image_slot[NH_ENTRIES][2];
  view_t old_view[NH_ENTRIES];
  view_t new_view[NH_ENTRIES];

  function automatic view_t image_view(int unsigned index, logic epoch_tag);
    cal_ctrl_t entry;
    logic staged;
    view_t view;
    entry = image_ctrl[index/CTRL_PER_WORD][index%CTRL_PER_WORD];
    staged = entry.pend && (entry.tag == epoch_tag);
    view.hit = staged || entry.live;
    view.slot = view.hit ? image_slot[index][staged ? !entry.sel : entry.sel] : '0;
    return view;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int e = 0; e < NH_ENTRIES; e++) begin
        old_view[e] <= '0;
        new_view[e] <= '0;
      end
    end else if (flip) begin
      for (int e = 0; e < NH_ENTRIES; e++) begin
        old_view[e] <= image_view(e, tag);
        new_view[e] <= image_view(e, !tag);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid && (32'(wr.nh_index) < NH_ENTRIES)) begin
      if (wr.ctrl_we) begin
        image_ctrl[wr.nh_index[INDEX_W-1:NIBBLE_W]] <= wr.ctrl;
      end
      if (wr.slot_we) begin
        image_slot[wr.nh_index[INDEX_W-1:0]][wr.slot_num] <= wr.slot;
      end
    end
  end

  // BOUNDARY
  // The boundary is taken here in the cycle after the flip, so frames at their select stage in
  // that cycle count as below it.
  logic latched;
  logic [SEQ_W-1:0] boundary;

  always_ff @(posedge clk) begin
    if (rst) begin
      latched <= 1'b1;
    end else if (flip) begin
      latched <= 1'b0;
    end else if (!latched) begin
      latched  <= 1'b1;
      boundary <= seq_next;
    end
  end

  function automatic logic below(logic [SEQ_W-1:0] seq, logic [SEQ_W-1:0] limit);
    logic [SEQ_W-1:0] distance;
    distance = seq - limit;
    return distance[SEQ_W-1];
  endfunction

  // FRAME AGES
  // Numbering cycle of each frame in flight, for the latency the bound relies on
  logic [31:0] cycle;
  logic [31:0] numbered_at[AGE_SLOTS];
  logic [SEQ_W-1:0] seq_before;

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle      <= '0;
      seq_before <= '0;
    end else begin
      cycle      <= cycle + 1'b1;
      seq_before <= seq_next;
      for (int j = 0; j < 3; j++) begin
        if (SEQ_W'(j) < seq_next - seq_before) begin
          numbered_at[8'(seq_before + SEQ_W'(j))] <= cycle - 1'b1;
        end
      end
    end
  end

  // PROTECTION MODEL
  // An event or a DOWN in cycle t holds the group down for every select stage at t + 2 or later,
  // until an UP is taken. Every group is down after reset.
  logic [GROUPS-1:0] held;
  logic [GROUPS-1:0] required;

  always_ff @(posedge clk) begin
    if (rst) begin
      held     <= '1;
      required <= '1;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        logic hit;
        hit = cmd_valid && (cmd_group == GROUP_W'(g)) && !cmd_up;
        for (int l = 0; l < PROT_LANES; l++) begin
          hit |= event_valid[l] && (event_group[l] == GROUP_W'(g));
        end
        held[g] <= hit || (held[g] &&
            !(cmd_valid && cmd_up && !cmd_refused && (cmd_group == GROUP_W'(g))));
      end
      required <= held;
    end
  end

  // PER PIPE
  for (genvar p = 0; p < 2; p++) begin : g_pipe
    logic [2:0][NH_W-1:0] nh_index;  // follows the frame from the key pop to its slot select
    view_t found;
    view_t expected;

    always_ff @(posedge clk) begin
      nh_index <= {nh_index[1:0], key_nh[p]};
    end

    always_comb begin
      found.hit  = entry_hit[p];
      found.slot = entry_hit[p] ? slot[p] : '0;
      if (!latched || below(nh_seq[p], boundary)) begin
        expected = old_view[nh_index[2][INDEX_W-1:0]];
      end else begin
        expected = new_view[nh_index[2][INDEX_W-1:0]];
      end
    end

    // Atomicity and order
    commit_atomic :
    assert property (@(posedge clk) disable iff (rst)
        nh_done[p] && (nh_cause[p] == NCAUSE_NONE) && $past(key_pop[p], 3) |-> found == expected)
    else $error("pipe %0d frame %0h read entry %0h unlike its number", p, nh_seq[p], nh_index[2]);

    // Drain, and the progress report it rests on
    drain_bucket :
    assert property (@(posedge clk) disable iff (rst)
        bucket_read[p] |-> !(last_state == TXN_RETIRED && below(bucket_seq[p], last_boundary)))
    else $error("pipe %0d frame %0h read a bucket after its commit retired", p, bucket_seq[p]);

    drain_path :
    assert property (@(posedge clk) disable iff (rst)
        path_read[p] |-> !(last_state == TXN_RETIRED && below(path_seq[p], last_boundary)))
    else $error("pipe %0d frame %0h read a path after its commit retired", p, path_seq[p]);

    read_before_progress :
    assert property (@(posedge clk) disable iff (rst)
        (bucket_read[p] |-> !below(bucket_seq[p], rd_next[p])) and
        (path_read[p] |-> !below(path_seq[p], rd_next[p])))
    else $error("pipe %0d read a table for a frame below rd_next", p);

    // Latency assumed by the boundary bound
    read_latency :
    assert property (@(posedge clk) disable iff (rst)
        path_done[p] |-> cycle - numbered_at[8'(path_done_seq[p])] <= LATENCY)
    else $error("pipe %0d frame %0h took more than %0d cycles to its path read", p,
                path_done_seq[p], LATENCY);

    // Protection
    prot_select :
    assert property (@(posedge clk) disable iff (rst)
        selecting[p] && (result[p].cause == NCAUSE_NONE) && !result[p].backup |->
        !required[primary_group[p]])
    else $error("pipe %0d frame %0h used primary group %0d while it was down", p, result[p].seq,
                primary_group[p]);
  end

  // COVER
  // A pipe holds frames from their numbering to their path read.
  logic [1:0] in_flight;
  logic plain_live;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      in_flight[p] = below(rd_next[p], seq_next);
    end
  end

  assign plain_live = wr_valid &&
      (wr.bucket_we && wr.bucket.valid || wr.path_we && wr.path.primary.valid);

  c_commit_in_flight :
  cover property (@(posedge clk) disable iff (rst) flip && (&in_flight));

  c_event_in_flight :
  cover property (@(posedge clk) disable iff (rst) (|event_valid) && (&in_flight));

  c_plain_in_flight :
  cover property (@(posedge clk) disable iff (rst) plain_live && (&in_flight));

  c_backup :
  cover property (@(posedge clk) disable iff (rst)
      selecting[0] && result[0].backup || selecting[1] && result[1].backup);

  // Boundary bound
  boundary_bound :
  assert property (@(posedge clk) disable iff (rst)
      flip |-> ##[1:BOUND] (commit_state == COMMIT_RETIRE))
  else $error("the boundary did not pass within %0d cycles of the flip", BOUND);

endmodule
