// Teesdale-MIMO top level

module tdm_top
  import tdm_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,

  input  logic                       s_axil_awvalid,
  output logic                       s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]     s_axil_awaddr,
  input  logic [2:0]                 s_axil_awprot,
  input  logic                       s_axil_wvalid,
  output logic                       s_axil_wready,
  input  logic [AXIL_DATA_W-1:0]     s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0]   s_axil_wstrb,
  output logic                       s_axil_bvalid,
  input  logic                       s_axil_bready,
  output logic [1:0]                 s_axil_bresp,
  input  logic                       s_axil_arvalid,
  output logic                       s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]     s_axil_araddr,
  input  logic [2:0]                 s_axil_arprot,
  output logic                       s_axil_rvalid,
  input  logic                       s_axil_rready,
  output logic [AXIL_DATA_W-1:0]     s_axil_rdata,
  output logic [1:0]                 s_axil_rresp,

  input  logic                       s_axis_ch_tvalid,
  output logic                       s_axis_ch_tready,
  input  logic [AXIS_IN_DATA_W-1:0]  s_axis_ch_tdata,
  input  logic [AXIS_IN_USER_W-1:0]  s_axis_ch_tuser,
  input  logic                       s_axis_ch_tlast,

  input  logic                       s_axis_re_tvalid,
  output logic                       s_axis_re_tready,
  input  logic [AXIS_IN_DATA_W-1:0]  s_axis_re_tdata,
  input  logic [AXIS_IN_USER_W-1:0]  s_axis_re_tuser,
  input  logic                       s_axis_re_tlast,

  output logic                       m_axis_llr_tvalid,
  input  logic                       m_axis_llr_tready,
  output logic [AXIS_OUT_DATA_W-1:0] m_axis_llr_tdata,
  output logic [AXIS_OUT_KEEP_W-1:0] m_axis_llr_tkeep,
  output logic [AXIS_OUT_USER_W-1:0] m_axis_llr_tuser,
  output logic                       m_axis_llr_tlast,

  output logic                       irq
);

  // Unit links
  tdm_stream_if #(.T(tdm_job_t)) job_link ();
  tdm_stream_if #(.T(tdm_record_t)) record_link ();
  tdm_stream_if #(.T(tdm_prb_info_t)) prb_link ();
  tdm_stream_if #(.T(tdm_prb_info_t)) recompute_link ();
  tdm_stream_if #(.T(tdm_chan_free_t)) chan_free_link ();
  tdm_stream_if #(.T(tdm_re_t)) re_link ();
  tdm_stream_if #(.T(tdm_qr_state_t)) qr_link ();
  tdm_stream_if #(.T(tdm_tok_t)) list_link ();
  tdm_stream_if #(.T(tdm_y0_t)) y0_link ();
  tdm_stream_if #(.T(tdm_llr_t)) llr_link ();
  tdm_chan_rd_if chan_rd_link ();
  tdm_state_wr_if state_wr_link ();
  tdm_state_rd_if state_rd_link ();
  tdm_pre_if pre_link ();
  tdm_bank_load_if llr_load_link ();
  tdm_chan_oldest_t chan_oldest;

  // Control sidebands
  tdm_ctl_if ingest_ctl ();
  tdm_ctl_if qr_ctl ();
  tdm_ctl_if lll_ctl ();
  tdm_ctl_if state_ctl ();
  tdm_ctl_if search_ctl ();
  tdm_ctl_if llr_ctl ();
  tdm_ctl_if out_ctl ();
  tdm_start_if ingest_start ();

  tdm_ctl u_ctl (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awprot  (s_axil_awprot),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arprot  (s_axil_arprot),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .irq            (irq),
    .job_o          (job_link),
    .record_i       (record_link),
    .ingest_ctl     (ingest_ctl),
    .qr_ctl         (qr_ctl),
    .lll_ctl        (lll_ctl),
    .state_ctl      (state_ctl),
    .search_ctl     (search_ctl),
    .llr_ctl        (llr_ctl),
    .out_ctl        (out_ctl),
    .ingest_start   (ingest_start)
  );

  tdm_ingest u_ingest (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_ch_tvalid (s_axis_ch_tvalid),
    .s_axis_ch_tready (s_axis_ch_tready),
    .s_axis_ch_tdata  (s_axis_ch_tdata),
    .s_axis_ch_tuser  (s_axis_ch_tuser),
    .s_axis_ch_tlast  (s_axis_ch_tlast),
    .s_axis_re_tvalid (s_axis_re_tvalid),
    .s_axis_re_tready (s_axis_re_tready),
    .s_axis_re_tdata  (s_axis_re_tdata),
    .s_axis_re_tuser  (s_axis_re_tuser),
    .s_axis_re_tlast  (s_axis_re_tlast),
    .job_i            (job_link),
    .prb_o            (prb_link),
    .chan_rd          (chan_rd_link),
    .chan_free_i      (chan_free_link),
    .chan_oldest      (chan_oldest),
    .re_o             (re_link),
    .ctl              (ingest_ctl),
    .start            (ingest_start)
  );

  tdm_qr u_qr (
    .clk         (clk),
    .rst_n       (rst_n),
    .prb_i       (prb_link),
    .recompute_i (recompute_link),
    .chan_rd     (chan_rd_link),
    .qr_o        (qr_link),
    .pre         (pre_link),
    .ctl         (qr_ctl)
  );

  tdm_lll u_lll (
    .clk      (clk),
    .rst_n    (rst_n),
    .qr_i     (qr_link),
    .state_wr (state_wr_link),
    .pre      (pre_link),
    .ctl      (lll_ctl)
  );

  tdm_state_buf u_state_buf (
    .clk      (clk),
    .rst_n    (rst_n),
    .state_wr (state_wr_link),
    .state_rd (state_rd_link),
    .ctl      (state_ctl)
  );

  tdm_search u_search (
    .clk         (clk),
    .rst_n       (rst_n),
    .re_i        (re_link),
    .state_rd    (state_rd_link),
    .chan_free_o (chan_free_link),
    .chan_oldest (chan_oldest),
    .recompute_o (recompute_link),
    .llr_load    (llr_load_link),
    .list_o      (list_link),
    .y0_o        (y0_link),
    .ctl         (search_ctl)
  );

  tdm_llr u_llr (
    .clk    (clk),
    .rst_n  (rst_n),
    .list_i (list_link),
    .y0_i   (y0_link),
    .load   (llr_load_link),
    .llr_o  (llr_link),
    .ctl    (llr_ctl)
  );

  tdm_out u_out (
    .clk               (clk),
    .rst_n             (rst_n),
    .llr_i             (llr_link),
    .m_axis_llr_tvalid (m_axis_llr_tvalid),
    .m_axis_llr_tready (m_axis_llr_tready),
    .m_axis_llr_tdata  (m_axis_llr_tdata),
    .m_axis_llr_tkeep  (m_axis_llr_tkeep),
    .m_axis_llr_tuser  (m_axis_llr_tuser),
    .m_axis_llr_tlast  (m_axis_llr_tlast),
    .record_o          (record_link),
    .ctl               (out_ctl)
  );

endmodule
