// Search unit testbench top

module tdm_search_tb_top
  import tdm_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         re_valid,
  output logic                         re_ready,
  input  logic [$bits(tdm_re_t)-1:0]   re_data,
  input  logic                         state_avail,
  output logic                         state_rd_en,
  output logic [SADDR_W-1:0]           state_rd_addr,
  input  logic                         state_rvalid,
  input  logic [SWORD_W-1:0]           state_rdata,
  input  logic                         state_perr,
  input  logic                         state_repaired,
  output logic                         state_pop,
  output logic                         state_invalidate,
  output logic                         chan_free_valid,
  input  logic                         chan_free_ready,
  output logic [$bits(tdm_chan_free_t)-1:0] chan_free_data,
  input  logic [$bits(tdm_chan_oldest_t)-1:0] chan_oldest,
  output logic                         recompute_valid,
  input  logic                         recompute_ready,
  output logic [$bits(tdm_prb_info_t)-1:0] recompute_data,
  output logic                         llr_wr_valid,
  output logic                         llr_wr_bank,
  output logic [SADDR_W-1:0]           llr_wr_addr,
  output logic [SWORD_W-1:0]           llr_wr_data,
  output logic                         llr_set_valid,
  output logic                         llr_set_erase,
  output logic                         llr_set_recomputed,
  output logic [SEQ_W+PRB_W-1:0]       llr_set_tag,
  input  logic [1:0]                   llr_bank_free,
  output logic                         list_valid,
  input  logic                         list_ready,
  output logic [$bits(tdm_tok_t)-1:0]  list_data,
  output logic                         y0_valid,
  input  logic                         y0_ready,
  output logic [$bits(tdm_y0_t)-1:0]   y0_data,
  input  logic [$bits(tdm_cfg_t)-1:0]  cfg,
  input  logic                         abort,
  input  logic [JOB_QUEUE_DEPTH-1:0]   ended,
  output logic [NUM_EVENTS-1:0]        event_hit,
  output logic [TAG_W+PRB_W-1:0]       event_info,
  output logic                         busy,
  output logic                         prb_done
);

  tdm_stream_if #(.T(tdm_re_t)) re_link ();
  tdm_stream_if #(.T(tdm_chan_free_t)) chan_free_link ();
  tdm_stream_if #(.T(tdm_prb_info_t)) recompute_link ();
  tdm_stream_if #(.T(tdm_tok_t)) list_link ();
  tdm_stream_if #(.T(tdm_y0_t)) y0_link ();
  tdm_state_rd_if state_rd ();
  tdm_bank_load_if llr_load ();
  tdm_ctl_if ctl ();

  // Inputs
  assign re_link.valid = re_valid;
  assign re_link.data = tdm_re_t'(re_data);
  assign re_ready = re_link.ready;

  // State buffer read port
  assign state_rd.avail = state_avail;
  assign state_rd_en = state_rd.rd_en;
  assign state_rd_addr = state_rd.rd_addr;
  assign state_rd.rvalid = state_rvalid;
  assign state_rd.rdata = state_rdata;
  assign state_rd.perr = state_perr;
  assign state_rd.repaired = state_repaired;
  assign state_pop = state_rd.pop;
  assign state_invalidate = state_rd.invalidate;

  // Channel entries and recompute requests
  assign chan_free_valid = chan_free_link.valid;
  assign chan_free_data = chan_free_link.data;
  assign chan_free_link.ready = chan_free_ready;
  assign recompute_valid = recompute_link.valid;
  assign recompute_data = recompute_link.data;
  assign recompute_link.ready = recompute_ready;

  // LLR unit bank port
  assign llr_wr_valid = llr_load.wr_valid;
  assign llr_wr_bank = llr_load.wr_bank;
  assign llr_wr_addr = llr_load.wr_addr;
  assign llr_wr_data = llr_load.wr_data;
  assign llr_set_valid = llr_load.set_valid;
  assign llr_set_erase = llr_load.set_erase;
  assign llr_set_recomputed = llr_load.set_recomputed;
  assign llr_set_tag = llr_load.set_tag;
  assign llr_load.bank_free = llr_bank_free;

  // Outputs
  assign list_valid = list_link.valid;
  assign list_data = list_link.data;
  assign list_link.ready = list_ready;
  assign y0_valid = y0_link.valid;
  assign y0_data = y0_link.data;
  assign y0_link.ready = y0_ready;

  // Control sideband
  assign ctl.cfg = tdm_cfg_t'(cfg);
  assign ctl.abort = abort;
  assign ctl.inject = '0;
  assign ctl.ended = ended;
  assign ctl.queue_valid = '0;
  assign ctl.queue_tag = '0;
  assign event_hit = ctl.event_hit;
  assign event_info = ctl.event_info;
  assign busy = ctl.busy;
  assign prb_done = ctl.prb_done;

  tdm_search u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .re_i       (re_link),
    .state_rd   (state_rd),
    .chan_free_o(chan_free_link),
    .chan_oldest(tdm_chan_oldest_t'(chan_oldest)),
    .recompute_o(recompute_link),
    .llr_load   (llr_load),
    .list_o     (list_link),
    .y0_o       (y0_link),
    .ctl        (ctl)
  );

endmodule
