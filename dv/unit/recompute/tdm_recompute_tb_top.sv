// Preprocessing chain testbench top

module tdm_recompute_tb_top
  import tdm_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,

  input  logic                             prb_valid,
  output logic                             prb_ready,
  input  logic [$bits(tdm_prb_info_t)-1:0] prb_data,
  input  logic                             recompute_valid,
  output logic                             recompute_ready,
  input  logic [$bits(tdm_prb_info_t)-1:0] recompute_data,

  output logic                             chan_req,
  output logic [CH_ENTRY_W-1:0]            chan_entry,
  output logic [CH_ADDR_W-1:0]             chan_addr,
  input  logic                             chan_gnt,
  input  logic                             chan_rvalid,
  input  logic [AXIS_IN_DATA_W-1:0]        chan_rdata,
  input  logic                             chan_perr,

  output logic                             rd_avail,
  input  logic                             rd_en,
  input  logic [SADDR_W-1:0]               rd_addr,
  output logic                             rd_rvalid,
  output logic [SWORD_W-1:0]               rd_rdata,
  output logic                             rd_perr,
  output logic                             rd_repaired,
  input  logic                             rd_pop,
  input  logic                             rd_invalidate,

  input  logic [JOB_QUEUE_DEPTH-1:0]       ended,
  input  logic                             inject,

  output logic                             qr_valid,
  output logic                             qr_ready,
  output logic [$bits(tdm_prb_info_t)-1:0] qr_info,
  output logic                             flush,
  output logic                             commit,
  output logic                             wr_valid,
  output logic                             wr_ready,
  output logic [SADDR_W-1:0]               wr_addr,
  output logic [SWORD_W-1:0]               wr_data,
  output logic                             wr_commit,
  output logic                             wr_redo,
  output logic                             wr_drop,
  output logic                             qr_busy,
  output logic                             lll_busy,
  output logic                             state_busy,
  output logic                             lll_reducing,
  output logic                             qr_replaying,
  output logic [2:0]                       state_count
);

  tdm_stream_if #(.T(tdm_prb_info_t)) prb_link ();
  tdm_stream_if #(.T(tdm_prb_info_t)) recompute_link ();
  tdm_stream_if #(.T(tdm_qr_state_t)) qr_link ();
  tdm_chan_rd_if chan_rd ();
  tdm_pre_if pre_link ();
  tdm_state_wr_if state_wr ();
  tdm_state_rd_if state_rd ();
  tdm_ctl_if qr_ctl ();
  tdm_ctl_if lll_ctl ();
  tdm_ctl_if state_ctl ();

  // Input streams
  assign prb_link.valid = prb_valid;
  assign prb_link.data = prb_data;
  assign prb_ready = prb_link.ready;
  assign recompute_link.valid = recompute_valid;
  assign recompute_link.data = recompute_data;
  assign recompute_ready = recompute_link.ready;

  // Channel buffer port
  assign chan_req = chan_rd.req;
  assign chan_entry = chan_rd.entry;
  assign chan_addr = chan_rd.addr;
  assign chan_rd.gnt = chan_gnt;
  assign chan_rd.rvalid = chan_rvalid;
  assign chan_rd.rdata = chan_rdata;
  assign chan_rd.perr = chan_perr;

  // State buffer read port
  assign rd_avail = state_rd.avail;
  assign state_rd.rd_en = rd_en;
  assign state_rd.rd_addr = rd_addr;
  assign rd_rvalid = state_rd.rvalid;
  assign rd_rdata = state_rd.rdata;
  assign rd_perr = state_rd.perr;
  assign rd_repaired = state_rd.repaired;
  assign state_rd.pop = rd_pop;
  assign state_rd.invalidate = rd_invalidate;

  // Control sidebands
  assign qr_ctl.cfg = '0;
  assign qr_ctl.abort = 1'b0;
  assign qr_ctl.inject = '0;
  assign qr_ctl.ended = ended;
  assign qr_ctl.queue_valid = '0;
  assign qr_ctl.queue_tag = '0;
  assign lll_ctl.cfg = '0;
  assign lll_ctl.abort = 1'b0;
  assign lll_ctl.inject = '0;
  assign lll_ctl.ended = ended;
  assign lll_ctl.queue_valid = '0;
  assign lll_ctl.queue_tag = '0;
  assign state_ctl.cfg = '0;
  assign state_ctl.abort = 1'b0;
  assign state_ctl.inject = {1'b0, inject};
  assign state_ctl.ended = ended;
  assign state_ctl.queue_valid = '0;
  assign state_ctl.queue_tag = '0;

  // Observed links
  tdm_qr_state_t qr_state;

  assign qr_state = tdm_qr_state_t'(qr_link.data);
  assign qr_valid = qr_link.valid;
  assign qr_ready = qr_link.ready;
  assign qr_info = qr_state.info;
  assign flush = pre_link.flush;
  assign commit = pre_link.commit;
  assign wr_valid = state_wr.valid;
  assign wr_ready = state_wr.ready;
  assign wr_addr = state_wr.addr;
  assign wr_data = state_wr.data;
  assign wr_commit = state_wr.commit;
  assign wr_redo = state_wr.redo;
  assign wr_drop = state_wr.drop;
  assign qr_busy = qr_ctl.busy;
  assign lll_busy = lll_ctl.busy;
  assign state_busy = state_ctl.busy;
  assign lll_reducing = !u_lll.core_idle && !u_lll.core_done;
  assign state_count = u_state_buf.count;
  assign qr_replaying = u_qr.list_issued != u_qr.list_count;

  tdm_qr u_qr (
    .clk(clk),
    .rst_n(rst_n),
    .prb_i(prb_link),
    .recompute_i(recompute_link),
    .chan_rd(chan_rd),
    .qr_o(qr_link),
    .pre(pre_link),
    .ctl(qr_ctl)
  );

  tdm_lll u_lll (
    .clk(clk),
    .rst_n(rst_n),
    .qr_i(qr_link),
    .state_wr(state_wr),
    .pre(pre_link),
    .ctl(lll_ctl)
  );

  tdm_state_buf u_state_buf (
    .clk(clk),
    .rst_n(rst_n),
    .state_wr(state_wr),
    .state_rd(state_rd),
    .ctl(state_ctl)
  );

endmodule
