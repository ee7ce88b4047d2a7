// Ingest testbench top

module tdm_ingest_tb_top
  import tdm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                      s_axis_ch_tvalid,
    output logic                      s_axis_ch_tready,
    input  logic [AXIS_IN_DATA_W-1:0] s_axis_ch_tdata,
    input  logic [AXIS_IN_USER_W-1:0] s_axis_ch_tuser,
    input  logic                      s_axis_ch_tlast,

    input  logic                      s_axis_re_tvalid,
    output logic                      s_axis_re_tready,
    input  logic [AXIS_IN_DATA_W-1:0] s_axis_re_tdata,
    input  logic [AXIS_IN_USER_W-1:0] s_axis_re_tuser,
    input  logic                      s_axis_re_tlast,

    input  logic                        job_valid,
    output logic                        job_ready,
    input  logic [$bits(tdm_job_t)-1:0] job_data,

    output logic                             prb_valid,
    input  logic                             prb_ready,
    output logic [$bits(tdm_prb_info_t)-1:0] prb_data,

    input  logic                      chan_req,
    input  logic [    CH_ENTRY_W-1:0] chan_entry,
    input  logic [     CH_ADDR_W-1:0] chan_addr,
    output logic                      chan_gnt,
    output logic                      chan_rvalid,
    output logic [AXIS_IN_DATA_W-1:0] chan_rdata,
    output logic                      chan_perr,

    input  logic                                free_valid,
    output logic                                free_ready,
    input  logic [$bits(tdm_chan_free_t)-1:0] free_data,
    output logic [$bits(tdm_chan_oldest_t)-1:0] chan_oldest,

    output logic                       re_valid,
    input  logic                       re_ready,
    output logic [$bits(tdm_re_t)-1:0] re_data,

    input  logic                             ctl_abort,
    input  logic [                      1:0] inject,
    input  logic [      JOB_QUEUE_DEPTH-1:0] ended,
    input  logic [      JOB_QUEUE_DEPTH-1:0] queue_valid,
    input  logic [JOB_QUEUE_DEPTH*TAG_W-1:0] queue_tag,
    output logic [           NUM_EVENTS-1:0] event_hit,
    output logic [          TAG_W+PRB_W-1:0] event_info,
    output logic                             busy,
    output logic                             prb_done,
    output logic [$clog2(JOB_QUEUE_DEPTH+1)-1:0] held_starts
);

  tdm_stream_if #(.T(tdm_job_t)) job_link ();
  tdm_stream_if #(.T(tdm_prb_info_t)) prb_link ();
  tdm_chan_oldest_t oldest;

  assign chan_oldest = oldest;

  tdm_stream_if #(.T(tdm_chan_free_t)) free_link ();
  tdm_stream_if #(.T(tdm_re_t)) re_link ();
  tdm_chan_rd_if chan_link ();
  tdm_ctl_if ctl_link ();
  tdm_start_if start_link ();

  // Flat signals to the links
  assign job_link.valid = job_valid;
  assign job_link.data = tdm_job_t'(job_data);
  assign job_ready = job_link.ready;

  assign prb_valid = prb_link.valid;
  assign prb_data = prb_link.data;
  assign prb_link.ready = prb_ready;

  assign chan_link.req = chan_req;
  assign chan_link.entry = chan_entry;
  assign chan_link.addr = chan_addr;
  assign chan_gnt = chan_link.gnt;
  assign chan_rvalid = chan_link.rvalid;
  assign chan_rdata = chan_link.rdata;
  assign chan_perr = chan_link.perr;

  assign free_link.valid = free_valid;
  assign free_link.data = tdm_chan_free_t'(free_data);
  assign free_ready = free_link.ready;

  assign re_valid = re_link.valid;
  assign re_data = re_link.data;
  assign re_link.ready = re_ready;

  assign ctl_link.cfg = '0;
  assign ctl_link.abort = ctl_abort;
  assign ctl_link.inject = inject;
  assign ctl_link.ended = ended;
  assign ctl_link.queue_valid = queue_valid;
  assign ctl_link.queue_tag = queue_tag;
  assign event_hit = ctl_link.event_hit;
  assign event_info = ctl_link.event_info;
  assign busy = ctl_link.busy;
  assign prb_done = ctl_link.prb_done;
  assign held_starts = start_link.held_starts;

  tdm_ingest u_ingest (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_ch_tvalid(s_axis_ch_tvalid),
      .s_axis_ch_tready(s_axis_ch_tready),
      .s_axis_ch_tdata (s_axis_ch_tdata),
      .s_axis_ch_tuser (s_axis_ch_tuser),
      .s_axis_ch_tlast (s_axis_ch_tlast),
      .s_axis_re_tvalid(s_axis_re_tvalid),
      .s_axis_re_tready(s_axis_re_tready),
      .s_axis_re_tdata (s_axis_re_tdata),
      .s_axis_re_tuser (s_axis_re_tuser),
      .s_axis_re_tlast (s_axis_re_tlast),
      .job_i           (job_link),
      .prb_o           (prb_link),
      .chan_rd         (chan_link),
      .chan_free_i     (free_link),
      .chan_oldest     (oldest),
      .re_o            (re_link),
      .ctl             (ctl_link),
      .start           (start_link)
  );

endmodule
