// Ingest port checker

module tdm_ingest_checker
  import tdm_pkg::*;
  import tdm_ingest_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_axis_ch_tready,
    input logic                      s_axis_re_tready,
    input logic                      job_valid,
    input logic                      job_ready,
    input logic                      prb_valid,
    input logic                      prb_ready,
    input tdm_prb_info_t             prb_data,
    input logic                      re_valid,
    input logic                      re_ready,
    input tdm_re_t                   re_data,
    input logic                      chan_gnt,
    input logic                      chan_rvalid,
    input logic                      abort,
    input logic                      ch_cmd_valid,
    input logic                      ch_cmd_ready,
    input tdm_cmd_e                  ch_cmd_kind,
    input logic          [PRB_W-1:0] ch_cmd_prb,
    input logic          [PRB_W-1:0] ch_cmd_prb_end,
    input logic                      re_cmd_valid,
    input logic                      re_cmd_ready,
    input tdm_cmd_e                  re_cmd_kind,
    input logic          [PRB_W-1:0] re_cmd_prb,
    input logic          [PRB_W-1:0] re_cmd_prb_end,
    input logic                      jobs_full,
    input logic                      jobs_valid,
    input logic                      ch_pop,
    input logic                      re_pop,
    input logic                      marker_pop
);

  // Output handshakes
  tdm_stream_checker #(
      .WIDTH($bits(tdm_prb_info_t))
  ) u_prb_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(prb_valid),
      .ready(prb_ready),
      .data (prb_data)
  );

  tdm_stream_checker #(
      .WIDTH($bits(tdm_re_t))
  ) u_re_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(re_valid),
      .ready(re_ready),
      .data (re_data)
  );

  // No beat is taken in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_ch_tready && !s_axis_re_tready)
  else $error("stream ready while in reset");

  // Fixed read latency of the channel buffer
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chan_gnt |-> ##2 chan_rvalid)
  else $error("channel read data missing two cycles after the grant");

  a_read_source :
  assert property (@(posedge clk) disable iff (!rst_n) chan_rvalid |-> $past(chan_gnt, 2))
  else $error("channel read data without a grant");

  // Job pops
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> job_valid)
  else $error("job popped from an empty queue");

  a_no_pop_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(abort && job_ready))
  else $error("job popped in the abort cycle");

  a_started_push :
  assert property (@(posedge clk) disable iff (!rst_n) ch_pop |-> !jobs_full)
  else $error("started-job FIFO overflow");

  a_started_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    (re_pop || marker_pop) |-> jobs_valid && !(re_pop && marker_pop))
  else $error("started-job FIFO popped empty or twice");

  // Commands wait unchanged unless an abort withdraws them
  a_ch_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ch_cmd_valid && !ch_cmd_ready ##1 !abort
    |-> ch_cmd_valid && $stable(
      ch_cmd_kind
  ) && $stable(
      ch_cmd_prb
  ) && $stable(
      ch_cmd_prb_end
  ))
  else $error("channel command changed while waiting");

  a_re_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    re_cmd_valid && !re_cmd_ready ##1 !abort
    |-> re_cmd_valid && $stable(
      re_cmd_kind
  ) && $stable(
      re_cmd_prb
  ) && $stable(
      re_cmd_prb_end
  ))
  else $error("RE command changed while waiting");

  // Token shapes
  a_marker_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    re_valid && re_data.marker
    |-> re_data.erased && re_data.no_state && re_data.last_of_job && !re_data.last_of_prb)
  else $error("malformed marker token");

  a_erased_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    re_valid && re_data.erased |-> re_data.y == '0)
  else $error("erased token carries samples");

  a_last_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    re_valid && !re_data.marker |-> re_data.re_idx < RE_IDX_W'(RE_PER_PRB))
  else $error("RE index past the PRB");

endmodule

bind tdm_ingest tdm_ingest_checker u_ingest_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_ch_tready(s_axis_ch_tready),
    .s_axis_re_tready(s_axis_re_tready),
    .job_valid(job_i.valid),
    .job_ready(job_i.ready),
    .prb_valid(prb_o.valid),
    .prb_ready(prb_o.ready),
    .prb_data(prb_o.data),
    .re_valid(re_o.valid),
    .re_ready(re_o.ready),
    .re_data(re_o.data),
    .chan_gnt(chan_rd.gnt),
    .chan_rvalid(chan_rd.rvalid),
    .abort(ctl.abort),
    .ch_cmd_valid(ch_cmd_valid),
    .ch_cmd_ready(ch_cmd_ready),
    .ch_cmd_kind(ch_cmd_kind),
    .ch_cmd_prb(ch_cmd_prb),
    .ch_cmd_prb_end(ch_cmd_prb_end),
    .re_cmd_valid(re_cmd_valid),
    .re_cmd_ready(re_cmd_ready),
    .re_cmd_kind(re_cmd_kind),
    .re_cmd_prb(re_cmd_prb),
    .re_cmd_prb_end(re_cmd_prb_end),
    .jobs_full(jobs_full),
    .jobs_valid(jobs_valid),
    .ch_pop(ch_pop),
    .re_pop(re_pop),
    .marker_pop(marker_pop)
);
