// Proof harness around the lookup scheduler, both ILM replicas and the update engine.
module cal_formal_top
  import cal_pkg::*;
  import cal_update_states_pkg::*;
#(
    parameter int unsigned ILM_ENTRIES    = 16,
    parameter bit          RTL_ENGINE     = 1'b1,
    parameter bit          CHECK_ORDER    = 1'b1,
    parameter bit          CHECK_PROGRESS = 1'b1,
    parameter bit          CHECK_COMMIT   = 1'b1,
    parameter bit          CHECK_ATOMIC   = 1'b1,
    parameter bit          CHECK_OPS      = 1'b1,
    parameter bit          CHECK_FIFO     = 1'b1,
    parameter bit          DEFINED_OPS    = 1'b1   // STAGE carries operations 0 to 4 only
) (
    input logic clk,
    input logic rst,

    // INGRESS ROLE
    input logic      [1:0] emit,  // emit[1] counts only with emit[0]
    input cal_desc_t [1:0] frame, // seq, epoch and base are replaced

    // SOFTWARE ROLE
    input logic     cmd_push,
    input cal_cmd_t cmd_word,
    input logic     cmd_refuse, // the registers refuse a push while ERR_PUSH_FULL is set

    // EDITOR ROLE
    input logic [1:0] pop,

    // MODEL ENGINE
    input logic                      model_write,
    input cal_ilm_wr_t               model_word,
    input logic                      model_sweep,
    input logic                      model_tag,
    input logic        [LABEL_W-1:0] model_base,

    // WATCHED NUMBER AND ENTRY, held for the whole run
    input logic [              SEQ_W-1:0] watch_seq,
    input logic [$clog2(ILM_ENTRIES)-1:0] watch_index,
    input logic [                    7:0] watch_push
);

  localparam int unsigned INDEX_W = $clog2(ILM_ENTRIES);
  localparam int unsigned NIBBLE_W = $clog2(CTRL_PER_WORD);
  localparam int unsigned CREDIT_W = $clog2(KEY_FIFO_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(MAX_IN_FLIGHT + 1);
  localparam logic [SEQ_W-1:0] PIPE_STRIDE = SEQ_W'(2);
  // A frame meets at most one forced write slot at the key FIFO head and is answered four cycles
  // after the replica takes it, so a pipe that holds frames never goes longer than this without
  // an answer.
  localparam int unsigned RSP_GAP_MAX = 6;
  localparam int unsigned GAP_W = 4;

  cal_desc_if descriptors ();
  cal_lookup_if lookup0 ();
  cal_lookup_if lookup1 ();
  cal_result_if result ();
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

  // WATCHED NUMBER AND ENTRY
  logic [  SEQ_W-1:0] watch_seq_q;
  logic [INDEX_W-1:0] watch_index_q;
  logic [        7:0] watch_push_q;

  always_ff @(posedge clk) begin
    watch_seq_q   <= watch_seq;
    watch_index_q <= watch_index;
    watch_push_q  <= watch_push;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (watch_seq == watch_seq_q);
      assume (watch_index == watch_index_q);
      assume (watch_push == watch_push_q);
    end
  end

  // UNITS
  cal_lookup_sched #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_sched (
      .clk    (clk),
      .rst    (rst),
      .desc   (descriptors.snk),
      .lookup0(lookup0.pipe),
      .lookup1(lookup1.pipe),
      .result (result.src),
      .epoch  (epoch.sched)
  );

  cal_ilm_replica #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_ilm0 (
      .clk   (clk),
      .rst   (rst),
      .lookup(lookup0.ram),
      .wr    (ilm_wr0.ram)
  );

  cal_ilm_replica #(
      .ILM_ENTRIES(ILM_ENTRIES)
  ) u_ilm1 (
      .clk   (clk),
      .rst   (rst),
      .lookup(lookup1.ram),
      .wr    (ilm_wr1.ram)
  );

  if (RTL_ENGINE) begin : g_engine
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

    // SOFTWARE ROLE
    // A push while the FIFO is full is refused, and any other push may be refused as well, as the
    // registers do while ERR_PUSH_FULL is set. A refused push reaches the engine as refused alone.
    assign commands.push    = cmd_push && !cmd_refuse && !commands.full && !rst;
    assign commands.cmd     = cmd_word;
    assign commands.refused = cmd_push && (cmd_refuse || commands.full) && !rst;

    always_comb begin
      assume (cmd_word.reserved == '0);
      if (DEFINED_OPS) begin
        assume (cmd_word.op <= OP_SWAP_PUSH2);
      end
    end
  end else begin : g_model
    cal_formal_writer #(
        .ILM_ENTRIES(ILM_ENTRIES),
        .CLEAR      (CHECK_OPS)
    ) u_writer (
        .clk  (clk),
        .rst  (rst),
        .write(model_write),
        .word (model_word),
        .sweep(model_sweep),
        .tag  (model_tag),
        .base (model_base),
        .wr0  (ilm_wr0.eng),
        .wr1  (ilm_wr1.eng),
        .epoch(epoch.eng)
    );
  end

  // INGRESS ROLE
  // Numbers are bound in order, two a cycle at most, with the tag and base of the emission cycle.
  logic [SEQ_W-1:0] seq_next;
  logic [1:0] emit_valid;
  logic [1:0] emit_count;
  logic [PIPES-1:0] to_pipe;  // descriptors for each pipe this cycle, one at most
  logic [PIPES-1:0][CREDIT_W-1:0] keys_held;
  logic [FLIGHT_W-1:0] in_flight;

  assign emit_valid = rst ? 2'b00 : {emit[1] && emit[0], emit[0]};
  assign emit_count = 2'(emit_valid[0]) + 2'(emit_valid[1]);

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      descriptors.desc[d]       = frame[d];
      descriptors.desc[d].seq   = seq_next + SEQ_W'(d);
      descriptors.desc[d].epoch = epoch.tag;
      descriptors.desc[d].base  = epoch.base;
    end
    descriptors.valid = emit_valid;
    for (int p = 0; p < PIPES; p++) begin
      to_pipe[p] = (emit_valid[0] && (seq_next[0] == p[0])) ||
          (emit_valid[1] && (seq_next[0] != p[0]));
    end
  end

  assign epoch.seq_next = seq_next;

  always_ff @(posedge clk) begin
    if (rst) begin
      seq_next  <= '0;
      keys_held <= '0;
      in_flight <= '0;
    end else begin
      seq_next <= seq_next + SEQ_W'(emit_count);
      for (int p = 0; p < PIPES; p++) begin
        keys_held[p] <= keys_held[p] + CREDIT_W'(to_pipe[p]) -
            CREDIT_W'(descriptors.key_release[p]);
      end
      in_flight <= in_flight + FLIGHT_W'(emit_count) - FLIGHT_W'(descriptors.frame_release);
    end
  end

  // Admission reserves a key FIFO place and counts the frame in flight
  always_comb begin
    if (!rst) begin
      for (int p = 0; p < PIPES; p++) begin
        assume (!to_pipe[p] || (keys_held[p] < CREDIT_W'(KEY_FIFO_DEPTH)));
      end
      assume (in_flight + FLIGHT_W'(emit_count) <= FLIGHT_W'(MAX_IN_FLIGHT));
      for (int d = 0; d < 2; d++) begin
        assume (frame[d].cause inside {CAUSE_NONE, CAUSE_TRUNCATED, CAUSE_TAG_DEPTH,
                                       CAUSE_NOT_MPLS, CAUSE_STACK_DEPTH});
      end
    end
  end

  // EDITOR ROLE
  assign result.pop = pop;

  always_comb begin
    assume (!pop[1] || pop[0]);
    assume ((pop & ~result.valid) == '0);
  end

  // ORDER
  logic [SEQ_W-1:0] taken_next;  // number the editor takes next
  logic [PIPES-1:0][SEQ_W-1:0] rsp_next;  // number each replica answers next
  logic [PIPES-1:0][SEQ_W-1:0] leave_next;  // number each pipe hands on next
  logic [PIPES-1:0][SEQ_W-1:0] waiting;  // frames of the pipe not yet answered
  logic [PIPES-1:0][GAP_W-1:0] rsp_gap;
  logic [PIPES-1:0] rsp_valid;
  cal_lookup_rsp_t [PIPES-1:0] rsp;
  logic [PIPES-1:0][SEQ_W-1:0] rsp_seq;
  logic [PIPES-1:0] blocked;
  logic [PIPES-1:0] blocked_q;
  logic [1:0] taken;

  assign rsp_valid[0] = lookup0.rsp_valid;
  assign rsp_valid[1] = lookup1.rsp_valid;
  assign rsp[0] = lookup0.rsp;
  assign rsp[1] = lookup1.rsp;
  assign blocked[0] = lookup0.req_valid && !lookup0.req_ready;
  assign blocked[1] = lookup1.req_valid && !lookup1.req_ready;
  assign taken = pop & result.valid;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      rsp_seq[p] = rsp[p].seq;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_next <= '0;
      blocked_q  <= '0;
      for (int p = 0; p < PIPES; p++) begin
        rsp_next[p]   <= SEQ_W'(p);
        leave_next[p] <= SEQ_W'(p);
        waiting[p]    <= '0;
        rsp_gap[p]    <= '0;
      end
    end else begin
      taken_next <= taken_next + SEQ_W'(taken[0]) + SEQ_W'(taken[1]);
      blocked_q  <= blocked;
      for (int p = 0; p < PIPES; p++) begin
        if (rsp_valid[p]) begin
          rsp_next[p] <= rsp_next[p] + PIPE_STRIDE;
        end
        if (u_sched.res_pop[p]) begin
          leave_next[p] <= leave_next[p] + PIPE_STRIDE;
        end
        waiting[p] <= waiting[p] + SEQ_W'(to_pipe[p]) - SEQ_W'(rsp_valid[p]);
        if (rsp_valid[p] || (waiting[p] == '0)) begin
          rsp_gap[p] <= '0;
        end else begin
          rsp_gap[p] <= rsp_gap[p] + 1'b1;
        end
      end
    end
  end

  // The watched number stands for every number, so each check below covers all of them.
  if (CHECK_ORDER) begin : g_order
    for (genvar p = 0; p < PIPES; p++) begin : g_pipe
      always_comb begin
        if (checking) begin
          if (rsp_valid[p] && (rsp_next[p] == watch_seq)) begin
            order_replica : assert (rsp_seq[p] == watch_seq);
          end
          if (u_sched.res_valid[p] && (leave_next[p] == watch_seq)) begin
            order_pipe : assert (u_sched.res[p].seq == watch_seq);
          end
        end
      end
    end

    always_comb begin
      if (checking) begin
        if (result.valid[0] && (taken_next == watch_seq)) begin
          order_merge_first : assert (result.res[0].seq == watch_seq);
        end
        if (result.valid[1] && (taken_next + 1'b1 == watch_seq)) begin
          order_merge_second : assert (result.res[1].seq == watch_seq);
        end
      end
    end
  end

  // PROGRESS
  if (CHECK_PROGRESS) begin : g_progress
    for (genvar p = 0; p < PIPES; p++) begin : g_pipe
      always_comb begin
        if (checking) begin
          progress_request : assert (!(blocked[p] && blocked_q[p]));
          progress_answer : assert (rsp_gap[p] <= GAP_W'(RSP_GAP_MAX));
        end
      end
    end
  end

  // ORDER INVARIANTS
  // Each stage of a pipe holds consecutive numbers of the pipe's parity, oldest first: result
  // FIFO output queue, RAM read in flight, result FIFO RAM, response, read data, macro and
  // address stages, key FIFO, descriptor register. The watched number is checked wherever it
  // sits, which keeps the induction to one RAM word per FIFO instead of every word.
  localparam int unsigned KEY_W = $bits(cal_lookup_req_t) + $bits(cal_cause_e) + $bits(cal_hdr_t);
  localparam int unsigned RESULT_W = $bits(cal_result_t);
  localparam int unsigned MACRO_WIDTH = 34;
  localparam int unsigned RESULT_COLS = (RESULT_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned KEY_AW = $clog2(KEY_FIFO_DEPTH);
  localparam int unsigned KEY_LEVEL_W = $clog2(KEY_FIFO_DEPTH + 1);
  localparam int unsigned RESULT_AW = $clog2(RESULT_FIFO_DEPTH);
  localparam int unsigned RESULT_LEVEL_W = $clog2(RESULT_FIFO_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned BANK_AW = RESULT_AW - 1;
  localparam int unsigned HELD_W = 10;  // frames one pipe can hold, with room to spare

  // Probes into the pipes and replicas
  logic [PIPES-1:0] in_valid;
  logic [PIPES-1:0][SEQ_W-1:0] in_seq;
  logic [PIPES-1:0][KEY_LEVEL_W-1:0] key_count;
  logic [PIPES-1:0][KEY_AW-1:0] key_rd_ptr;
  logic [PIPES-1:0][KEY_AW-1:0] key_wr_ptr;
  logic [PIPES-1:0][KEY_AW-1:0] key_at;
  logic [PIPES-1:0][SEQ_W-1:0] key_seq_at;
  logic [PIPES-1:0] access_valid;
  logic [PIPES-1:0][SEQ_W-1:0] access_seq;
  logic [PIPES-1:0] macro_valid;
  logic [PIPES-1:0][SEQ_W-1:0] macro_seq;
  logic [PIPES-1:0] data_valid;
  logic [PIPES-1:0][SEQ_W-1:0] data_seq;
  logic [PIPES-1:0][RESULT_LEVEL_W-1:0] result_count;
  logic [PIPES-1:0][RESULT_LEVEL_W-1:0] ram_count;
  logic [PIPES-1:0][1:0] out_count;
  logic [PIPES-1:0] read_pending;
  logic [PIPES-1:0][RESULT_AW-1:0] ram_rd_ptr;
  logic [PIPES-1:0][RESULT_AW-1:0] ram_wr_ptr;
  logic [PIPES-1:0][SEQ_W-1:0] ram_rdata_seq;
  logic [PIPES-1:0][RESULT_AW-1:0] ram_at;
  logic [PIPES-1:0][SEQ_W-1:0] ram_seq_at;
  logic [PIPES-1:0][1:0] out_at;
  logic [PIPES-1:0][SEQ_W-1:0] out_seq_at;
  logic [PIPES-1:0][1:0][RESULT_COLS*MACRO_WIDTH-1:0] bank_word;
  logic [PIPES-1:0][RESULT_W-1:0] ram_word;
  logic [PIPES-1:0] held_valid;
  logic [PIPES-1:0][RESULT_AW-1:0] held_addr;
  logic [PIPES-1:0][RESULT_W-1:0] held_data;
  logic [PIPES-1:0][RESULT_W-1:0] out_word;
  logic [PIPES-1:0][KEY_W-1:0] key_word;
  logic [PIPES-1:0][RESULT_W-1:0] ram_rdata;

  assign in_valid[0] = u_sched.u_pipe0.in_valid;
  assign in_valid[1] = u_sched.u_pipe1.in_valid;
  assign in_seq[0] = u_sched.u_pipe0.in_desc.seq;
  assign in_seq[1] = u_sched.u_pipe1.in_desc.seq;
  assign key_count[0] = u_sched.u_pipe0.u_key_fifo.count;
  assign key_count[1] = u_sched.u_pipe1.u_key_fifo.count;
  assign key_rd_ptr[0] = u_sched.u_pipe0.u_key_fifo.rd_ptr;
  assign key_rd_ptr[1] = u_sched.u_pipe1.u_key_fifo.rd_ptr;
  assign key_wr_ptr[0] = u_sched.u_pipe0.u_key_fifo.wr_ptr;
  assign key_wr_ptr[1] = u_sched.u_pipe1.u_key_fifo.wr_ptr;
  assign key_word[0] = u_sched.u_pipe0.u_key_fifo.store[key_at[0]];
  assign key_word[1] = u_sched.u_pipe1.u_key_fifo.store[key_at[1]];
  assign access_valid[0] = u_ilm0.access_valid;
  assign access_valid[1] = u_ilm1.access_valid;
  assign access_seq[0] = u_ilm0.access_tag.seq;
  assign access_seq[1] = u_ilm1.access_tag.seq;
  assign macro_valid[0] = u_ilm0.macro_valid;
  assign macro_valid[1] = u_ilm1.macro_valid;
  assign macro_seq[0] = u_ilm0.macro_tag.seq;
  assign macro_seq[1] = u_ilm1.macro_tag.seq;
  assign data_valid[0] = u_ilm0.data_valid;
  assign data_valid[1] = u_ilm1.data_valid;
  assign data_seq[0] = u_ilm0.data_tag.seq;
  assign data_seq[1] = u_ilm1.data_tag.seq;
  assign result_count[0] = u_sched.u_pipe0.u_result_fifo.count;
  assign result_count[1] = u_sched.u_pipe1.u_result_fifo.count;
  assign ram_count[0] = u_sched.u_pipe0.u_result_fifo.ram_count;
  assign ram_count[1] = u_sched.u_pipe1.u_result_fifo.ram_count;
  assign out_count[0] = u_sched.u_pipe0.u_result_fifo.out_count;
  assign out_count[1] = u_sched.u_pipe1.u_result_fifo.out_count;
  assign read_pending[0] = u_sched.u_pipe0.u_result_fifo.read_pending;
  assign read_pending[1] = u_sched.u_pipe1.u_result_fifo.read_pending;
  assign ram_rd_ptr[0] = u_sched.u_pipe0.u_result_fifo.rd_ptr;
  assign ram_rd_ptr[1] = u_sched.u_pipe1.u_result_fifo.rd_ptr;
  assign ram_wr_ptr[0] = u_sched.u_pipe0.u_result_fifo.wr_ptr;
  assign ram_wr_ptr[1] = u_sched.u_pipe1.u_result_fifo.wr_ptr;
  assign ram_rdata[0] = u_sched.u_pipe0.u_result_fifo.ram_rdata;
  assign ram_rdata[1] = u_sched.u_pipe1.u_result_fifo.ram_rdata;
  assign out_word[0] = u_sched.u_pipe0.u_result_fifo.out_store[out_at[0]];
  assign out_word[1] = u_sched.u_pipe1.u_result_fifo.out_store[out_at[1]];
  assign held_valid[0] = u_sched.u_pipe0.u_result_fifo.u_ram.g_macros.u_banks.held_valid;
  assign held_valid[1] = u_sched.u_pipe1.u_result_fifo.u_ram.g_macros.u_banks.held_valid;
  assign held_addr[0] = u_sched.u_pipe0.u_result_fifo.u_ram.g_macros.u_banks.held_addr;
  assign held_addr[1] = u_sched.u_pipe1.u_result_fifo.u_ram.g_macros.u_banks.held_addr;
  assign held_data[0] = u_sched.u_pipe0.u_result_fifo.u_ram.g_macros.u_banks.held_data;
  assign held_data[1] = u_sched.u_pipe1.u_result_fifo.u_ram.g_macros.u_banks.held_data;

  // Word of each bank at the watched address. The result FIFO banks by address parity, and a
  // write whose bank was busy waits a cycle in the holding register.
  for (genvar b = 0; b < 2; b++) begin : g_result_bank
    for (genvar c = 0; c < RESULT_COLS; c++) begin : g_col
      assign bank_word[0][b][c*MACRO_WIDTH+:MACRO_WIDTH] =
          u_sched.u_pipe0.u_result_fifo.u_ram.g_macros.u_banks.g_bank[b].u_bank.g_row[0].g_col[c].u_macro.mem[ram_at[0][RESULT_AW-1:1]];
      assign bank_word[1][b][c*MACRO_WIDTH+:MACRO_WIDTH] =
          u_sched.u_pipe1.u_result_fifo.u_ram.g_macros.u_banks.g_bank[b].u_bank.g_row[0].g_col[c].u_macro.mem[ram_at[1][RESULT_AW-1:1]];
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_ram_word
    assign ram_word[p] = (held_valid[p] && (held_addr[p] == ram_at[p])) ? held_data[p] :
        bank_word[p][ram_at[p][0]][RESULT_W-1:0];
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe_invariants
    logic [SEQ_W-1:0] pipe_next;  // number the pipe takes next
    logic [HELD_W-1:0] held;
    logic [SEQ_W-1:0] watch_distance;
    logic [HELD_W-1:0] position;  // of the watched number in this pipe, 0 at the output
    logic watch_held;
    logic [HELD_W-1:0] after_out;
    logic [HELD_W-1:0] after_read;
    logic [HELD_W-1:0] after_ram;
    logic [HELD_W-1:0] after_rsp;
    logic [HELD_W-1:0] after_data;
    logic [HELD_W-1:0] after_macro;
    logic [HELD_W-1:0] after_access;
    logic [HELD_W-1:0] after_keys;

    assign pipe_next = (seq_next[0] == p[0]) ? seq_next : seq_next + 1'b1;
    assign held = HELD_W'(in_valid[p]) + HELD_W'(key_count[p]) + HELD_W'(access_valid[p]) +
        HELD_W'(macro_valid[p]) + HELD_W'(data_valid[p]) + HELD_W'(rsp_valid[p]) +
        HELD_W'(result_count[p]);
    assign watch_distance = watch_seq - leave_next[p];
    assign position = watch_distance[HELD_W:1];
    assign watch_held = (watch_seq[0] == p[0]) && (watch_distance[SEQ_W-1:HELD_W+1] == '0) &&
        (position < held);

    // Stage boundaries, counted from the output
    assign after_out = HELD_W'(out_count[p]);
    assign after_read = after_out + HELD_W'(read_pending[p]);
    assign after_ram = after_read + HELD_W'(ram_count[p]);
    assign after_rsp = after_ram + HELD_W'(rsp_valid[p]);
    assign after_data = after_rsp + HELD_W'(data_valid[p]);
    assign after_macro = after_data + HELD_W'(macro_valid[p]);
    assign after_access = after_macro + HELD_W'(access_valid[p]);
    assign after_keys = after_access + HELD_W'(key_count[p]);

    assign out_at[p] = position[1:0];
    assign ram_at[p] = ram_rd_ptr[p] + RESULT_AW'(position - after_read);
    assign key_at[p] = key_rd_ptr[p] + KEY_AW'(position - after_access);
    assign out_seq_at[p] = out_word[p][RESULT_W-1-:SEQ_W];
    assign ram_rdata_seq[p] = ram_rdata[p][RESULT_W-1-:SEQ_W];
    assign ram_seq_at[p] = ram_word[p][RESULT_W-1-:SEQ_W];
    assign key_seq_at[p] = key_word[p][KEY_W-1-:SEQ_W];

    // Key FIFO, credits and the count of frames awaiting an answer
    if (CHECK_ORDER || CHECK_PROGRESS || CHECK_ATOMIC) begin : g_keys
      always_comb begin
        if (checking) begin
          key_fifo_bound : assert (key_count[p] <= KEY_LEVEL_W'(KEY_FIFO_DEPTH));
          key_fifo_pointers : assert (key_wr_ptr[p] == key_rd_ptr[p] + KEY_AW'(key_count[p]));
          credits_bound : assert (keys_held[p] <= CREDIT_W'(KEY_FIFO_DEPTH));
          credits_held :
          assert (keys_held[p] == CREDIT_W'(in_valid[p]) + CREDIT_W'(key_count[p]) +
              CREDIT_W'(descriptors.key_release[p]));
          waiting_held :
          assert (waiting[p] == SEQ_W'(in_valid[p]) + SEQ_W'(key_count[p]) +
              SEQ_W'(access_valid[p]) + SEQ_W'(macro_valid[p]) + SEQ_W'(data_valid[p]) +
              SEQ_W'(rsp_valid[p]));
        end
      end
    end

    if (CHECK_ORDER) begin : g_check
      always_comb begin
        if (checking) begin
          // Result FIFO counts and pointers
          result_fifo_bound : assert (result_count[p] <= RESULT_LEVEL_W'(RESULT_FIFO_DEPTH));
          result_ram_bound : assert (ram_count[p] <= RESULT_LEVEL_W'(RESULT_FIFO_DEPTH));
          result_fifo_split :
          assert ((RESULT_LEVEL_W + 1)'(result_count[p]) == (RESULT_LEVEL_W + 1)'(ram_count[p]) +
              (RESULT_LEVEL_W + 1)'(read_pending[p]) + (RESULT_LEVEL_W + 1)'(out_count[p]));
          result_ram_pointers : assert (ram_wr_ptr[p] == ram_rd_ptr[p] + RESULT_AW'(ram_count[p]));
          result_out_count : assert (3'(read_pending[p]) + 3'(out_count[p]) <= 3'(OUT_DEPTH));

          // A held RAM write is the last one, and the next read is in the other bank. Right after
          // reset the register may hold a stale write, which drains while the FIFO is empty.
          if (held_valid[p]) begin
            result_held :
            assert ((held_addr[p] == ram_wr_ptr[p] - 1'b1 && held_addr[p][0] != ram_rd_ptr[p][0]) ||
                (result_count[p] == '0 && ram_count[p] == '0 && !read_pending[p] && out_count[p] == '0));
          end

          // Frames held against the numbers handed in and out
          pipe_held : assert (pipe_next - leave_next[p] == {held, 1'b0});
          pipe_parity : assert (leave_next[p][0] == p[0]);
          rsp_behind_out : assert (rsp_next[p] - leave_next[p] == {result_count[p], 1'b0});

          // The watched number wherever it is held
          if (watch_held) begin
            if (position < after_out) begin
              watch_in_out_queue : assert (out_seq_at[p] == watch_seq);
            end else if (position < after_read) begin
              watch_in_ram_read : assert (ram_rdata_seq[p] == watch_seq);
            end else if (position < after_ram) begin
              watch_in_ram : assert (ram_seq_at[p] == watch_seq);
            end else if (position < after_rsp) begin
              watch_in_response : assert (rsp_seq[p] == watch_seq);
            end else if (position < after_data) begin
              watch_in_read_data : assert (data_seq[p] == watch_seq);
            end else if (position < after_macro) begin
              watch_in_macro : assert (macro_seq[p] == watch_seq);
            end else if (position < after_access) begin
              watch_in_address : assert (access_seq[p] == watch_seq);
            end else if (position < after_keys) begin
              watch_in_key_fifo : assert (key_seq_at[p] == watch_seq);
            end else begin
              watch_in_descriptor : assert (in_valid[p] && (in_seq[p] == watch_seq));
            end
          end
        end
      end
    end
  end

  if (CHECK_ORDER) begin : g_merge
    always_comb begin
      if (checking) begin
        merge_head : assert (u_sched.head_pipe == taken_next[0]);
        merge_behind :
        assert (leave_next[u_sched.head_pipe] == taken_next &&
            leave_next[!u_sched.head_pipe] == taken_next + 1'b1);
        flight_bound : assert (in_flight <= FLIGHT_W'(MAX_IN_FLIGHT));
        flight_held :
        assert (in_flight == FLIGHT_W'(g_pipe_invariants[0].held) +
            FLIGHT_W'(g_pipe_invariants[1].held) + FLIGHT_W'(descriptors.frame_release));
      end
    end
  end

  // VIEWS
  // Content a lookup finds in the watched entry, reduced to the fields the proofs follow
  typedef struct packed {
    logic            live;
    logic [2:0]      op;
    logic [NH_W-1:0] nh;
  } content_t;

  typedef struct packed {
    logic     known;
    logic     found;    // the lookup takes a slot
    content_t content;
  } view_t;

  function automatic logic defined_op(logic [2:0] op);
    return (op != OP_INVALID) && (op <= OP_SWAP_PUSH2);
  endfunction

  function automatic logic same_view(view_t a, view_t b);
    return (a.found == b.found) &&
        (!a.found || (a.content.op == b.content.op && a.content.nh == b.content.nh));
  endfunction

  // Slot choice of the specification: the staged slot when pend is set and its tag is the epoch,
  // else the active slot when live, else none. Views compare the slot taken, not the decoded
  // operation, so they hold whatever the operation decodes to.
  function automatic view_t lookup_view(cal_ctrl_t ctrl, content_t [1:0] slot, logic epoch_tag);
    view_t view;
    logic  staged;
    logic  number;
    staged = ctrl.pend && (ctrl.tag == epoch_tag);
    number = staged ? !ctrl.sel : ctrl.sel;
    view.known = 1'b1;
    view.found = staged || ctrl.live;
    view.content = slot[number];
    return view;
  endfunction

  function automatic content_t slot_content(cal_slot_t slot);
    return {1'b1, slot.op, slot.nh};
  endfunction

  // REPLICA IMAGE
  // The watched entry as both replicas hold it once every write handed over has landed
  if (RTL_ENGINE && (CHECK_COMMIT || CHECK_ATOMIC)) begin : g_image
    cal_ilm_wr_t write;
    logic write_word;
    logic write_slot;
    cal_ctrl_t ctrl;
    logic ctrl_known;
    content_t [1:0] slot;
    logic [1:0] slot_known;
    cal_ctrl_t next_ctrl;
    logic next_ctrl_known;
    content_t [1:0] next_slot;
    logic [1:0] next_slot_known;
    view_t view_before;
    view_t view_after;
    logic selected_known;
    logic next_selected_known;

    assign write = ilm_wr0.wr;
    assign write_word = ilm_wr0.valid && write.ctrl_we &&
        (write.index[INDEX_W-1:NIBBLE_W] == watch_index[INDEX_W-1:NIBBLE_W]);
    assign write_slot = ilm_wr0.valid && write.slot_we && (write.index[INDEX_W-1:0] == watch_index);

    always_comb begin
      next_ctrl       = ctrl;
      next_ctrl_known = ctrl_known;
      next_slot       = slot;
      next_slot_known = slot_known;
      if (write_word) begin
        next_ctrl       = write.ctrl[watch_index[NIBBLE_W-1:0]];
        next_ctrl_known = 1'b1;
      end
      if (write_slot) begin
        next_slot[write.slot_num]       = slot_content(write.slot);
        next_slot_known[write.slot_num] = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        ctrl_known <= 1'b0;
        slot_known <= '0;
      end else begin
        ctrl       <= next_ctrl;
        ctrl_known <= next_ctrl_known;
        slot       <= next_slot;
        slot_known <= next_slot_known;
      end
    end

    // A slot the selector or a pending stage points at has been written
    function automatic logic pointed_known(cal_ctrl_t c, logic [1:0] known);
      return (!c.live || known[c.sel]) && (!c.pend || known[!c.sel]);
    endfunction

    assign selected_known = ctrl_known && pointed_known(ctrl, slot_known);
    assign next_selected_known = next_ctrl_known && pointed_known(next_ctrl, next_slot_known);
    assign view_before = lookup_view(ctrl, slot, epoch.tag);
    assign view_after = lookup_view(next_ctrl, next_slot, epoch.tag);

    // No write may change what the committed epoch finds: retire and fold writes move the
    // selector to content frames already see, and stage and abort writes touch only content the
    // committed epoch ignores.
    always_comb begin
      if (checking) begin
        writes_mirrored :
        assert ((ilm_wr0.valid == ilm_wr1.valid) && (ilm_wr0.sweep == ilm_wr1.sweep) &&
            (!ilm_wr0.valid || (ilm_wr0.wr == ilm_wr1.wr)));
        writes_when_ready : assert (!ilm_wr0.valid || (ilm_wr0.ready && ilm_wr1.ready));
        if ((write_word || write_slot) && selected_known) begin
          retire_invisible : assert (next_selected_known && same_view(view_after, view_before));
        end
      end
    end

    always_comb begin
      if (checking) begin
        cover_retire_write :
        cover (write_word && ctrl_known && ctrl.pend && !next_ctrl.pend &&
            (next_ctrl.sel != ctrl.sel));
        cover_fold_write :
        cover (write_word && ctrl_known && ctrl.pend && (ctrl.tag == epoch.tag) &&
            next_ctrl.pend && (next_ctrl.tag != epoch.tag));
        cover_abort_write :
        cover (write_word && ctrl_known && ctrl.pend && !next_ctrl.pend &&
            (next_ctrl.sel == ctrl.sel));
      end
    end
  end

  // COMMAND LEVEL CONTENT
  // A model of the transaction rules follows the commands in push order, which is also the order
  // the engine runs them in. Only the watched entry is followed. Each committing COMMIT leaves its
  // outcome in a queue, which the next flip of the committed tag takes. The watched frame must
  // find the content committed when it was numbered.
  localparam int unsigned GHOST_DEPTH = 32;
  localparam int unsigned GHOST_AW = $clog2(GHOST_DEPTH);
  localparam logic [LABEL_W-1:0] FIRST_LABEL = LABEL_W'(RESERVED_LABELS);

  typedef struct packed {
    logic               staged;   // the watched entry was staged
    content_t           content;
    logic               block;
    logic [LABEL_W-1:0] base;
  } commit_t;

  if (RTL_ENGINE && CHECK_COMMIT) begin : g_commit
    // Open transaction in push order
    logic [31:0] open_id;
    logic open_poisoned;
    logic open_block;
    logic [LABEL_W-1:0] open_base;
    logic open_staged;
    logic open_watched;
    logic [2:0] open_watched_op;
    logic [LABEL_W-1:0] order_base;  // committed base after every pushed COMMIT

    logic [LABEL_W-1:0] newest_base;
    logic [LABEL_W:0] difference;
    logic push_in_block;
    logic stage_taken;
    logic stage_refused;
    logic block_taken;
    logic block_refused;
    logic commits;
    logic ends;

    assign newest_base = open_block ? open_base : order_base;
    assign difference = {1'b0, cmd_word.label} - {1'b0, newest_base};
    assign push_in_block = !difference[LABEL_W] && (difference[LABEL_W-1:INDEX_W] == '0);
    assign stage_taken = commands.push && (cmd_word.opcode == CMD_STAGE) && !open_poisoned &&
        (cmd_word.label >= FIRST_LABEL) && push_in_block;
    assign stage_refused = commands.push && (cmd_word.opcode == CMD_STAGE) && !stage_taken;
    assign block_taken = commands.push && (cmd_word.opcode == CMD_BLOCK) && !open_poisoned &&
        !open_staged;
    assign block_refused = commands.push && (cmd_word.opcode == CMD_BLOCK) && !block_taken;
    assign commits = commands.push && (cmd_word.opcode == CMD_COMMIT) && !open_poisoned;
    assign ends = commands.push &&
        ((cmd_word.opcode == CMD_COMMIT) || (cmd_word.opcode == CMD_ABORT));

    // Staged content carries the transaction identifier in its next hop
    always_comb begin
      if (cmd_push && (cmd_word.opcode == CMD_STAGE)) begin
        assume (cmd_word.nh == open_id[NH_W-1:0]);
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        open_id       <= '0;
        open_poisoned <= 1'b0;
        open_block    <= 1'b0;
        open_base     <= '0;
        open_staged   <= 1'b0;
        open_watched  <= 1'b0;
        order_base    <= '0;
      end else if (ends) begin
        open_id       <= open_id + 1'b1;
        open_poisoned <= 1'b0;
        open_block    <= 1'b0;
        open_staged   <= 1'b0;
        open_watched  <= 1'b0;
        if (commits && open_block) begin
          order_base <= open_base;
        end
      end else begin
        // A refused push poisons the transaction open after the last accepted command
        if (stage_refused || block_refused || commands.refused) begin
          open_poisoned <= 1'b1;
        end
        if (block_taken) begin
          open_block <= 1'b1;
          open_base  <= cmd_word.label;
        end
        if (stage_taken) begin
          open_staged <= 1'b1;
          if (difference[INDEX_W-1:0] == watch_index) begin
            open_watched    <= 1'b1;
            open_watched_op <= cmd_word.op;
          end
        end
      end
    end

    // Commits waiting for their flip
    commit_t pending[GHOST_DEPTH];
    commit_t pending_head;
    commit_t pending_new;
    logic [GHOST_AW-1:0] pending_wr;
    logic [GHOST_AW-1:0] pending_rd;
    logic [GHOST_AW:0] pending_count;
    logic tag_q;
    logic flip_seen;

    assign flip_seen = checking && (epoch.tag != tag_q);
    assign pending_head = pending[pending_rd];

    always_comb begin
      pending_new.staged = open_watched;
      pending_new.content.live = 1'b1;
      pending_new.content.op = open_watched_op;
      pending_new.content.nh = open_id[NH_W-1:0];
      pending_new.block = open_block;
      pending_new.base = open_base;
    end

    always_ff @(posedge clk) begin
      if (commits) begin
        pending[pending_wr] <= pending_new;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        pending_wr    <= '0;
        pending_rd    <= '0;
        pending_count <= '0;
        tag_q         <= 1'b0;
      end else begin
        tag_q <= epoch.tag;
        if (commits) begin
          pending_wr <= pending_wr + 1'b1;
        end
        if (flip_seen) begin
          pending_rd <= pending_rd + 1'b1;
        end
        pending_count <= pending_count + (GHOST_AW + 1)'(commits) - (GHOST_AW + 1)'(flip_seen);
      end
    end

    // Committed content of the watched entry and committed base, as frames numbered now see them
    content_t committed_q;
    content_t committed;
    logic [LABEL_W-1:0] base_q;
    logic [LABEL_W-1:0] base_now;

    always_comb begin
      committed = committed_q;
      base_now  = base_q;
      if (flip_seen && pending_head.staged) begin
        committed = pending_head.content;
      end
      if (flip_seen && pending_head.block) begin
        base_now = pending_head.base;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        committed_q <= '0;
        base_q      <= '0;
      end else begin
        committed_q <= committed;
        base_q      <= base_now;
      end
    end

    // The watched frame takes its entitled content when it is numbered
    logic watch_valid;
    logic watch_on_entry;
    content_t watch_expect;

    always_ff @(posedge clk) begin
      if (rst) begin
        watch_valid <= 1'b0;
      end else begin
        if (rsp_valid[watch_seq[0]] && (rsp[watch_seq[0]].seq == watch_seq)) begin
          watch_valid <= 1'b0;
        end
        for (int d = 0; d < 2; d++) begin
          if (emit_valid[d] && (descriptors.desc[d].seq == watch_seq)) begin
            watch_valid <= 1'b1;
            watch_on_entry <= ({1'b0, frame[d].hdr.label} - {1'b0, epoch.base}) ==
                (LABEL_W + 1)'(watch_index);
            watch_expect <= committed;
          end
        end
      end
    end

    // What the watched frame is given
    logic watch_answered;
    cal_lookup_rsp_t watch_rsp;
    view_t expected;
    view_t seen;
    logic newer;  // a later commit staged the entry, so the frame sits below its boundary

    assign watch_rsp = rsp[watch_seq[0]];
    assign watch_answered = checking && watch_valid && watch_on_entry &&
        rsp_valid[watch_seq[0]] && (watch_rsp.seq == watch_seq) && watch_rsp.read;
    assign expected.known = 1'b1;
    assign expected.found = watch_expect.live && defined_op(watch_expect.op);
    assign expected.content = watch_expect;
    assign seen.known = 1'b1;
    assign seen.found = watch_rsp.hit;
    assign seen.content = slot_content(watch_rsp.slot);
    assign newer = (committed_q != watch_expect);

    // What the committed epoch finds in the replica image now
    view_t committed_view;

    assign committed_view.known   = 1'b1;
    assign committed_view.found   = committed.live;
    assign committed_view.content = committed;

    always_comb begin
      if (checking) begin
        commit_announced : assert (!flip_seen || (pending_count != '0));
        commit_base : assert (epoch.base == base_now);
        if (g_image.ctrl_known) begin
          commit_image :
          assert (g_image.selected_known && same_view(g_image.view_before, committed_view));
        end
        if (watch_answered && newer) begin
          commit_before_boundary : assert (same_view(seen, expected));
        end
        if (watch_answered && !newer) begin
          commit_from_boundary : assert (same_view(seen, expected));
        end
      end
    end

    always_comb begin
      if (checking) begin
        cover_from_boundary : cover (watch_answered && !newer && expected.found);
        cover_before_boundary : cover (watch_answered && newer);
      end
    end

    // Reach of the bound: a STAGE and its COMMIT, a lookup of the committed content, the retire
    // pass and the next flip
    logic [1:0] flips;
    logic found_new;
    logic retired_first;

    always_ff @(posedge clk) begin
      if (rst) begin
        flips         <= '0;
        found_new     <= 1'b0;
        retired_first <= 1'b0;
      end else begin
        if (flip_seen && (flips != '1)) begin
          flips <= flips + 1'b1;
        end
        if (watch_answered && !newer && expected.found) begin
          found_new <= 1'b1;
        end
        if ((flips == 2'd1) && (commands.last_state == TXN_RETIRED)) begin
          retired_first <= 1'b1;
        end
      end
    end

    always_comb begin
      if (checking) begin
        cover_commit_sequence : cover (flip_seen && (flips == 2'd1) && found_new && retired_first);
      end
    end
  end

  // COMMAND FIFO
  // The watched push, counted modulo 256 from reset, is followed to the FIFO head. It must leave in
  // push order, and the engine must poison the transaction after it exactly when a push was
  // refused while it was the newest command. With no command queued, a refusal poisons the open
  // transaction at once.
  localparam int unsigned PUSH_W = 8;
  localparam int unsigned CMD_PTR_W = $clog2(CMD_FIFO_DEPTH);

  if (RTL_ENGINE && CHECK_FIFO) begin : g_fifo
    logic [PUSH_W-1:0] pushed;
    logic [PUSH_W-1:0] popped;
    logic [PUSH_W-1:0] queued;
    logic [PUSH_W-1:0] ahead;  // commands in front of the watched one
    logic watch_queued;
    logic watch_newest;
    logic watch_leaves;
    logic watch_marked;
    cal_cmd_t watch_cmd;
    logic marked_now;
    logic popping;
    logic [CMD_PTR_W-1:0] watch_slot;

    assign popping = g_engine.u_engine.u_core.u_fifo.do_pop;
    assign queued = pushed - popped;
    assign ahead = watch_push - popped;
    assign watch_queued = ahead < queued;
    assign watch_newest = watch_queued && (ahead == queued - 1'b1);
    assign watch_leaves = watch_queued && (ahead == '0) && popping;
    assign marked_now = watch_marked || (commands.refused && watch_newest);
    assign watch_slot = g_engine.u_engine.u_core.u_fifo.read_ptr + CMD_PTR_W'(ahead);

    always_ff @(posedge clk) begin
      if (rst) begin
        pushed       <= '0;
        popped       <= '0;
        watch_marked <= 1'b0;
      end else begin
        pushed <= pushed + PUSH_W'(commands.push);
        popped <= popped + PUSH_W'(popping);
        if (commands.push && (pushed == watch_push)) begin
          watch_cmd    <= cmd_word;
          watch_marked <= 1'b0;
        end else if (commands.refused && watch_newest) begin
          watch_marked <= 1'b1;
        end
      end
    end

    always_comb begin
      if (checking) begin
        fifo_level :
        assert (commands.level == queued[CMD_LEVEL_W-1:0] && queued <= PUSH_W'(CMD_FIFO_DEPTH));
        fifo_full : assert (commands.full == (queued == PUSH_W'(CMD_FIFO_DEPTH)));
        fifo_refused_direct :
        assert (g_engine.u_engine.u_core.poison_open == (commands.refused &&
            ((queued == '0) || ((queued == PUSH_W'(1)) && popping))));
        if (watch_leaves) begin
          fifo_order : assert (g_engine.u_engine.u_core.head_cmd == watch_cmd);
          fifo_refused_poison :
          assert ((g_engine.u_engine.u_core.head_poison || g_engine.u_engine.u_core.poison_open) == marked_now);
        end

        // Invariants of the FIFO
        fifo_pointers :
        assert (g_engine.u_engine.u_core.u_fifo.write_ptr ==
            g_engine.u_engine.u_core.u_fifo.read_ptr + CMD_PTR_W'(queued));
        if (watch_queued) begin
          fifo_watch_stored :
          assert (g_engine.u_engine.u_core.u_fifo.u_fifo.store[watch_slot] == watch_cmd &&
              g_engine.u_engine.u_core.u_fifo.poison[watch_slot] == watch_marked);
        end
      end
    end

    always_comb begin
      if (checking) begin
        cover_refused_behind : cover (watch_leaves && watch_marked && queued > PUSH_W'(1));
        cover_refused_full : cover (commands.refused && commands.full && watch_newest);
      end
    end
  end

  // DEFINED OPERATIONS
  // Operations 5 to 7 are stored as given and must miss like INVALID.
  if (CHECK_OPS) begin : g_ops
    for (genvar p = 0; p < PIPES; p++) begin : g_pipe
      always_comb begin
        if (checking && rsp_valid[p] && rsp[p].hit) begin
          lookup_defined_op : assert (defined_op(rsp[p].slot.op));
        end
      end
    end
  end

  // ATOMICITY
  // The watched frame must find exactly what the replica image gave its epoch when the frame was
  // numbered. The invariants carry the frame through its pipe and the image through each
  // replica's write queue, and tie the engine's commit state to frames that have yet to read.
  localparam int unsigned QUEUE_LEVEL_W = $clog2(WRITE_QUEUE_DEPTH + 1);

  // Fields a replica carries beside a RAM access
  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic                read;
    logic                ram_read;
    logic                epoch;
    logic [NIBBLE_W-1:0] nibble;
  } access_tag_t;

  typedef struct packed {
    cal_ctrl_t      ctrl;
    content_t [1:0] slot;
  } entry_t;

  function automatic entry_t apply_write(entry_t entry, cal_ilm_wr_t write,
                                         logic [INDEX_W-1:0] index);
    entry_t next;
    next = entry;
    if (write.ctrl_we && (write.index[INDEX_W-1:NIBBLE_W] == index[INDEX_W-1:NIBBLE_W])) begin
      next.ctrl = write.ctrl[index[NIBBLE_W-1:0]];
    end
    if (write.slot_we && (write.index[INDEX_W-1:0] == index)) begin
      next.slot[write.slot_num] = slot_content(write.slot);
    end
    return next;
  endfunction

  if (RTL_ENGINE && CHECK_ATOMIC) begin : g_atomic
    logic q;  // pipe and replica of the watched frame
    logic [INDEX_W-NIBBLE_W-1:0] watch_word;
    logic [NIBBLE_W-1:0] watch_nibble;

    assign q = watch_seq[0];
    assign watch_word = watch_index[INDEX_W-1:NIBBLE_W];
    assign watch_nibble = watch_index[NIBBLE_W-1:0];

    // Record of the watched frame, kept until it is answered
    logic watch_valid;
    logic watch_on_entry;
    logic watch_epoch;
    logic [LABEL_W-1:0] watch_label;
    logic [LABEL_W-1:0] watch_base;
    view_t watch_view;
    view_t numbered_view;

    // Probes, per replica
    cal_ctrl_word_t [PIPES-1:0] ram_ctrl_word;
    cal_slot_t [PIPES-1:0][1:0] ram_slot;
    logic [PIPES-1:0] access_ctrl_we;
    logic [PIPES-1:0][1:0] access_slot_we;
    logic [PIPES-1:0][INDEX_W-1:0] access_index;
    cal_ctrl_word_t [PIPES-1:0] access_ctrl;
    cal_slot_t [PIPES-1:0] access_slot;
    logic [PIPES-1:0][QUEUE_LEVEL_W-1:0] queue_count;
    logic [PIPES-1:0] queue_rd_ptr;
    logic [PIPES-1:0] queue_wr_ptr;
    cal_ilm_wr_t [PIPES-1:0][1:0] queue_store;
    access_tag_t [PIPES-1:0] access_tag;
    access_tag_t [PIPES-1:0] macro_tag;
    access_tag_t [PIPES-1:0] data_tag;
    cal_ctrl_word_t [PIPES-1:0] ctrl_rdata;
    cal_slot_t [PIPES-1:0][1:0] slot_rdata;
    cal_ctrl_word_t [PIPES-1:0] data_ctrl;
    cal_slot_t [PIPES-1:0][1:0] data_slot;
    logic [PIPES-1:0] ram_read;
    logic [PIPES-1:0] write_now;

    assign ram_ctrl_word[0] = u_ilm0.u_ctrl.g_flops.store[watch_word];
    assign ram_ctrl_word[1] = u_ilm1.u_ctrl.g_flops.store[watch_word];
    assign ram_slot[0][0] = u_ilm0.g_slot[0].u_slot.g_flops.store[watch_index];
    assign ram_slot[0][1] = u_ilm0.g_slot[1].u_slot.g_flops.store[watch_index];
    assign ram_slot[1][0] = u_ilm1.g_slot[0].u_slot.g_flops.store[watch_index];
    assign ram_slot[1][1] = u_ilm1.g_slot[1].u_slot.g_flops.store[watch_index];
    assign access_ctrl_we[0] = u_ilm0.access_ctrl_we;
    assign access_ctrl_we[1] = u_ilm1.access_ctrl_we;
    assign access_slot_we[0] = u_ilm0.access_slot_we;
    assign access_slot_we[1] = u_ilm1.access_slot_we;
    assign access_index[0] = u_ilm0.access_index;
    assign access_index[1] = u_ilm1.access_index;
    assign access_ctrl[0] = u_ilm0.access_ctrl;
    assign access_ctrl[1] = u_ilm1.access_ctrl;
    assign access_slot[0] = u_ilm0.access_slot;
    assign access_slot[1] = u_ilm1.access_slot;
    assign queue_count[0] = u_ilm0.u_write_queue.count;
    assign queue_count[1] = u_ilm1.u_write_queue.count;
    assign queue_rd_ptr[0] = u_ilm0.u_write_queue.rd_ptr;
    assign queue_rd_ptr[1] = u_ilm1.u_write_queue.rd_ptr;
    assign queue_wr_ptr[0] = u_ilm0.u_write_queue.wr_ptr;
    assign queue_wr_ptr[1] = u_ilm1.u_write_queue.wr_ptr;
    assign queue_store[0][0] = u_ilm0.u_write_queue.store[0];
    assign queue_store[0][1] = u_ilm0.u_write_queue.store[1];
    assign queue_store[1][0] = u_ilm1.u_write_queue.store[0];
    assign queue_store[1][1] = u_ilm1.u_write_queue.store[1];
    assign access_tag[0] = u_ilm0.access_tag;
    assign access_tag[1] = u_ilm1.access_tag;
    assign macro_tag[0] = u_ilm0.macro_tag;
    assign macro_tag[1] = u_ilm1.macro_tag;
    assign data_tag[0] = u_ilm0.data_tag;
    assign data_tag[1] = u_ilm1.data_tag;
    assign ctrl_rdata[0] = u_ilm0.ctrl_rdata;
    assign ctrl_rdata[1] = u_ilm1.ctrl_rdata;
    assign slot_rdata[0] = u_ilm0.slot_rdata;
    assign slot_rdata[1] = u_ilm1.slot_rdata;
    assign data_ctrl[0] = u_ilm0.data_ctrl;
    assign data_ctrl[1] = u_ilm1.data_ctrl;
    assign data_slot[0] = u_ilm0.data_slot;
    assign data_slot[1] = u_ilm1.data_slot;
    assign ram_read[0] = u_ilm0.ram_read;
    assign ram_read[1] = u_ilm1.ram_read;
    assign write_now[0] = u_ilm0.write_now;
    assign write_now[1] = u_ilm1.write_now;

    // Replica contents of the watched entry after each write still on its way
    entry_t [PIPES-1:0][3:0] chain;

    always_comb begin
      for (int r = 0; r < PIPES; r++) begin
        cal_ilm_wr_t access_write;
        access_write = '0;
        access_write.index = ILM_IDX_W'(access_index[r]);
        access_write.ctrl_we = access_ctrl_we[r];
        access_write.ctrl = access_ctrl[r];
        access_write.slot_we = |access_slot_we[r];
        access_write.slot_num = access_slot_we[r][1];
        access_write.slot = access_slot[r];
        chain[r][0].ctrl = ram_ctrl_word[r][watch_nibble];
        chain[r][0].slot[0] = slot_content(ram_slot[r][0]);
        chain[r][0].slot[1] = slot_content(ram_slot[r][1]);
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

    // Where the watched frame is in its pipe, counted from the replica's answer
    logic [HELD_W-1:0] unanswered;
    logic [SEQ_W-1:0] distance;
    logic [HELD_W-1:0] position;
    logic in_pipe;
    logic tracked;
    logic [HELD_W-1:0] after_rsp;
    logic [HELD_W-1:0] after_data;
    logic [HELD_W-1:0] after_macro;
    logic [HELD_W-1:0] after_access;
    logic [HELD_W-1:0] after_keys;
    logic to_read;  // the frame has not yet read the RAM
    logic [KEY_AW-1:0] key_at_watch;
    logic [KEY_W-1:0] key_watch;
    cal_lookup_req_t key_req;
    cal_desc_t in_desc;

    assign unanswered = HELD_W'(in_valid[q]) + HELD_W'(key_count[q]) + HELD_W'(access_valid[q]) +
        HELD_W'(macro_valid[q]) + HELD_W'(data_valid[q]) + HELD_W'(rsp_valid[q]);
    assign distance = watch_seq - rsp_next[q];
    assign position = distance[HELD_W:1];
    assign in_pipe = (distance[SEQ_W-1:HELD_W+1] == '0) && (position < unanswered);
    assign tracked = checking && in_pipe && watch_on_entry;
    assign after_rsp = HELD_W'(rsp_valid[q]);
    assign after_data = after_rsp + HELD_W'(data_valid[q]);
    assign after_macro = after_data + HELD_W'(macro_valid[q]);
    assign after_access = after_macro + HELD_W'(access_valid[q]);
    assign after_keys = after_access + HELD_W'(key_count[q]);
    assign to_read = tracked && (position >= after_access);
    assign key_at_watch = key_rd_ptr[q] + KEY_AW'(position - after_access);
    assign key_watch = q ? u_sched.u_pipe1.u_key_fifo.store[key_at_watch] :
        u_sched.u_pipe0.u_key_fifo.store[key_at_watch];
    assign key_req = key_watch[KEY_W-1-:$bits(cal_lookup_req_t)];
    assign in_desc = q ? u_sched.u_pipe1.in_desc : u_sched.u_pipe0.in_desc;

    // The frame is recorded when it is numbered

    always_comb begin
      numbered_view = '0;
      numbered_view.known = 1'b1;
      if (g_image.ctrl_known) begin
        numbered_view = g_image.view_before;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        watch_valid <= 1'b0;
      end else begin
        if (in_pipe && (position == '0) && rsp_valid[q]) begin
          watch_valid <= 1'b0;
        end
        for (int d = 0; d < 2; d++) begin
          if (emit_valid[d] && (descriptors.desc[d].seq == watch_seq)) begin
            watch_valid <= 1'b1;
            watch_on_entry <= ({1'b0, frame[d].hdr.label} - {1'b0, epoch.base}) ==
                (LABEL_W + 1)'(watch_index);
            watch_epoch <= epoch.tag;
            watch_label <= frame[d].hdr.label;
            watch_base <= epoch.base;
            watch_view <= numbered_view;
          end
        end
      end
    end

    // Engine state read by the invariants
    logic sweeping;
    logic [2:0] rmw_state;
    logic [INDEX_W-1:0] rmw_index;
    cal_ctrl_word_t shadow_word;
    cal_ctrl_word_t shadow_rdata;
    logic stage_open;
    logic [1:0] commit_state;
    logic [SEQ_W-1:0] boundary;
    logic [1:0] pipe_passed;
    logic commit_ready;
    logic pass_busy;
    logic [PIPES-1:0] replica_idle;

    assign sweeping = g_engine.u_engine.sweeping;
    assign rmw_state = g_engine.u_engine.u_core.u_rmw.state;
    assign rmw_index = g_engine.u_engine.u_core.u_rmw.op_index;
    assign shadow_word = g_engine.u_engine.u_core.u_rmw.u_shadow.g_flops.store[watch_word];
    assign shadow_rdata = g_engine.u_engine.u_core.u_rmw.shadow_rdata;
    assign stage_open = g_engine.u_engine.u_core.stage_open;
    assign commit_state = g_engine.u_engine.u_core.u_commit.state;
    assign boundary = g_engine.u_engine.u_core.u_commit.boundary;
    assign pipe_passed = g_engine.u_engine.u_core.u_commit.pipe_passed;
    assign commit_ready = g_engine.u_engine.u_core.u_seq.commit_ready;
    assign pass_busy = g_engine.u_engine.u_core.pass_busy;
    assign replica_idle[0] = ilm_wr0.idle;
    assign replica_idle[1] = ilm_wr1.idle;

    // The property. Undefined operations miss like INVALID, so the decoded answer follows the slot
    // the frame is entitled to.
    view_t seen;
    view_t entitled;

    assign seen.known = 1'b1;
    assign seen.found = rsp[q].hit;
    assign seen.content = slot_content(rsp[q].slot);
    assign entitled.known = 1'b1;
    assign entitled.found = watch_view.found && defined_op(watch_view.content.op);
    assign entitled.content = watch_view.content;

    always_comb begin
      if (tracked && rsp_valid[q] && (position == '0) && rsp[q].read) begin
        commit_atomic : assert (same_view(seen, entitled));
      end
    end

    // Invariants of the replicas
    for (genvar r = 0; r < PIPES; r++) begin : g_replica
      always_comb begin
        if (checking) begin
          queue_bound : assert (queue_count[r] <= QUEUE_LEVEL_W'(WRITE_QUEUE_DEPTH));
          queue_pointers :
          assert (queue_wr_ptr[r] == (queue_rd_ptr[r] ^ (queue_count[r] == QUEUE_LEVEL_W'(1))));
          read_not_write :
          assert (!(access_valid[r] && access_tag[r].ram_read &&
              (access_ctrl_we[r] || (access_slot_we[r] != '0))));
          if (g_image.ctrl_known) begin
            image_ctrl_in_replica : assert (chain[r][3].ctrl == g_image.ctrl);
          end
        end
      end

      for (genvar n = 0; n < 2; n++) begin : g_slot
        always_comb begin
          if (checking && g_image.slot_known[n]) begin
            image_slot_in_replica :
            assert (chain[r][3].slot[n].op == g_image.slot[n].op &&
                chain[r][3].slot[n].nh == g_image.slot[n].nh);
          end
        end
      end
    end

    // Invariants of the watched frame
    always_comb begin
      if (checking) begin
        answered_parity : assert (rsp_next[0][0] == 1'b0 && rsp_next[1][0] == 1'b1);
        watch_recorded : assert (watch_valid == in_pipe);
        if (tracked && sweeping) begin
          watch_sweep_miss : assert (!watch_view.found);
        end
        if (tracked) begin
          if (position < after_rsp) begin
            watch_in_response : assert (rsp[q].seq == watch_seq);
          end else if (position < after_data) begin
            watch_in_read_data :
            assert (data_tag[q].seq == watch_seq && data_tag[q].epoch == watch_epoch &&
                data_tag[q].nibble == watch_nibble && (!data_tag[q].ram_read || data_tag[q].read));
            if (data_tag[q].ram_read) begin
              watch_read_data_view :
              assert (same_view(
                  lookup_view(
                      data_ctrl[q][watch_nibble],
                      {
                        slot_content(data_slot[q][1]), slot_content(data_slot[q][0])
                      },
                      watch_epoch
                  ),
                  watch_view
              ));
            end else if (data_tag[q].read) begin
              watch_read_data_miss : assert (!watch_view.found);
            end
          end else if (position < after_macro) begin
            watch_in_macro :
            assert (macro_tag[q].seq == watch_seq && macro_tag[q].epoch == watch_epoch &&
                macro_tag[q].nibble == watch_nibble && (!macro_tag[q].ram_read || macro_tag[q].read));
            if (macro_tag[q].ram_read) begin
              watch_macro_view :
              assert (same_view(
                  lookup_view(
                      ctrl_rdata[q][watch_nibble],
                      {
                        slot_content(slot_rdata[q][1]), slot_content(slot_rdata[q][0])
                      },
                      watch_epoch
                  ),
                  watch_view
              ));
            end else if (macro_tag[q].read) begin
              watch_macro_miss : assert (!watch_view.found);
            end
          end else if (position < after_access) begin
            watch_in_address :
            assert (access_tag[q].seq == watch_seq && access_tag[q].epoch == watch_epoch &&
                access_tag[q].nibble == watch_nibble && (!access_tag[q].ram_read || access_tag[q].read));
            if (access_tag[q].ram_read) begin
              watch_address_index : assert (access_index[q] == watch_index);
              watch_address_view :
              assert (same_view(
                  lookup_view(chain[q][0].ctrl, chain[q][0].slot, watch_epoch), watch_view
              ));
            end else if (access_tag[q].read) begin
              watch_address_miss : assert (!watch_view.found);
            end
          end else if (position < after_keys) begin
            watch_in_key_fifo :
            assert (key_req.seq == watch_seq && key_req.epoch == watch_epoch &&
                key_req.index[INDEX_W-1:0] == watch_index);
          end else begin
            watch_in_descriptor :
            assert (in_valid[q] && in_desc.seq == watch_seq && in_desc.epoch == watch_epoch &&
                in_desc.hdr.label == watch_label && in_desc.base == watch_base);
          end
        end
      end
    end

    for (genvar k = 0; k < 4; k++) begin : g_chain
      always_comb begin
        if (to_read && !sweeping) begin
          watch_view_kept :
          assert (same_view(
              lookup_view(chain[q][k].ctrl, chain[q][k].slot, watch_epoch), watch_view
          ));
        end
      end
    end

    // Writes on their way keep what the committed epoch finds
    for (genvar r = 0; r < PIPES; r++) begin : g_queued
      for (genvar k = 0; k < 4; k++) begin : g_chain
        always_comb begin
          if (checking && !sweeping) begin
            queued_view_kept :
            assert (same_view(
                lookup_view(chain[r][k].ctrl, chain[r][k].slot, epoch.tag), g_image.view_before
            ));
          end
        end
      end
    end

    for (genvar p = 0; p < PIPES; p++) begin : g_reads
      always_comb begin
        if (checking) begin
          unanswered_counted :
          assert ((((seq_next[0] == p[0]) ? seq_next : seq_next + 1'b1) - rsp_next[p]) ==
              {HELD_W'(in_valid[p]) + HELD_W'(key_count[p]) + HELD_W'(access_valid[p]) +
               HELD_W'(macro_valid[p]) + HELD_W'(data_valid[p]) + HELD_W'(rsp_valid[p]), 1'b0});
          reads_counted :
          assert (epoch.rd_next[p] == rsp_next[p] + {HELD_W'(rsp_valid[p]) +
              HELD_W'(data_valid[p]) + HELD_W'(macro_valid[p]) + HELD_W'(access_valid[p]), 1'b0});
          if (pipe_passed[p]) begin
            passed_after_reads : assert ($signed(epoch.rd_next[p] - boundary) >= 0);
          end
        end
      end
    end

    // Invariants of the engine
    always_comb begin
      if (checking) begin
        sweep_image :
        assert (!sweeping ? g_image.ctrl_known :
            (g_image.slot_known == '0 && (!g_image.ctrl_known || g_image.ctrl == '0)));
        if (!sweeping) begin
          image_pointed_known : assert (g_image.selected_known);
        end
        if (rmw_state == RMW_SWEEP) begin
          sweep_ahead :
          assert (g_image.ctrl_known ==
              (watch_word < g_engine.u_engine.u_core.u_rmw.sweep_word[INDEX_W-NIBBLE_W-1:0]));
        end
        if (rmw_state == RMW_DRAIN) begin
          sweep_drained : assert (g_image.ctrl_known);
        end
        if (g_image.ctrl_known) begin
          shadow_matches : assert (shadow_word[watch_nibble] == g_image.ctrl);
        end
        if ((rmw_state == RMW_MODIFY || rmw_state == RMW_WRITE) &&
            (rmw_index[INDEX_W-1:NIBBLE_W] == watch_word) && g_image.ctrl_known) begin
          shadow_read_matches : assert (shadow_rdata[watch_nibble] == g_image.ctrl);
        end
        if (rmw_state == RMW_WRITE) begin
          write_held :
          assert (g_engine.u_engine.u_core.u_rmw.pending.ctrl == g_engine.u_engine.u_core.u_rmw.new_word &&
              g_engine.u_engine.u_core.u_rmw.pending.index[INDEX_W-1:0] == rmw_index &&
              g_engine.u_engine.u_core.u_rmw.pending.slot_num == !g_engine.u_engine.u_core.u_rmw.new_ctrl.sel &&
              g_engine.u_engine.u_core.u_rmw.pending.slot_we ==
                  (g_engine.u_engine.u_core.u_rmw.op == RMW_OP_STAGE) &&
              g_engine.u_engine.u_core.u_rmw.pending.ctrl_we &&
              g_engine.u_engine.u_core.u_rmw.pending.slot == g_engine.u_engine.u_core.u_rmw.op_slot &&
              g_engine.u_engine.u_core.u_rmw.pending_write == g_engine.u_engine.u_core.u_rmw.write_needed);
        end
        if (rmw_state == RMW_MODIFY || rmw_state == RMW_WRITE) begin
          rmw_before_commit : assert (!commit_ready);
        end
        if (g_engine.u_engine.u_core.u_pass.state != PASS_IDLE) begin
          pass_owner :
          assert (g_engine.u_engine.u_core.u_pass.abort_pass ?
                      (g_engine.u_engine.u_core.u_seq.state == SEQ_ABORT) :
                      (commit_state == COMMIT_RETIRE));
        end
        if (!stage_open) begin
          commit_quiet :
          assert (rmw_state == RMW_IDLE && replica_idle == '1 && !pass_busy && !commit_ready);
        end
        // Frames numbered past the boundary wait behind the old ones, so the wait stays short
        if (commit_state == COMMIT_WAIT) begin
          wait_short : assert (seq_next - boundary <= SEQ_W'(2 * (KEY_FIFO_DEPTH + 8)));
        end
        if (to_read && (watch_epoch != epoch.tag)) begin
          old_frame_waits :
          assert (!stage_open && (commit_state == COMMIT_LATCH || commit_state == COMMIT_WAIT) &&
              ((commit_state == COMMIT_LATCH) ? ($signed(
              seq_next - watch_seq
          ) > 0) : ($signed(
              boundary - watch_seq
          ) > 0)));
        end
        if (tracked && (watch_epoch != epoch.tag) && (commit_state == COMMIT_WAIT)) begin
          old_frame_below : assert ($signed(boundary - watch_seq) > 0);
        end
      end
    end
  end

endmodule
