// K-best search pipeline

module tdm_search_pipe #(
  parameter int unsigned LEVELS = tdm_pkg::NUM_LEVELS,
  parameter int unsigned M_MAX = tdm_pkg::MAX_M
) (
  input  logic                                clk,
  input  logic                                rst_n,
  tdm_stream_if.dst                           tok_i,
  tdm_stream_if.src                           tok_o,
  input  logic                                load_valid,
  input  logic                                load_bank,
  input  logic [3:0]                          load_level,
  input  logic [tdm_pkg::SADDR_W-1:0]         load_addr,
  input  logic [tdm_pkg::SWORD_W-1:0]         load_data,
  input  logic                                load_set_valid,
  input  logic                                load_set_erase,
  input  logic [tdm_pkg::SEQ_W+tdm_pkg::PRB_W-1:0] load_tag,
  output logic [LEVELS-1:0][1:0]              bank_free,
  input  logic                                abort,
  input  logic [tdm_pkg::JOB_QUEUE_DEPTH-1:0] ended,
  input  logic [tdm_pkg::WDOG_W-1:0]          watchdog_limit,
  output logic                                watchdog_hit,
  output logic [tdm_pkg::TAG_W-1:0]           watchdog_tag,
  output logic [tdm_pkg::PRB_W-1:0]           watchdog_prb
);

  import tdm_pkg::*;
  import tdm_search_pkg::*;

  // Links, index LEVELS at the input and 0 at the output
  logic [LEVELS:0] link_valid;
  logic [LEVELS:0] link_ready;
  stage_tok_t link_tok[LEVELS+1];
  logic [LEVELS-1:0] stage_valid;
  logic [LEVELS-1:0] stage_ready;
  stage_tok_t stage_tok[LEVELS];
  logic [LEVELS-1:0] stage_watchdog;
  logic [LEVELS-1:0][SEQ_W-1:0] stage_watchdog_seq;
  logic [LEVELS-1:0][PRB_W-1:0] stage_watchdog_prb;
  logic [SEQ_W-1:0] pick_seq;
  logic [PRB_W-1:0] pick_prb;
  logic [SEQ_W-1:0] watchdog_seq;
  tdm_tok_t in_tok;
  tdm_tok_t out_tok;

  // Job table by sequence number. A sequence number goes to a new job only after the record of
  // the old one is written, which follows the old job's last token out of the pipeline, so an
  // entry holds while any token of its job is inside.
  job_params_t [JOB_QUEUE_DEPTH-1:0] job_params;
  logic [JOB_QUEUE_DEPTH-1:0][TAG_W-1:0] job_tag;
  logic unused_job;

  assign in_tok = tok_i.data;

  // Nothing after the front end reads the other job fields
  assign unused_job = ^{in_tok.job.first_prb, in_tok.job.prb_count, in_tok.job.delta, in_tok.job.c,
                        in_tok.job.lll_en, in_tok.job.swap_cap, in_tok.job.llr_scale};

  // Write the entry of every token that enters
  always_ff @(posedge clk) begin
    if (tok_i.valid && tok_i.ready) begin
      job_params[in_tok.job.seq].layers <= in_tok.job.layers;
      job_params[in_tok.job.seq].mods <= in_tok.job.mods;
      job_params[in_tok.job.seq].m <= in_tok.job.m;
      job_params[in_tok.job.seq].adaptive_en <= in_tok.job.adaptive_en;
      job_tag[in_tok.job.seq] <= in_tok.job.tag;
    end
  end

  // Drop the job fields at the input
  always_comb begin
    link_tok[LEVELS].seq = in_tok.job.seq;
    link_tok[LEVELS].prb = in_tok.prb;
    link_tok[LEVELS].re_idx = in_tok.re_idx;
    link_tok[LEVELS].flags = in_tok.flags;
    link_tok[LEVELS].prb_flags = in_tok.prb_flags;
    link_tok[LEVELS].c_eff = in_tok.c_eff;
    link_tok[LEVELS].yred = in_tok.yred;
    link_tok[LEVELS].count = in_tok.count;
    link_tok[LEVELS].metric = in_tok.metric;
    link_tok[LEVELS].sym = in_tok.sym;
  end

  assign link_valid[LEVELS] = tok_i.valid;
  assign tok_i.ready = link_ready[LEVELS];

  for (genvar level = 0; level < LEVELS; level++) begin : g_stage

    // Elastic buffer ahead of each stage
    tdm_elastic #(
      .T(stage_tok_t)
    ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(link_valid[level+1]),
      .in_ready(link_ready[level+1]),
      .in_data(link_tok[level+1]),
      .out_valid(stage_valid[level]),
      .out_ready(stage_ready[level]),
      .out_data(stage_tok[level])
    );

    tdm_search_stage #(
      .LEVEL(level),
      .LEVELS(LEVELS),
      .M_MAX(M_MAX)
    ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid[level]),
      .in_ready(stage_ready[level]),
      .in_tok(stage_tok[level]),
      .out_valid(link_valid[level]),
      .out_ready(link_ready[level]),
      .out_tok(link_tok[level]),
      .jobs(job_params),
      .load_valid(load_valid),
      .load_bank(load_bank),
      .load_level(load_level),
      .load_addr(load_addr),
      .load_data(load_data),
      .load_set_valid(load_set_valid),
      .load_set_erase(load_set_erase),
      .load_tag(load_tag),
      .bank_free(bank_free[level]),
      .abort(abort),
      .ended(ended),
      .watchdog_limit(watchdog_limit),
      .watchdog_hit(stage_watchdog[level]),
      .watchdog_seq(stage_watchdog_seq[level]),
      .watchdog_prb(stage_watchdog_prb[level])
    );
  end

  // Restore the job fields that tdm_llr and tdm_out read, the others leave as zero
  always_comb begin
    out_tok = '0;
    out_tok.job.seq = link_tok[0].seq;
    out_tok.job.tag = job_tag[link_tok[0].seq];
    out_tok.job.layers = job_params[link_tok[0].seq].layers;
    out_tok.job.mods = job_params[link_tok[0].seq].mods;
    out_tok.job.m = job_params[link_tok[0].seq].m;
    out_tok.job.adaptive_en = job_params[link_tok[0].seq].adaptive_en;
    out_tok.prb = link_tok[0].prb;
    out_tok.re_idx = link_tok[0].re_idx;
    out_tok.flags = link_tok[0].flags;
    out_tok.prb_flags = link_tok[0].prb_flags;
    out_tok.c_eff = link_tok[0].c_eff;
    out_tok.yred = link_tok[0].yred;
    out_tok.count = link_tok[0].count;
    out_tok.metric = link_tok[0].metric;
    out_tok.sym = link_tok[0].sym;
  end

  assign tok_o.valid = link_valid[0];
  assign tok_o.data = out_tok;
  assign link_ready[0] = tok_o.ready;

  // Pick the cut nearest the output, which is the oldest of the REs cut in the cycle
  always_comb begin
    logic nearer;
    nearer = 1'b0;
    pick_seq = '0;
    pick_prb = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (stage_watchdog[level] && !nearer) begin
        pick_seq = stage_watchdog_seq[level];
        pick_prb = stage_watchdog_prb[level];
      end
      nearer = nearer || stage_watchdog[level];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watchdog_hit <= 1'b0;
    end else begin
      watchdog_hit <= |stage_watchdog;
    end
  end

  always_ff @(posedge clk) begin
    if (|stage_watchdog) begin
      watchdog_seq <= pick_seq;
      watchdog_prb <= pick_prb;
    end
  end

  // The cut RE is still inside, so its job table entry holds
  assign watchdog_tag = job_tag[watchdog_seq];

endmodule
