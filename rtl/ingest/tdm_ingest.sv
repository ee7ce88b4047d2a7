// Channel and RE stream ingest

module tdm_ingest
  import tdm_pkg::*;
  import tdm_ingest_pkg::*;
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

    tdm_stream_if.dst     job_i,
    tdm_stream_if.src     prb_o,
    tdm_chan_rd_if.server chan_rd,
    tdm_stream_if.dst     chan_free_i,
    output tdm_chan_oldest_t chan_oldest,
    tdm_stream_if.src     re_o,
    tdm_ctl_if.unit       ctl,
    tdm_start_if.unit     start
);

  localparam int unsigned JOBS_COUNT_W = $clog2(STARTED_JOBS + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(JOB_QUEUE_DEPTH + 1);

  // Input buffers
  logic ch_in_ready;
  logic ch_beat_valid;
  logic ch_beat_ready;
  tdm_beat_t ch_beat;
  logic re_in_ready;
  logic re_beat_valid;
  logic re_beat_ready;
  tdm_beat_t re_beat;

  // Beats dropped at an abort
  logic ch_take;
  logic ch_out_ready;
  logic ch_frame_valid;
  logic [1:0] ch_old_beats;
  logic [1:0] ch_drop_left;
  logic re_out_ready;
  logic re_frame_valid;
  logic [1:0] re_old_beats;
  logic [1:0] re_drop_left;

  // Queued jobs started by held channel beats
  logic ch_beat_start;
  logic ch_taken_start;
  logic [TAG_W-1:0] ch_taken_tag;
  logic [JOB_QUEUE_DEPTH-1:0] held_match;
  logic [QUEUE_COUNT_W-1:0] held_starts_next;
  logic [QUEUE_COUNT_W-1:0] held_starts;

  // Channel framing
  logic [TAG_W-1:0] ch_tag;
  logic ch_later;
  logic ch_queue_match;
  logic ch_head_valid;
  logic ch_pop;
  logic ch_cmd_valid;
  logic ch_cmd_ready;
  tdm_cmd_e ch_cmd_kind;
  tdm_job_t ch_cmd_job;
  logic [PRB_W-1:0] ch_cmd_prb;
  logic [PRB_W-1:0] ch_cmd_prb_end;
  logic ch_cmd_first;
  logic ch_cmd_last;
  logic [CH_BEAT_W-1:0] ch_cmd_beat;
  logic [AXIS_IN_DATA_W-1:0] ch_cmd_data;
  tdm_job_t ch_job;
  logic ch_job_active;
  logic ch_active;
  logic ch_error;
  logic [TAG_W+PRB_W-1:0] ch_error_info;
  logic ch_busy;

  // RE framing
  logic [TAG_W-1:0] re_tag;
  logic re_later;
  logic re_queue_match;
  logic re_start_match;
  logic re_pop;
  logic re_cmd_valid;
  logic re_cmd_ready;
  tdm_cmd_e re_cmd_kind;
  tdm_job_t re_cmd_job;
  logic [PRB_W-1:0] re_cmd_prb;
  logic [PRB_W-1:0] re_cmd_prb_end;
  logic re_cmd_first;
  logic re_cmd_last;
  logic [RE_BEAT_W-1:0] re_cmd_beat;
  logic [AXIS_IN_DATA_W-1:0] re_cmd_data;
  tdm_job_t re_job;
  logic re_job_active;
  logic re_active;
  logic re_error;
  logic [TAG_W+PRB_W-1:0] re_error_info;
  logic re_busy;
  logic parity_error;
  logic [TAG_W+PRB_W-1:0] parity_info;

  // Started jobs
  logic jobs_full;
  logic jobs_valid;
  tdm_job_t jobs_head;
  logic [JOBS_COUNT_W-1:0] jobs_count;
  logic jobs_later;
  logic marker_pop;
  logic cleanup;

  // Input buffers take no beat while in reset
  tdm_elastic #(
      .T(tdm_beat_t)
  ) u_ch_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_axis_ch_tvalid && rst_n),
      .in_ready(ch_in_ready),
      .in_data({s_axis_ch_tuser, s_axis_ch_tdata, s_axis_ch_tlast}),
      .out_valid(ch_beat_valid),
      .out_ready(ch_out_ready),
      .out_data(ch_beat)
  );

  tdm_elastic #(
      .T(tdm_beat_t)
  ) u_re_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_axis_re_tvalid && rst_n),
      .in_ready(re_in_ready),
      .in_data({s_axis_re_tuser, s_axis_re_tdata, s_axis_re_tlast}),
      .out_valid(re_beat_valid),
      .out_ready(re_out_ready),
      .out_data(re_beat)
  );

  assign s_axis_ch_tready = ch_in_ready && rst_n;
  assign s_axis_re_tready = re_in_ready && rst_n;

  // Count the beats that each buffer held before this cycle and still holds after it. A full
  // spare entry shows as a low in_ready.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ch_old_beats <= '0;
      re_old_beats <= '0;
    end else begin
      ch_old_beats <= 2'(ch_beat_valid) + 2'(!ch_in_ready) - 2'(ch_beat_valid && ch_out_ready);
      re_old_beats <= 2'(re_beat_valid) + 2'(!re_in_ready) - 2'(re_beat_valid && re_out_ready);
    end
  end

  // Drop the beats held before the abort took effect, which is the cycle before ctl.abort. The
  // framing blocks take no beat in the abort cycle, so the drop starts in the cycle after it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ch_drop_left <= '0;
      re_drop_left <= '0;
    end else if (ctl.abort) begin
      ch_drop_left <= ch_old_beats;
      re_drop_left <= re_old_beats;
    end else begin
      ch_drop_left <= ch_drop_left - 2'(ch_beat_valid && ch_drop_left != '0);
      re_drop_left <= re_drop_left - 2'(re_beat_valid && re_drop_left != '0);
    end
  end

  assign ch_frame_valid = ch_beat_valid && ch_drop_left == '0;
  assign re_frame_valid = re_beat_valid && re_drop_left == '0;
  assign ch_out_ready = ch_beat_ready || ch_drop_left != '0;
  assign re_out_ready = re_beat_ready || re_drop_left != '0;

  // Keep the start flag and tag of the last channel beat taken, which is the spare entry's beat
  // whenever that entry is full
  assign ch_take = s_axis_ch_tvalid && s_axis_ch_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ch_taken_start <= 1'b0;
      ch_taken_tag   <= '0;
    end else if (ch_take) begin
      ch_taken_start <= s_axis_ch_tuser[0] && s_axis_ch_tuser[1];
      ch_taken_tag   <= s_axis_ch_tuser[2+PRB_W+:TAG_W];
    end
  end

  // Match the held start-of-job beats against the queue. A beat with the tag of entry i has
  // started entries 0 to i, so the count is one past the highest match.
  assign ch_beat_start = ch_beat_valid && ch_beat.user[0] && ch_beat.user[1];

  always_comb begin
    held_match = '0;
    for (int unsigned index = 0; index < JOB_QUEUE_DEPTH; index++) begin
      if (ctl.queue_valid[index]) begin
        if (ch_beat_start && ch_tag == ctl.queue_tag[index]) begin
          held_match[index] = 1'b1;
        end
        if (!ch_in_ready && ch_taken_start && ch_taken_tag == ctl.queue_tag[index]) begin
          held_match[index] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    held_starts_next = '0;
    for (int unsigned index = 0; index < JOB_QUEUE_DEPTH; index++) begin
      if (held_match[index]) begin
        held_starts_next = QUEUE_COUNT_W'(index + 1);
      end
    end
  end

  // Registered, so that tdm_ctl reads in the abort cycle the count of the cycle in which the
  // abort took effect
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_starts <= '0;
    end else begin
      held_starts <= held_starts_next;
    end
  end

  assign start.held_starts = held_starts;

  // Queued jobs that each stream may start
  always_comb begin
    ch_later = 1'b0;
    ch_queue_match = 1'b0;
    re_queue_match = 1'b0;
    for (int unsigned index = 0; index < JOB_QUEUE_DEPTH; index++) begin
      if (ctl.queue_valid[index] && ctl.queue_tag[index] == ch_tag) begin
        ch_queue_match = 1'b1;
        if (index != 0) begin
          ch_later = 1'b1;
        end
      end
      if (ctl.queue_valid[index] && ctl.queue_tag[index] == re_tag) begin
        re_queue_match = 1'b1;
      end
    end
  end

  // A job still queued is a later job for the RE stream, because the channel stream starts it first
  assign re_later = jobs_later || re_queue_match;
  assign re_start_match = re_later || (jobs_valid && jobs_head.tag == re_tag);

  // The queue offers no job while an abort takes effect, so a start waits for it
  assign ch_head_valid = job_i.valid && !jobs_full;

  // Channel stream
  tdm_ingest_frame #(
      .BEATS(CH_BEATS)
  ) u_ch_frame (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(ch_frame_valid),
      .beat_ready(ch_beat_ready),
      .beat(ch_beat),
      .beat_tag(ch_tag),
      .head_valid(ch_head_valid),
      .head_pending(ctl.queue_valid[0] && !ch_head_valid),
      .head_job(job_i.data),
      .later_match(ch_later),
      .start_match(ch_queue_match),
      .head_pop(ch_pop),
      .hold(1'b0),
      .abort(ctl.abort),
      .cmd_valid(ch_cmd_valid),
      .cmd_ready(ch_cmd_ready),
      .cmd_kind(ch_cmd_kind),
      .cmd_job(ch_cmd_job),
      .cmd_prb(ch_cmd_prb),
      .cmd_prb_end(ch_cmd_prb_end),
      .cmd_first(ch_cmd_first),
      .cmd_last(ch_cmd_last),
      .cmd_beat(ch_cmd_beat),
      .cmd_data(ch_cmd_data),
      .job(ch_job),
      .job_active(ch_job_active),
      .active(ch_active),
      .error(ch_error),
      .error_info(ch_error_info)
  );

  assign job_i.ready = ch_pop;

  tdm_ingest_chbuf u_chbuf (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(ch_cmd_valid),
      .cmd_ready(ch_cmd_ready),
      .cmd_kind(ch_cmd_kind),
      .cmd_job(ch_cmd_job),
      .cmd_prb(ch_cmd_prb),
      .cmd_prb_end(ch_cmd_prb_end),
      .cmd_first(ch_cmd_first),
      .cmd_last(ch_cmd_last),
      .cmd_beat(ch_cmd_beat),
      .cmd_data(ch_cmd_data),
      .abort(ctl.abort),
      .ended(ctl.ended),
      .inject(ctl.inject[0]),
      .prb_o(prb_o),
      .chan_rd(chan_rd),
      .chan_free_i(chan_free_i),
      .oldest(chan_oldest),
      .busy(ch_busy)
  );

  // Jobs started on the channel stream and not yet on the RE stream
  tdm_ingest_jobs u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .push(ch_pop),
      .push_job(job_i.data),
      .pop(re_pop || marker_pop),
      .full(jobs_full),
      .head_valid(jobs_valid),
      .head_job(jobs_head),
      .count(jobs_count),
      .match_tag(re_tag),
      .later_match(jobs_later)
  );

  // RE stream
  tdm_ingest_frame #(
      .BEATS(RE_PER_PRB * RE_BEATS)
  ) u_re_frame (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(re_frame_valid),
      .beat_ready(re_beat_ready),
      .beat(re_beat),
      .beat_tag(re_tag),
      .head_valid(jobs_valid),
      .head_pending(!jobs_valid && ctl.queue_valid[0]),
      .head_job(jobs_head),
      .later_match(re_later),
      .start_match(re_start_match),
      .head_pop(re_pop),
      .hold(cleanup),
      .abort(ctl.abort),
      .cmd_valid(re_cmd_valid),
      .cmd_ready(re_cmd_ready),
      .cmd_kind(re_cmd_kind),
      .cmd_job(re_cmd_job),
      .cmd_prb(re_cmd_prb),
      .cmd_prb_end(re_cmd_prb_end),
      .cmd_first(re_cmd_first),
      .cmd_last(re_cmd_last),
      .cmd_beat(re_cmd_beat),
      .cmd_data(re_cmd_data),
      .job(re_job),
      .job_active(re_job_active),
      .active(re_active),
      .error(re_error),
      .error_info(re_error_info)
  );

  tdm_ingest_rebuf u_rebuf (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(re_cmd_valid),
      .cmd_ready(re_cmd_ready),
      .cmd_kind(re_cmd_kind),
      .cmd_job(re_cmd_job),
      .cmd_prb(re_cmd_prb),
      .cmd_prb_end(re_cmd_prb_end),
      .cmd_first(re_cmd_first),
      .cmd_last(re_cmd_last),
      .cmd_beat(re_cmd_beat[1:0]),
      .cmd_data(re_cmd_data),
      .abort(ctl.abort),
      .inject(ctl.inject[1]),
      .stream_job_valid(re_job_active),
      .stream_job(re_job),
      .start_valid(ch_pop),
      .start_seq(job_i.data.seq),
      .started_valid(jobs_valid),
      .started_job(jobs_head),
      .started_count(jobs_count),
      .started_pop(marker_pop),
      .cleanup(cleanup),
      .re_o(re_o),
      .parity_error(parity_error),
      .parity_info(parity_info),
      .busy(re_busy)
  );

  // Events
  always_comb begin
    ctl.event_hit = '0;
    ctl.event_hit[EV_FRAMING_CH] = ch_error;
    ctl.event_hit[EV_FRAMING_RE] = re_error;
    ctl.event_hit[EV_PARITY_RE] = parity_error;
    if (ch_error) begin
      ctl.event_info = ch_error_info;
    end else if (re_error) begin
      ctl.event_info = re_error_info;
    end else begin
      ctl.event_info = parity_info;
    end
  end

  assign ctl.busy = ch_active || ch_busy || re_active || re_busy || jobs_valid;
  assign ctl.prb_done = 1'b0;

  // Settings and the job record of the channel side are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{ctl.cfg, ch_job, ch_job_active, re_cmd_beat[RE_BEAT_W-1:2]};

endmodule
