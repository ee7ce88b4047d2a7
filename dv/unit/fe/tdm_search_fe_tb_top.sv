// Search front end testbench top

module tdm_search_fe_tb_top
  import tdm_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             re_valid,
  output logic                             re_ready,
  input  logic [$bits(tdm_re_t)-1:0]       re_data,
  input  logic                             state_avail,
  output logic                             state_rd_en,
  output logic [SADDR_W-1:0]               state_rd_addr,
  input  logic                             state_rvalid,
  input  logic [SWORD_W-1:0]               state_rdata,
  input  logic                             state_perr,
  input  logic                             state_repaired,
  output logic                             state_pop,
  output logic                             state_invalidate,
  output logic                             chan_free_valid,
  input  logic                             chan_free_ready,
  output logic [$bits(tdm_chan_free_t)-1:0] chan_free_data,
  input  logic [$bits(tdm_chan_oldest_t)-1:0] chan_oldest,
  output logic                             recompute_valid,
  input  logic                             recompute_ready,
  output logic [$bits(tdm_prb_info_t)-1:0] recompute_data,
  output logic                             llr_wr_valid,
  output logic                             llr_wr_bank,
  output logic [SADDR_W-1:0]               llr_wr_addr,
  output logic [SWORD_W-1:0]               llr_wr_data,
  output logic                             llr_set_valid,
  output logic                             llr_set_erase,
  output logic                             llr_set_recomputed,
  output logic [SEQ_W+PRB_W-1:0]           llr_set_tag,
  input  logic [1:0]                       llr_bank_free,
  output logic                             load_valid,
  output logic                             load_bank,
  output logic [3:0]                       load_level,
  output logic [SADDR_W-1:0]               load_addr,
  output logic [SWORD_W-1:0]               load_data,
  output logic                             load_set_valid,
  output logic                             load_set_erase,
  output logic [SEQ_W+PRB_W-1:0]           load_tag,
  input  logic [2*NUM_LEVELS-1:0]          stage_free,
  output logic                             tok_valid,
  input  logic                             tok_ready,
  output logic [$bits(tdm_tok_t)-1:0]      tok_data,
  output logic                             y0_valid,
  input  logic                             y0_ready,
  output logic [$bits(tdm_y0_t)-1:0]       y0_data,
  input  logic [$bits(tdm_cfg_t)-1:0]      cfg,
  input  logic                             abort,
  input  logic [JOB_QUEUE_DEPTH-1:0]       ended,
  output logic [NUM_EVENTS-1:0]            event_hit,
  output logic [TAG_W+PRB_W-1:0]           event_info,
  output logic                             busy
);

  tdm_stream_if #(.T(tdm_re_t)) re_link ();
  tdm_stream_if #(.T(tdm_chan_free_t)) chan_free_link ();
  tdm_stream_if #(.T(tdm_prb_info_t)) recompute_link ();
  tdm_stream_if #(.T(tdm_tok_t)) tok_link ();
  tdm_stream_if #(.T(tdm_y0_t)) y0_link ();
  tdm_state_rd_if state_rd ();
  tdm_bank_load_if llr_load ();

  assign re_link.valid = re_valid;
  assign re_link.data = tdm_re_t'(re_data);
  assign re_ready = re_link.ready;
  assign state_rd.avail = state_avail;
  assign state_rd_en = state_rd.rd_en;
  assign state_rd_addr = state_rd.rd_addr;
  assign state_rd.rvalid = state_rvalid;
  assign state_rd.rdata = state_rdata;
  assign state_rd.perr = state_perr;
  assign state_rd.repaired = state_repaired;
  assign state_pop = state_rd.pop;
  assign state_invalidate = state_rd.invalidate;
  assign chan_free_valid = chan_free_link.valid;
  assign chan_free_data = chan_free_link.data;
  assign chan_free_link.ready = chan_free_ready;
  assign recompute_valid = recompute_link.valid;
  assign recompute_data = recompute_link.data;
  assign recompute_link.ready = recompute_ready;
  assign llr_wr_valid = llr_load.wr_valid;
  assign llr_wr_bank = llr_load.wr_bank;
  assign llr_wr_addr = llr_load.wr_addr;
  assign llr_wr_data = llr_load.wr_data;
  assign llr_set_valid = llr_load.set_valid;
  assign llr_set_erase = llr_load.set_erase;
  assign llr_set_recomputed = llr_load.set_recomputed;
  assign llr_set_tag = llr_load.set_tag;
  assign llr_load.bank_free = llr_bank_free;
  assign tok_valid = tok_link.valid;
  assign tok_data = tok_link.data;
  assign tok_link.ready = tok_ready;
  assign y0_valid = y0_link.valid;
  assign y0_data = y0_link.data;
  assign y0_link.ready = y0_ready;

  tdm_search_fe u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .re_i          (re_link),
    .state_rd      (state_rd),
    .chan_free_o   (chan_free_link),
    .chan_oldest   (tdm_chan_oldest_t'(chan_oldest)),
    .recompute_o   (recompute_link),
    .llr_load      (llr_load),
    .tok_o         (tok_link),
    .y0_o          (y0_link),
    .load_valid    (load_valid),
    .load_bank     (load_bank),
    .load_level    (load_level),
    .load_addr     (load_addr),
    .load_data     (load_data),
    .load_set_valid(load_set_valid),
    .load_set_erase(load_set_erase),
    .load_tag      (load_tag),
    .stage_free    (stage_free),
    .cfg           (tdm_cfg_t'(cfg)),
    .abort         (abort),
    .ended         (ended),
    .event_hit     (event_hit),
    .event_info    (event_info),
    .busy          (busy)
  );

endmodule
