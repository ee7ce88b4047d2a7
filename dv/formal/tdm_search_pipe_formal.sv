// Search pipeline proof harness

module tdm_search_pipe_formal
  import tdm_pkg::*;
#(
  parameter int unsigned LEVELS = 2,
  parameter int unsigned M_MAX = 2,
  parameter bit PROGRESS = 1'b0,
  parameter int unsigned STAGE_PATIENCE = 64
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

  localparam int unsigned STAGE_HOLD = 20;
  localparam int unsigned HELD_MAX = LEVELS * STAGE_HOLD;
  localparam int unsigned HELD_W = $clog2(HELD_MAX + 2);
  localparam int unsigned PATIENCE = LEVELS * STAGE_PATIENCE;
  localparam int unsigned WAIT_W = $clog2(PATIENCE + 1);

  tdm_stream_if #(.T(tdm_tok_t)) tok_in ();
  tdm_stream_if #(.T(tdm_tok_t)) tok_out ();

  logic [LEVELS-1:0][1:0] bank_free;
  logic watchdog_hit;
  logic [TAG_W-1:0] watchdog_tag;
  logic [PRB_W-1:0] watchdog_prb;
  logic [HELD_W-1:0] held;
  logic [HELD_W-1:0] ahead;
  logic tracking;
  logic mark;
  logic marked_out;
  logic push;
  logic pop;

  // Token with the mark in re_idx, the data path fields at zero
  always_comb begin
    tok_in.data = '0;
    tok_in.data.job.layers = layers;
    tok_in.data.job.mods = mods;
    tok_in.data.job.m = m;
    tok_in.data.job.adaptive_en = adaptive_en;
    tok_in.data.count = count;
    tok_in.data.flags.erased = erased;
    tok_in.data.flags.marker = marker;
    tok_in.data.flags.bank = bank;
    tok_in.data.flags.last_of_prb = last_of_prb;
    tok_in.data.flags.no_state = no_state;
    tok_in.data.job.seq = seq;
    tok_in.data.re_idx = RE_IDX_W'(mark);
  end

  assign tok_in.valid = in_valid;
  assign tok_out.ready = out_ready;
  assign push = tok_in.valid && tok_in.ready;
  assign pop = tok_out.valid && tok_out.ready;
  assign marked_out = tok_out.data.re_idx[0];

  tdm_search_pipe #(
    .LEVELS(LEVELS),
    .M_MAX(M_MAX)
  ) u_pipe (
    .clk(clk),
    .rst_n(rst_n),
    .tok_i(tok_in),
    .tok_o(tok_out),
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
    .watchdog_tag(watchdog_tag),
    .watchdog_prb(watchdog_prb)
  );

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
  logic [$bits(tdm_tok_t)-1:0] past_tok;

  always_ff @(posedge clk) begin
    past_stall <= rst_n && in_valid && !tok_in.ready;
    past_tok <= tok_in.data;
  end

  always_comb begin
    if (started && rst_n && past_stall) begin
      assume (in_valid);
      assume (tok_in.data == past_tok);
    end
  end

  // Load only free banks, as the loader does
  always_comb begin
    if (load_set_valid && load_level < 4'(LEVELS)) begin
      assume (bank_free[load_level[$clog2(LEVELS)-1:0]][load_bank]);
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

  // Check order, loss, duplicates and the in-flight bound
  always_comb begin
    if (started && rst_n) begin
      if (pop) begin
        assert (held != '0);
        assert (marked_out == (tracking && ahead == '0));
      end
      assert (held <= HELD_W'(HELD_MAX));
    end
  end

  // Tokens, and the marked token, reach the output within the depth
  always_comb begin
    if (started && rst_n) begin
      cover (pop && !marked_out);
      cover (pop && marked_out);
    end
  end

  // Progress with the output always ready, every bank loaded, and tokens that need no search
  if (PROGRESS) begin : g_progress
    logic [WAIT_W-1:0] waited;
    logic waiting;
    logic [JOB_QUEUE_DEPTH-1:0] past_ended;

    // Jobs end only with an abort, which is held low here
    always_ff @(posedge clk) begin
      past_ended <= ended;
    end

    always_comb begin
      assume (out_ready);
      assume (!abort);
      if (started) begin
        assume (ended == past_ended);
      end
      if (in_valid) begin
        assume (bank_free == '0);
        assume (erased || marker || no_state);
      end
    end

    // Count cycles without output while no bank is free, as the bound checker does
    assign waiting = held != '0 && out_ready && !pop && bank_free == '0;

    always_ff @(posedge clk) begin
      if (!rst_n || !waiting) begin
        waited <= '0;
      end else if (waited != WAIT_W'(PATIENCE)) begin
        waited <= waited + 1'b1;
      end
    end

    always_comb begin
      if (started && rst_n) begin
        assert (waited < WAIT_W'(PATIENCE));
      end
    end
  end

endmodule
