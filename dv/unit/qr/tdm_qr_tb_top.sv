// QR testbench top

module tdm_qr_tb_top
  import tdm_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          prb_valid,
  output logic                          prb_ready,
  input  logic [$bits(tdm_prb_info_t)-1:0] prb_data,
  input  logic                          recompute_valid,
  output logic                          recompute_ready,
  input  logic [$bits(tdm_prb_info_t)-1:0] recompute_data,
  output logic                          chan_req,
  output logic [CH_ENTRY_W-1:0]         chan_entry,
  output logic [CH_ADDR_W-1:0]          chan_addr,
  input  logic                          chan_gnt,
  input  logic                          chan_rvalid,
  input  logic [AXIS_IN_DATA_W-1:0]     chan_rdata,
  input  logic                          chan_perr,
  output logic                          qr_valid,
  input  logic                          qr_ready,
  output logic [$bits(tdm_qr_state_t)-1:0] qr_data,
  input  logic                          auto_commit,
  output logic                          flush,
  input  logic [JOB_QUEUE_DEPTH-1:0]    ended,
  output logic [NUM_EVENTS-1:0]         event_hit,
  output logic [TAG_W+PRB_W-1:0]        event_info,
  output logic                          busy,
  output logic                          prb_done
);

  tdm_stream_if #(.T(tdm_prb_info_t)) prb_link ();
  tdm_stream_if #(.T(tdm_prb_info_t)) recompute_link ();
  tdm_stream_if #(.T(tdm_qr_state_t)) qr_link ();
  tdm_chan_rd_if chan_rd ();
  tdm_pre_if pre ();
  tdm_ctl_if ctl ();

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

  // Result stream
  assign qr_valid = qr_link.valid;
  assign qr_data = qr_link.data;
  assign qr_link.ready = qr_ready;

  // Every result taken counts as committed, as if tdm_lll wrote it at once
  /* verilator lint_off UNUSEDSIGNAL */
  tdm_qr_state_t sent;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sent = tdm_qr_state_t'(qr_link.data);
  assign pre.commit = auto_commit && qr_link.valid && qr_link.ready && !sent.info.recompute;
  assign pre.keep = 1'b0;
  assign pre.keep_seq = '0;
  assign pre.keep_prb = '0;
  assign pre.hold = 1'b0;
  assign pre.requeue = 1'b0;
  assign pre.commit_seq = sent.info.job.seq;
  assign pre.commit_prb = sent.info.prb;
  assign flush = pre.flush;

  // Control sideband
  assign ctl.cfg = '0;
  assign ctl.abort = 1'b0;
  assign ctl.inject = '0;
  assign ctl.ended = ended;
  assign ctl.queue_valid = '0;
  assign ctl.queue_tag = '0;
  assign event_hit = ctl.event_hit;
  assign event_info = ctl.event_info;
  assign busy = ctl.busy;
  assign prb_done = ctl.prb_done;

  tdm_qr u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .prb_i(prb_link),
    .recompute_i(recompute_link),
    .chan_rd(chan_rd),
    .qr_o(qr_link),
    .pre(pre),
    .ctl(ctl)
  );

endmodule
