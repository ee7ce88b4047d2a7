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
  output logic                                watchdog_hit
);

  import tdm_pkg::*;

  // Links, index LEVELS at the input and 0 at the output
  logic [LEVELS:0] link_valid;
  logic [LEVELS:0] link_ready;
  tdm_tok_t link_tok[LEVELS+1];
  logic [LEVELS-1:0] stage_valid;
  logic [LEVELS-1:0] stage_ready;
  tdm_tok_t stage_tok[LEVELS];
  logic [LEVELS-1:0] stage_watchdog;

  assign link_valid[LEVELS] = tok_i.valid;
  assign link_tok[LEVELS] = tok_i.data;
  assign tok_i.ready = link_ready[LEVELS];

  for (genvar level = 0; level < LEVELS; level++) begin : g_stage

    // Elastic buffer ahead of each stage
    tdm_elastic #(
      .T(tdm_tok_t)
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
      .watchdog_hit(stage_watchdog[level])
    );
  end

  assign tok_o.valid = link_valid[0];
  assign tok_o.data = link_tok[0];
  assign link_ready[0] = tok_o.ready;
  assign watchdog_hit = |stage_watchdog;

endmodule
