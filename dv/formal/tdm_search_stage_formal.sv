// Search stage proof harness

module tdm_search_stage_formal
  import tdm_pkg::*;
#(
  parameter int unsigned LEVEL = 1,
  parameter int unsigned LEVELS = 4,
  parameter int unsigned M_MAX = 2,
  parameter int unsigned CTX_DEPTH = 4,
  parameter bit PROGRESS = 1'b0,
  parameter int unsigned PATIENCE = 64
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic                           in_valid,
  input logic                           out_ready,
  input logic [LAYER_W-1:0]             layers,
  input tdm_mod_e [MAX_LAYERS-1:0]      mods,
  input logic [M_W-1:0]                 m,
  input logic                           adaptive_en,
  input logic [CNT_W-1:0]               count,
  input logic                           erased,
  input logic                           marker,
  input logic                           bank,
  input logic                           last_of_prb,
  input logic                           no_state,
  input logic [SEQ_W-1:0]               seq,
  input logic                           load_set_valid,
  input logic                           load_set_erase,
  input logic                           load_bank,
  input logic [3:0]                     load_level,
  input logic                           abort,
  input logic [JOB_QUEUE_DEPTH-1:0]     ended,
  input logic [WDOG_W-1:0]              watchdog_limit,
  input logic                           pick
);

  // Context queue, its head and the output register
  localparam int unsigned HELD_MAX = CTX_DEPTH + 2;
  localparam int unsigned HELD_W = $clog2(HELD_MAX + 2);
  localparam int unsigned WAIT_W = $clog2(PATIENCE + 1);

  tdm_search_pkg::stage_tok_t in_tok;
  tdm_search_pkg::stage_tok_t out_tok;
  tdm_search_pkg::job_params_t params;
  logic in_ready;
  logic out_valid;
  logic [1:0] bank_free;
  logic watchdog_hit;
  logic [SEQ_W-1:0] watchdog_seq;
  logic [PRB_W-1:0] watchdog_prb;
  logic [HELD_W-1:0] held;
  logic [HELD_W-1:0] ahead;
  logic tracking;
  logic mark;
  logic marked_out;
  logic push;
  logic pop;

  // Build the token with the mark in re_idx and the data path fields at zero. The stage reads
  // the job's entry at the start alone, so every entry can hold the token's own fields.
  always_comb begin
    params.layers = layers;
    params.mods = mods;
    params.m = m;
    params.adaptive_en = adaptive_en;
    in_tok = '0;
    in_tok.count = count;
    in_tok.flags.erased = erased;
    in_tok.flags.marker = marker;
    in_tok.flags.bank = bank;
    in_tok.flags.last_of_prb = last_of_prb;
    in_tok.flags.no_state = no_state;
    in_tok.seq = seq;
    in_tok.re_idx = RE_IDX_W'(mark);
  end

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign marked_out = out_tok.re_idx[0];

  tdm_search_stage #(
    .LEVEL(LEVEL),
    .LEVELS(LEVELS),
    .M_MAX(M_MAX)
  ) u_stage (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_tok(in_tok),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_tok(out_tok),
    .jobs({JOB_QUEUE_DEPTH{params}}),
    .load_valid(1'b0),
    .load_bank(load_bank),
    .load_level(load_level),
    .load_addr('0),
    .load_data('0),
    .load_set_valid(load_set_valid),
    .load_set_erase(load_set_erase),
    .load_tag('0),
    .bank_free(bank_free),
    .abort(abort),
    .ended(ended),
    .watchdog_limit(watchdog_limit),
    .watchdog_hit(watchdog_hit),
    .watchdog_seq(watchdog_seq),
    .watchdog_prb(watchdog_prb)
  );

  // Shrink the context queue, the one size that the stage does not take as a parameter
  defparam u_stage.u_ctx.DEPTH = CTX_DEPTH;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Hold a stalled token and its fields
  logic past_stall;
  logic [$bits(in_tok)-1:0] past_tok;
  logic [$bits(params)-1:0] past_params;

  always_ff @(posedge clk) begin
    past_stall <= rst_n && in_valid && !in_ready;
    past_tok <= in_tok;
    past_params <= params;
  end

  always_comb begin
    if (started && rst_n && past_stall) begin
      assume (in_valid);
      assume (in_tok == past_tok);
      assume (params == past_params);
    end
  end

  // Mark one token, chosen freely, and count the tokens ahead of it
  assign mark = pick && !tracking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      tracking <= 1'b0;
      ahead <= '0;
    end else begin
      held <= held + HELD_W'(push) - HELD_W'(pop);
      if (push && mark) begin
        tracking <= 1'b1;
        ahead <= held - HELD_W'(pop);
      end else if (pop && tracking && ahead == '0) begin
        tracking <= 1'b0;
      end else if (pop && tracking) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // Check order, loss, duplicates and the bound on tokens inside
  always_comb begin
    if (started && rst_n && !PROGRESS) begin
      if (pop) begin
        assert (held != '0);
        assert (marked_out == (tracking && ahead == '0));
      end
      assert (held <= HELD_W'(HELD_MAX));
      if (tracking) begin
        assert (ahead < held);
      end
    end
  end

  // Invariants of the order check. They tie the mark to its place in the output register, the
  // head of the context queue or the queue's storage, so that the proof does not have to find them.
  if (!PROGRESS) begin : g_order
    localparam int unsigned CTX_PTR_W = $clog2(CTX_DEPTH);
    localparam int unsigned STORED_W = $clog2(CTX_DEPTH + 1);
    localparam int unsigned UPPER_W = NUM_LEVELS - 1 - LEVEL;
    localparam int unsigned LOWER_W = (LEVEL > 0) ? LEVEL : 1;
    localparam int unsigned MARK_BIT = $bits(tdm_re_flags_t) + $bits(tdm_prb_flags_t) + C_W
                                     + LOWER_W * VAL_W + CNT_W + MAX_M * UPPER_W * SYM_W;

    logic pending;
    logic past_mark;
    logic [HELD_W-1:0] leading;
    logic [CTX_PTR_W-1:0] offset;
    logic [HELD_W-1:0] place;
    logic stored_mark;

    // Keep the mark that a started token took into the queue
    always_ff @(posedge clk) begin
      past_mark <= mark;
    end

    // A token whose later pairs still issue is in the queue but not yet taken
    assign pending = u_stage.pair != '0;
    assign leading = HELD_W'(out_valid) + HELD_W'(u_stage.u_ctx.head_valid);

    always_comb begin
      if (started && rst_n) begin
        assert (u_stage.ctx_in[MARK_BIT] == u_stage.ctx_in.re_idx[0]);
        assert (u_stage.u_ctx.stored <= STORED_W'(CTX_DEPTH));
        assert (u_stage.u_ctx.write_ptr == CTX_PTR_W'(u_stage.u_ctx.read_ptr
                                                       + CTX_PTR_W'(u_stage.u_ctx.stored)));
        assert (32'(held) + 32'(pending) == 32'(u_stage.u_ctx.stored) + 32'(u_stage.u_ctx.head_valid)
                                            + 32'(out_valid));
        if (out_valid) begin
          assert (marked_out == (tracking && ahead == '0));
        end
        if (u_stage.u_ctx.head_valid) begin
          assert (u_stage.ctx_out.re_idx[0] == (tracking && ahead == HELD_W'(out_valid)));
        end
        if (pending) begin
          assert (past_stall);
          assert (u_stage.pair <= u_stage.last_pair);
          assert (u_stage.u_ctx.stored != '0);
        end
        for (int unsigned entry = 0; entry < CTX_DEPTH; entry++) begin
          offset = CTX_PTR_W'(CTX_PTR_W'(entry) - u_stage.u_ctx.read_ptr);
          place = leading + HELD_W'(offset);
          stored_mark = u_stage.u_ctx.u_ram.g_model.storage[entry][MARK_BIT];
          if (32'(offset) < 32'(u_stage.u_ctx.stored)) begin
            if (place < held) begin
              assert (stored_mark == (tracking && ahead == place));
            end else begin
              assert (pending);
              assert (stored_mark == past_mark);
              if (stored_mark) begin
                assert (!tracking);
              end
            end
          end
        end
      end
    end
  end

  // Progress with the output ready: a token inside leaves within PATIENCE cycles
  if (PROGRESS) begin : g_progress
    logic [WAIT_W-1:0] waited;
    logic waiting;

    assign waiting = held != '0 && !pop;

    // Hold the output ready and leave the mark out
    always_comb begin
      assume (out_ready);
      assume (!pick);
    end

    // Count the cycles with a token inside and none leaving
    always_ff @(posedge clk) begin
      if (!rst_n || !waiting) begin
        waited <= '0;
      end else if (waited != WAIT_W'(PATIENCE)) begin
        waited <= waited + 1'b1;
      end
    end

    // Invariants of the stage that make the bound inductive
    localparam int unsigned CTX_PTR_W = $clog2(CTX_DEPTH);
    // The work flag heads the context entry, above the fields that the stage keeps of the token
    localparam int unsigned LOWER_W = (LEVEL > 0) ? LEVEL : 1;
    localparam int unsigned UPPER_W = NUM_LEVELS - 1 - LEVEL;
    localparam int unsigned WORK_BIT = 2 + SEQ_W + PRB_W + RE_IDX_W + $bits(tdm_re_flags_t)
                                     + $bits(tdm_prb_flags_t) + C_W + LOWER_W * VAL_W + CNT_W
                                     + MAX_M * UPPER_W * SYM_W;
    localparam int unsigned SLOT_W = 2;
    localparam int unsigned SLOTS = 4;
    localparam int unsigned CENTRE_STAGES = $clog2(LEVELS) + 9;
    localparam int unsigned COUNT_STAGES = 9;
    localparam int unsigned EXPAND_STAGES = 9;
    localparam int unsigned SORT_STAGES = 6;
    localparam int unsigned RES_PTR_W = 3;
    localparam int unsigned CHAIN = 1 + EXPAND_STAGES + SORT_STAGES;
    localparam int unsigned MERGE_LEVELS = $clog2(M_MAX);
    localparam int unsigned COUNT_W = 5;

    logic [COUNT_W-1:0] ctx_work;
    logic [COUNT_W-1:0] slots_busy;
    logic [COUNT_W-1:0] lists_in_flight;
    logic [CHAIN-1:0] chain_valid;
    logic [CHAIN-1:0] chain_last;
    logic [SLOTS-1:0] centre_due;
    logic [SLOTS-1:0] count_due;

    always_comb begin
      ctx_work = '0;
      for (int unsigned entry = 0; entry < CTX_DEPTH; entry++) begin
        if (CTX_PTR_W'(CTX_PTR_W'(entry) - u_stage.u_ctx.read_ptr) < u_stage.u_ctx.stored
            && u_stage.u_ctx.u_ram.g_model.storage[entry][WORK_BIT]) begin
          ctx_work = ctx_work + 1'b1;
        end
      end
      if (u_stage.u_ctx.head_valid && u_stage.u_ctx.out_data[WORK_BIT]) begin
        ctx_work = ctx_work + 1'b1;
      end
      slots_busy = COUNT_W'($countones(u_stage.slot_busy));
    end

    // Batches from the enumerator issue through the sort network, oldest at the top
    assign chain_valid = {u_stage.u_select.u_sort.valid[SORT_STAGES:1],
                          u_stage.u_expand.valid[EXPAND_STAGES:1], u_stage.u_expand.active};
    assign chain_last = {u_stage.u_select.u_sort.last[SORT_STAGES:1],
                         u_stage.u_expand.last[EXPAND_STAGES:1], u_stage.u_expand.issue_last};

    logic [MERGE_LEVELS:0][COUNT_W-1:0] merge_lists;
    logic [MERGE_LEVELS:0] merge_settled;

    assign merge_lists[0] = '0;
    assign merge_settled[0] = 1'b1;

    // Every list that leaves a merge level is the last of its RE
    for (genvar level = 0; level < MERGE_LEVELS; level++) begin : g_merge
      logic [MERGE_LEVELS:0] valid;
      logic [MERGE_LEVELS:0] last;

      assign valid = u_stage.u_select.g_level[level].u_merge.valid;
      assign last = u_stage.u_select.g_level[level].u_merge.last;
      assign merge_lists[level+1] = merge_lists[level] + COUNT_W'($countones(valid & last));
      assign merge_settled[level+1] = merge_settled[level] && (valid & ~last) == '0;
    end

    assign lists_in_flight = COUNT_W'(u_stage.u_expand.active)
      + COUNT_W'($countones(chain_valid[CHAIN-1:1] & chain_last[CHAIN-1:1]))
      + merge_lists[MERGE_LEVELS];

    // Centre and count results still on their way for each slot
    always_comb begin
      centre_due = '0;
      count_due = '0;
      for (int unsigned stage = 1; stage <= CENTRE_STAGES; stage++) begin
        if (u_stage.u_centre.valid[stage] && u_stage.u_centre.last[stage]) begin
          centre_due[u_stage.u_centre.slot[stage]] = 1'b1;
        end
      end
      for (int unsigned stage = 1; stage <= COUNT_STAGES; stage++) begin
        if (u_stage.u_count.valid[stage]) begin
          count_due[u_stage.u_count.slot[stage]] = 1'b1;
        end
      end
    end

    always_comb begin
      if (started && rst_n) begin
        assert (u_stage.u_ctx.stored <= ($clog2(CTX_DEPTH + 1))'(CTX_DEPTH));
        assert (u_stage.u_ctx.write_ptr == CTX_PTR_W'(u_stage.u_ctx.read_ptr
                                                       + CTX_PTR_W'(u_stage.u_ctx.stored)));
        assert (32'(held) == 32'(u_stage.u_ctx.stored) + 32'(u_stage.u_ctx.head_valid)
                             + 32'(out_valid));
        assert (u_stage.alloc_ptr == SLOT_W'(u_stage.enum_ptr + SLOT_W'(slots_busy)));
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          assert (u_stage.slot_busy[slot]
                  == (32'(SLOT_W'(SLOT_W'(slot) - u_stage.enum_ptr)) < 32'(slots_busy)));
          if (u_stage.slot_busy[slot] && !u_stage.slot_centred[slot]) begin
            assert (centre_due[slot]);
          end
          if (u_stage.slot_busy[slot] && !u_stage.slot_counted[slot]) begin
            assert (count_due[slot]);
          end
          if (u_stage.slot_busy[slot] && u_stage.slot_counted[slot]) begin
            assert (u_stage.slot_batches[slot] != '0 && u_stage.slot_batches[slot] <= M_W'(M_MAX));
          end
        end
        if (u_stage.u_count.valid[COUNT_STAGES]) begin
          assert (u_stage.count_batches != '0 && u_stage.count_batches <= M_W'(M_MAX));
        end
        assert (ctx_work == slots_busy + COUNT_W'(u_stage.gather_count)
                            + COUNT_W'(u_stage.u_gather.head_valid));
        assert (COUNT_W'(u_stage.gather_count) == COUNT_W'(u_stage.result_count) + lists_in_flight);
        if (u_stage.u_expand.active) begin
          assert (u_stage.u_expand.batches != '0 && u_stage.u_expand.batches <= M_W'(M_MAX));
          assert (u_stage.u_expand.batch < u_stage.u_expand.batches);
        end
        for (int unsigned position = 1; position < CHAIN; position++) begin
          if (chain_valid[position] && !chain_last[position]) begin
            assert (chain_valid[position-1] && chain_last[position-1]);
          end
        end
        // With M_MAX 2 the merge tree has one level, which holds the first list of an RE only
        if (u_stage.u_select.g_level[0].u_merge.pending_valid) begin
          assert (chain_valid[CHAIN-1] && chain_last[CHAIN-1]);
        end
        assert (merge_settled[MERGE_LEVELS]);
        assert (u_stage.u_gather.u_result.write_ptr == RES_PTR_W'(u_stage.u_gather.u_result.read_ptr
                                                          + RES_PTR_W'(u_stage.result_count)));
        assert (u_stage.u_gather.u_gather.write_ptr == RES_PTR_W'(u_stage.u_gather.u_gather.read_ptr
                                                          + RES_PTR_W'(u_stage.gather_count)));
      end
    end

    always_comb begin
      if (started && rst_n) begin
        assert (waited < WAIT_W'(PATIENCE));
      end
    end
  end

endmodule
