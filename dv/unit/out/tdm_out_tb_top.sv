// tdm_out testbench top

module tdm_out_tb_top
  import tdm_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  input  logic                          llr_valid,
  output logic                          llr_ready,
  input  logic [$bits(tdm_llr_t)-1:0]   llr_data,

  output logic                          m_axis_llr_tvalid,
  input  logic                          m_axis_llr_tready,
  output logic [AXIS_OUT_DATA_W-1:0]    m_axis_llr_tdata,
  output logic [AXIS_OUT_KEEP_W-1:0]    m_axis_llr_tkeep,
  output logic [AXIS_OUT_USER_W-1:0]    m_axis_llr_tuser,
  output logic                          m_axis_llr_tlast,

  output logic                          record_valid,
  input  logic                          record_ready,
  output logic [$bits(tdm_record_t)-1:0] record_data,

  input  logic [JOB_QUEUE_DEPTH-1:0]    ended,
  input  logic                          abort_pulse,
  output logic                          busy,
  output logic                          re_done,
  output logic [NUM_EVENTS-1:0]         event_hit,
  output logic [TAG_W+PRB_W-1:0]        event_info
);

  tdm_stream_if #(.T(tdm_llr_t)) llr_link ();
  tdm_stream_if #(.T(tdm_record_t)) record_link ();
  tdm_ctl_if out_ctl ();

  assign llr_link.valid = llr_valid;
  assign llr_link.data = llr_data;
  assign llr_ready = llr_link.ready;
  assign record_valid = record_link.valid;
  assign record_data = record_link.data;
  assign record_link.ready = record_ready;

  assign out_ctl.cfg = '0;
  assign out_ctl.abort = abort_pulse;
  assign out_ctl.inject = '0;
  assign out_ctl.ended = ended;
  assign out_ctl.queue_valid = '0;
  assign out_ctl.queue_tag = '0;
  assign busy = out_ctl.busy;
  assign re_done = out_ctl.prb_done;
  assign event_hit = out_ctl.event_hit;
  assign event_info = out_ctl.event_info;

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
