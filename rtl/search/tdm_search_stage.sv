// K-best search stage

module tdm_search_stage #(
  parameter int unsigned LEVEL = 0,
  parameter int unsigned LEVELS = tdm_pkg::NUM_LEVELS,
  parameter int unsigned M_MAX = tdm_pkg::MAX_M
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         in_valid,
  output logic                         in_ready,
  input  tdm_search_pkg::stage_tok_t   in_tok,
  output logic                         out_valid,
  input  logic                         out_ready,
  output tdm_search_pkg::stage_tok_t   out_tok,
  input  tdm_search_pkg::job_params_t [tdm_pkg::JOB_QUEUE_DEPTH-1:0] jobs,
  input  logic                         load_valid,
  input  logic                         load_bank,
  input  logic [3:0]                   load_level,
  input  logic [tdm_pkg::SADDR_W-1:0]  load_addr,
  input  logic [tdm_pkg::SWORD_W-1:0]  load_data,
  input  logic                         load_set_valid,
  input  logic                         load_set_erase,
  input  logic [tdm_pkg::SEQ_W+tdm_pkg::PRB_W-1:0] load_tag,
  output logic [1:0]                   bank_free,
  input  logic                         abort,
  input  logic [tdm_pkg::JOB_QUEUE_DEPTH-1:0] ended,
  input  logic [tdm_pkg::WDOG_W-1:0]   watchdog_limit,
  output logic                         watchdog_hit,
  output logic [tdm_pkg::SEQ_W-1:0]    watchdog_seq,
  output logic [tdm_pkg::PRB_W-1:0]    watchdog_prb
);

  import tdm_pkg::*;
  import tdm_search_pkg::*;

  localparam int unsigned ROW = LEVEL / 2;
  localparam int unsigned COLS = LEVELS / 2;
  localparam int unsigned LANES = 2;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned CTX_DEPTH = 16;
  localparam int unsigned RES_DEPTH = 8;
  localparam int unsigned LAST_W = 6;
  localparam int unsigned ROW_W = VAL_W + 1;
  localparam int unsigned INDEX_W = (M_MAX > 1) ? $clog2(M_MAX) : 1;
  localparam int unsigned POS_W = $clog2(M_MAX * MAX_CHILDREN);
  localparam int unsigned CAND_W = $clog2(M_MAX * MAX_CHILDREN + 1);
  localparam int unsigned ELEM_W = 1 + MET_W + POS_W + INDEX_W + RANK_W;
  localparam int unsigned ROWS = MAX_CHILDREN;
  localparam logic [SADDR_W-1:0] ROW_ADDR = SADDR_W'(SA_RRED + MAX_LAYERS * ROW);
  localparam logic [SADDR_W-1:0] RCP_ADDR = SADDR_W'(SA_RCP_RED + ROW);

  typedef logic [M_MAX-1:0][ELEM_W-1:0] list_t;

  // Levels kept in the context queue, symbols above this stage and targets below it
  localparam int unsigned UPPER = NUM_LEVELS - 1 - LEVEL;
  localparam int unsigned UPPER_W = (UPPER > 0) ? UPPER : 1;
  localparam int unsigned LOWER_W = (LEVEL > 0) ? LEVEL : 1;

  // A token enters with zero symbols at this level and below, a work token leaves with a new
  // list, and no later stage reads the targets of this level and above, so the queue keeps
  // neither the metrics nor those symbols and targets.
  typedef struct packed {
    logic work;
    logic holds_bank;
    logic root;
    logic [SEQ_W-1:0] seq;
    logic [PRB_W-1:0] prb;
    logic [RE_IDX_W-1:0] re_idx;
    tdm_re_flags_t flags;
    tdm_prb_flags_t prb_flags;
    logic [C_W-1:0] c_eff;
    logic signed [LOWER_W-1:0][VAL_W-1:0] yred;
    logic [CNT_W-1:0] count;
    logic signed [MAX_M-1:0][UPPER_W-1:0][SYM_W-1:0] sym;
  } ctx_t;

  // Coefficient banks
  tdm_cval_t [1:0][COLS-1:0] bank_row;
  tdm_rcp_t [1:0] bank_rcp;
  logic [1:0] bank_valid;
  logic [1:0] bank_erase;
  logic [1:0][LAST_W-1:0] last_inside;
  logic load_here;

  // The bound checker alone reads the tags
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][SEQ_W+PRB_W-1:0] bank_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign load_here = (load_level == 4'(LEVEL));

  always_ff @(posedge clk) begin
    if (load_valid && load_here) begin
      for (int unsigned col = 0; col < COLS; col++) begin
        if (load_addr == ROW_ADDR + SADDR_W'(col)) begin
          bank_row[load_bank][col] <= load_data;
        end
      end
      if (load_addr == RCP_ADDR) begin
        bank_rcp[load_bank] <= load_data[$bits(tdm_rcp_t)-1:0];
      end
    end
    if (load_set_valid && load_here) begin
      bank_tag[load_bank] <= load_tag;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_free
    assign bank_free[bank] = !bank_valid[bank] && (last_inside[bank] == '0);
  end

  // Token at the input
  job_params_t job;
  logic [4:0] two_l;
  logic used;
  logic root;
  logic needs_bank;
  logic out_holds_bank;
  logic bank_ok;
  logic erase_now;
  logic work;
  logic [M_W-1:0] survivors;
  logic [M_W-1:0] m_eff;
  logic [M_W-1:0] pair;
  logic [M_W-1:0] last_pair;
  logic [2:0] widest;
  logic [M_W-1:0] children;
  logic [SLOT_W-1:0] alloc_ptr;
  logic [SLOT_W-1:0] active_slot;
  logic [SLOTS-1:0] slot_busy;
  logic ctx_in_ready;
  logic start;
  logic issue;
  logic pop;

  // Read the job's fields from the pipeline's table
  assign job = jobs[in_tok.seq];
  assign two_l = top_levels(job.layers, 5'(LEVELS));
  assign used = 5'(LEVEL) < two_l;
  assign root = 5'(LEVEL + 1) == two_l;
  // A token of a PRB with state uses its bank, erased or not, unless its job has ended. The
  // decision is taken once, at the input, and travels with the token to its release.
  assign needs_bank = !in_tok.flags.no_state && !ended[in_tok.seq];
  assign bank_ok = !needs_bank || bank_valid[in_tok.flags.bank];
  assign erase_now = !needs_bank || bank_erase[in_tok.flags.bank];
  assign work = needs_bank && !bank_erase[in_tok.flags.bank] && !in_tok.flags.erased
             && !in_tok.flags.marker && used;

  always_comb begin
    if (root || in_tok.count == '0) begin
      survivors = M_W'(1);
    end else if (in_tok.count > M_W'(M_MAX)) begin
      survivors = M_W'(M_MAX);
    end else begin
      survivors = in_tok.count;
    end
    if (job.m == '0) begin
      m_eff = M_W'(1);
    end else if (job.m > M_W'(M_MAX)) begin
      m_eff = M_W'(M_MAX);
    end else begin
      m_eff = job.m;
    end
    widest = '0;
    for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
      if (LAYER_W'(layer) < job.layers && mod_half_bits(job.mods[layer]) > widest) begin
        widest = mod_half_bits(job.mods[layer]);
      end
    end
    children = (widest >= 3'd3) ? M_W'(MAX_CHILDREN) : M_W'(1) << widest;
  end

  assign last_pair = (survivors - 1'b1) >> 1;

  // Start a token when its bank, a context entry and for work a slot are free; pairs follow.
  // The later pairs of a started RE are issued even if an abort has ended its job meanwhile,
  // because work then reads differently and the RE would never leave.
  assign start = in_valid && (pair == '0) && bank_ok && ctx_in_ready && (!work || !slot_busy[alloc_ptr]);
  assign issue = (pair != '0) || (start && work);
  assign pop = issue ? (pair == last_pair) : start;
  assign in_ready = pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair <= '0;
      alloc_ptr <= '0;
    end else begin
      if (issue) begin
        pair <= (pair == last_pair) ? '0 : pair + 1'b1;
      end
      if (start && work) begin
        alloc_ptr <= alloc_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      active_slot <= alloc_ptr;
    end
  end

  // Bank valid bits drop when the PRB's last token starts and the bank frees once it has left.
  // An abort clears the valid bits only. A last token already inside keeps its bank until it
  // leaves, because it was counted with the decision that it carries.
  logic out_last_leaves;

  assign out_last_leaves = out_valid && out_ready && out_tok.flags.last_of_prb && out_holds_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_valid <= '0;
      bank_erase <= '0;
      last_inside <= '0;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        logic enters;
        logic leaves;
        enters = start && in_tok.flags.last_of_prb && needs_bank && (in_tok.flags.bank == 1'(bank));
        leaves = out_last_leaves && (out_tok.flags.bank == 1'(bank));
        if (abort) begin
          bank_valid[bank] <= 1'b0;
          bank_erase[bank] <= 1'b0;
        end else if (load_set_valid && load_here && (load_bank == 1'(bank))) begin
          bank_valid[bank] <= 1'b1;
          bank_erase[bank] <= load_set_erase;
        end else if (enters) begin
          bank_valid[bank] <= 1'b0;
        end
        if (enters && !leaves) begin
          last_inside[bank] <= last_inside[bank] + 1'b1;
        end else if (leaves && !enters) begin
          last_inside[bank] <= last_inside[bank] - 1'b1;
        end
      end
    end
  end

  // Context queue
  logic ctx_out_valid;
  logic ctx_out_ready;
  ctx_t ctx_in;
  ctx_t ctx_out;

  stage_tok_t ctx_out_tok;

  // Pack the token without its metrics, lower symbols and upper targets
  always_comb begin
    ctx_in.work = work;
    ctx_in.holds_bank = needs_bank;
    ctx_in.root = root;
    ctx_in.seq = in_tok.seq;
    ctx_in.prb = in_tok.prb;
    ctx_in.re_idx = in_tok.re_idx;
    ctx_in.flags = in_tok.flags;
    ctx_in.flags.erased = in_tok.flags.erased || erase_now;
    ctx_in.prb_flags = in_tok.prb_flags;
    ctx_in.c_eff = in_tok.c_eff;
    for (int unsigned level = 0; level < LOWER_W; level++) begin
      ctx_in.yred[level] = (LEVEL > 0) ? in_tok.yred[level] : '0;
    end
    ctx_in.count = in_tok.count;
    ctx_in.sym = '0;
    for (int unsigned entry = 0; entry < MAX_M; entry++) begin
      for (int unsigned level = LEVEL + 1; level < NUM_LEVELS; level++) begin
        ctx_in.sym[entry][level-LEVEL-1] = in_tok.sym[entry][level];
      end
    end
  end

  // Unpack it with zeros in their place
  always_comb begin
    ctx_out_tok = '0;
    ctx_out_tok.seq = ctx_out.seq;
    ctx_out_tok.prb = ctx_out.prb;
    ctx_out_tok.re_idx = ctx_out.re_idx;
    ctx_out_tok.flags = ctx_out.flags;
    ctx_out_tok.prb_flags = ctx_out.prb_flags;
    ctx_out_tok.c_eff = ctx_out.c_eff;
    for (int unsigned level = 0; level < LOWER_W; level++) begin
      ctx_out_tok.yred[level] = (LEVEL > 0) ? ctx_out.yred[level] : '0;
    end
    ctx_out_tok.count = ctx_out.count;
    for (int unsigned entry = 0; entry < MAX_M; entry++) begin
      for (int unsigned level = LEVEL + 1; level < NUM_LEVELS; level++) begin
        ctx_out_tok.sym[entry][level] = ctx_out.sym[entry][level-LEVEL-1];
      end
    end
  end

  tdm_search_ctx #(
    .WIDTH($bits(ctx_t)),
    .DEPTH(CTX_DEPTH)
  ) u_ctx (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(start),
    .in_ready(ctx_in_ready),
    .in_data(ctx_in),
    .out_valid(ctx_out_valid),
    .out_ready(ctx_out_ready),
    .out_data(ctx_out)
  );

  // Real row of this level
  logic signed [LEVELS-1:0][ROW_W-1:0] row;
  tdm_cval_t [COLS-1:0] row_words;

  assign row_words = bank_row[in_tok.flags.bank];

  always_comb begin
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (level <= LEVEL) begin
        row[level] = '0;
      end else if ((LEVEL % 2) == (level % 2)) begin
        row[level] = ROW_W'(row_words[level/2].re);
      end else if ((LEVEL % 2) == 0) begin
        row[level] = -ROW_W'(row_words[level/2].im);
      end else begin
        row[level] = ROW_W'(row_words[level/2].im);
      end
    end
  end

  // Survivor pair for the centre unit
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0][INDEX_W-1:0] lane_index;
  logic signed [LANES-1:0][LEVELS-1:0][SYM_W-1:0] lane_sym;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [M_W-1:0] survivor;
      survivor = M_W'(pair << 1) + M_W'(lane);
      lane_valid[lane] = issue && (survivor < survivors);
      lane_index[lane] = INDEX_W'(survivor);
      for (int unsigned level = 0; level < LEVELS; level++) begin
        lane_sym[lane][level] = (root || survivor >= M_W'(M_MAX)) ? '0
                              : in_tok.sym[INDEX_W'(survivor)][level];
      end
    end
  end

  logic centre_valid;
  logic [LANES-1:0] centre_lane_valid;
  logic [LANES-1:0][INDEX_W-1:0] centre_index;
  logic [SLOT_W-1:0] centre_slot;
  logic centre_last;
  logic signed [LANES-1:0][B_W-1:0] centre_b;
  logic signed [LANES-1:0][X0_W-1:0] centre_x0;
  logic [LANES-1:0] centre_dir;

  tdm_search_centre #(
    .LEVEL(LEVEL),
    .LEVELS(LEVELS),
    .LANES(LANES),
    .INDEX_W(INDEX_W),
    .SLOT_W(SLOT_W)
  ) u_centre (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(issue),
    .in_lane_valid(lane_valid),
    .in_index(lane_index),
    .in_slot((pair == '0) ? alloc_ptr : active_slot),
    .in_last(pair == last_pair),
    .in_sym(lane_sym),
    .in_row(row),
    .in_yred(in_tok.yred[LEVEL]),
    .in_rcp(bank_rcp[in_tok.flags.bank]),
    .out_valid(centre_valid),
    .out_lane_valid(centre_lane_valid),
    .out_index(centre_index),
    .out_slot(centre_slot),
    .out_last(centre_last),
    .out_b(centre_b),
    .out_x0(centre_x0),
    .out_dir(centre_dir)
  );

  // Child counts; their latency is below the centre's, so counts land first
  logic [M_MAX-1:0][MET_W-1:0] start_pm;
  logic count_valid;
  logic [SLOT_W-1:0] count_slot;
  logic [ROWS:1][CAND_W-1:0] count_base;
  logic [CAND_W-1:0] count_evaluated;
  logic [M_W-1:0] count_batches;
  logic count_cut;

  always_comb begin
    for (int unsigned index = 0; index < M_MAX; index++) begin
      start_pm[index] = (root || M_W'(index) >= survivors) ? '0 : in_tok.metric[index];
    end
  end

  tdm_search_count #(
    .LEVEL(LEVEL),
    .M_MAX(M_MAX),
    .SLOT_W(SLOT_W)
  ) u_count (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(start && work),
    .in_slot(alloc_ptr),
    .in_pm(start_pm),
    .in_survivors(survivors),
    .in_layers(job.layers),
    .in_children(children),
    .in_m(m_eff),
    .in_c_eff(in_tok.c_eff),
    .in_adaptive(job.adaptive_en),
    .in_root(root),
    .watchdog_limit(watchdog_limit),
    .out_valid(count_valid),
    .out_slot(count_slot),
    .out_base(count_base),
    .out_evaluated(count_evaluated),
    .out_batches(count_batches),
    .out_cut(count_cut)
  );

  // Slot table
  logic signed [SLOTS-1:0][M_MAX-1:0][B_W-1:0] slot_b;
  logic signed [SLOTS-1:0][M_MAX-1:0][X0_W-1:0] slot_x0;
  logic [SLOTS-1:0][M_MAX-1:0] slot_dir;
  logic [SLOTS-1:0][M_MAX-1:0][MET_W-1:0] slot_pm;
  logic signed [SLOTS-1:0][VAL_W-1:0] slot_diag;
  logic [SLOTS-1:0][M_W-1:0] slot_m;
  logic [SLOTS-1:0][ROWS:1][CAND_W-1:0] slot_base;
  logic [SLOTS-1:0][CAND_W-1:0] slot_evaluated;
  logic [SLOTS-1:0][M_W-1:0] slot_batches;
  logic [SLOTS-1:0] slot_cut;
  logic [SLOTS-1:0][SEQ_W-1:0] slot_seq;
  logic [SLOTS-1:0][PRB_W-1:0] slot_prb;
  logic [SLOTS-1:0] slot_centred;
  logic [SLOTS-1:0] slot_counted;
  logic [SLOT_W-1:0] enum_ptr;
  logic enum_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
      slot_centred <= '0;
      slot_counted <= '0;
      enum_ptr <= '0;
    end else begin
      if (start && work) begin
        slot_busy[alloc_ptr] <= 1'b1;
        slot_centred[alloc_ptr] <= 1'b0;
        slot_counted[alloc_ptr] <= 1'b0;
      end
      if (centre_valid && centre_last) begin
        slot_centred[centre_slot] <= 1'b1;
      end
      if (count_valid) begin
        slot_counted[count_slot] <= 1'b1;
      end
      if (enum_start) begin
        slot_busy[enum_ptr] <= 1'b0;
        enum_ptr <= enum_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    // Clear the parents of a new RE, so that unused survivors carry zeros rather than stale data
    if (start && work) begin
      slot_b[alloc_ptr] <= '0;
      slot_x0[alloc_ptr] <= '0;
      slot_dir[alloc_ptr] <= '0;
      slot_pm[alloc_ptr] <= start_pm;
      slot_diag[alloc_ptr] <= row_words[ROW].re;
      slot_m[alloc_ptr] <= m_eff;
      slot_seq[alloc_ptr] <= in_tok.seq;
      slot_prb[alloc_ptr] <= in_tok.prb;
    end
    if (centre_valid) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (centre_lane_valid[lane]) begin
          slot_b[centre_slot][centre_index[lane]] <= centre_b[lane];
          slot_x0[centre_slot][centre_index[lane]] <= centre_x0[lane];
          slot_dir[centre_slot][centre_index[lane]] <= centre_dir[lane];
        end
      end
    end
    if (count_valid) begin
      slot_base[count_slot] <= count_base;
      slot_evaluated[count_slot] <= count_evaluated;
      slot_batches[count_slot] <= count_batches;
      slot_cut[count_slot] <= count_cut;
    end
  end

  // Enumerator start, limited by the room left in the result queue
  logic expand_can_start;
  logic gather_in_ready;

  // An RE holds a parent entry from its enumeration start until its list moves to the head
  // register, so a free entry also guarantees room for its final list in the result queue
  assign enum_start = slot_busy[enum_ptr] && slot_centred[enum_ptr] && slot_counted[enum_ptr]
                   && expand_can_start && gather_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watchdog_hit <= 1'b0;
    end else begin
      watchdog_hit <= enum_start && slot_cut[enum_ptr];
    end
  end

  // Name the RE of the report
  always_ff @(posedge clk) begin
    if (enum_start) begin
      watchdog_seq <= slot_seq[enum_ptr];
      watchdog_prb <= slot_prb[enum_ptr];
    end
  end

  // Read the parents one cycle after the start. The slot cannot be written again before then,
  // because a new RE takes it no earlier than that cycle and its results come much later.
  logic parents_load;
  logic [SLOT_W-1:0] parents_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parents_load <= 1'b0;
    end else begin
      parents_load <= enum_start;
    end
  end

  always_ff @(posedge clk) begin
    if (enum_start) begin
      parents_slot <= enum_ptr;
    end
  end

  logic batch_valid;
  logic batch_last;
  logic [BATCH-1:0][ELEM_W-1:0] batch_elems;

  tdm_search_expand #(
    .M_MAX(M_MAX)
  ) u_expand (
    .clk(clk),
    .rst_n(rst_n),
    .can_start(expand_can_start),
    .start(enum_start),
    .start_base(slot_base[enum_ptr]),
    .start_evaluated(slot_evaluated[enum_ptr]),
    .start_batches(slot_batches[enum_ptr]),
    .parents_load(parents_load),
    .parents_b(slot_b[parents_slot]),
    .parents_x0(slot_x0[parents_slot]),
    .parents_dir(slot_dir[parents_slot]),
    .parents_pm(slot_pm[parents_slot]),
    .parents_diag(slot_diag[parents_slot]),
    .out_valid(batch_valid),
    .out_last(batch_last),
    .out_elems(batch_elems)
  );

  // Selection network
  logic list_valid;
  list_t list_elems;

  // The bound checker alone reads these
  /* verilator lint_off UNUSEDSIGNAL */
  logic list_last;
  logic result_in_ready;
  logic gather_work;
  logic [$clog2(RES_DEPTH+1)-1:0] result_count;
  logic [$clog2(RES_DEPTH+1)-1:0] gather_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tdm_search_select #(
    .ELEM_W(ELEM_W),
    .M_MAX(M_MAX)
  ) u_select (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(batch_valid),
    .in_last(batch_last),
    .in_elems(batch_elems),
    .out_valid(list_valid),
    .out_last(list_last),
    .out_elems(list_elems)
  );

  // Survivor gather and output
  tdm_search_gather #(
    .LEVEL(LEVEL),
    .M_MAX(M_MAX),
    .RES_DEPTH(RES_DEPTH)
  ) u_gather (
    .clk(clk),
    .rst_n(rst_n),
    .list_valid(list_valid),
    .list_ready(result_in_ready),
    .list_elems(list_elems),
    .parents_valid(enum_start),
    .parents_ready(gather_in_ready),
    .parents_x0(slot_x0[enum_ptr]),
    .parents_dir(slot_dir[enum_ptr]),
    .parents_evaluated(slot_evaluated[enum_ptr]),
    .parents_cut(slot_cut[enum_ptr]),
    .parents_m(slot_m[enum_ptr]),
    .ctx_valid(ctx_out_valid),
    .ctx_ready(ctx_out_ready),
    .ctx_work(ctx_out.work),
    .ctx_holds_bank(ctx_out.holds_bank),
    .ctx_root(ctx_out.root),
    .ctx_tok(ctx_out_tok),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_tok(out_tok),
    .out_holds_bank(out_holds_bank),
    .head_load(gather_work),
    .result_count(result_count),
    .parents_count(gather_count)
  );

endmodule
