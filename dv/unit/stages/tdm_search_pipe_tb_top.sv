// Search pipeline testbench top

module tdm_search_pipe_tb_top #(
  parameter int unsigned LEVELS = tdm_pkg::NUM_LEVELS,
  parameter int unsigned M_MAX = tdm_pkg::MAX_M
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               tok_i_valid,
  output logic                               tok_i_ready,
  input  logic [$bits(tdm_pkg::tdm_tok_t)-1:0] tok_i_data,
  output logic                               tok_o_valid,
  input  logic                               tok_o_ready,
  output logic [$bits(tdm_pkg::tdm_tok_t)-1:0] tok_o_data,
  input  logic                               load_valid,
  input  logic                               load_bank,
  input  logic [3:0]                         load_level,
  input  logic [tdm_pkg::SADDR_W-1:0]        load_addr,
  input  logic [tdm_pkg::SWORD_W-1:0]        load_data,
  input  logic                               load_set_valid,
  input  logic                               load_set_erase,
  input  logic [tdm_pkg::SEQ_W+tdm_pkg::PRB_W-1:0] load_tag,
  output logic [LEVELS-1:0][1:0]             bank_free,
  input  logic                               abort,
  input  logic [tdm_pkg::JOB_QUEUE_DEPTH-1:0] ended,
  input  logic [tdm_pkg::WDOG_W-1:0]         watchdog_limit,
  output logic                               watchdog_hit,
  output logic [tdm_pkg::TAG_W-1:0]          watchdog_tag,
  output logic [tdm_pkg::PRB_W-1:0]          watchdog_prb,
  output logic [3:0]                         m_max
);

  tdm_stream_if #(.T(tdm_pkg::tdm_tok_t)) tok_in ();
  tdm_stream_if #(.T(tdm_pkg::tdm_tok_t)) tok_out ();

  assign tok_in.valid = tok_i_valid;
  assign tok_in.data = tok_i_data;
  assign tok_i_ready = tok_in.ready;
  assign tok_o_valid = tok_out.valid;
  assign tok_o_data = tok_out.data;
  assign tok_out.ready = tok_o_ready;
  assign m_max = 4'(M_MAX);

  tdm_search_pipe #(
    .LEVELS(LEVELS),
    .M_MAX(M_MAX)
  ) u_pipe (
    .clk(clk),
    .rst_n(rst_n),
    .tok_i(tok_in),
    .tok_o(tok_out),
    .load_valid(load_valid),
    .load_bank(load_bank),
    .load_level(load_level),
    .load_addr(load_addr),
    .load_data(load_data),
    .load_set_valid(load_set_valid),
    .load_set_erase(load_set_erase),
    .load_tag(load_tag),
    .bank_free(bank_free),
    .abort(abort),
    .ended(ended),
    .watchdog_limit(watchdog_limit),
    .watchdog_hit(watchdog_hit),
    .watchdog_tag(watchdog_tag),
    .watchdog_prb(watchdog_prb)
  );

endmodule
