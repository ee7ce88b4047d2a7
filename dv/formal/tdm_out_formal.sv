// Output unit proof harness

module tdm_out_formal
  import tdm_pkg::*;
(
  input logic                         clk,
  input logic                         rst_n,
  input logic                         in_valid,
  input logic [LAYER_W-1:0]           layers,
  input tdm_mod_e [MAX_LAYERS-1:0]    mods,
  input logic [SEQ_W-1:0]             seq,
  input logic                         marker,
  input logic                         erased,
  input logic                         first_of_job,
  input logic                         last_of_job,
  input logic                         last_of_prb,
  input logic [JOB_QUEUE_DEPTH-1:0]   ended,
  input logic                         tready,
  input logic                         record_ready
);

  // Stamps count modulo 2^STAMP_W, so at most ROOM REs may be in flight
  localparam int unsigned STAMP_W = 3;
  localparam int unsigned ROOM = 1 << STAMP_W;
  localparam int unsigned RE_HOLD = 4;
  localparam int unsigned JOB_HOLD = 5;
  localparam int unsigned BEAT_BYTES = 16;

  tdm_stream_if #(.T(tdm_llr_t)) llr_link ();
  tdm_stream_if #(.T(tdm_record_t)) record_link ();
  tdm_ctl_if out_ctl ();

  logic tvalid;
  logic [AXIS_OUT_DATA_W-1:0] tdata;
  logic [AXIS_OUT_KEEP_W-1:0] tkeep;
  logic [AXIS_OUT_USER_W-1:0] tuser;
  logic tlast;

  logic [STAMP_W-1:0] re_sent;
  logic [STAMP_W-1:0] re_expected;
  logic [STAMP_W-1:0] re_held;
  logic [STAMP_W-1:0] jobs_sent;
  logic [STAMP_W-1:0] jobs_expected;
  logic [STAMP_W-1:0] jobs_held;
  logic [ROOM-1:0][2:0] beats_of;
  logic [ROOM-1:0] first_of_job_of;
  logic [ROOM-1:0] last_of_job_of;
  logic [ROOM-1:0] last_of_prb_of;
  logic [2:0] beat;
  logic [2:0] beats;
  logic push;
  logic beat_take;
  logic record_take;

  // Beats of an RE, counted here from the bits of each layer
  function automatic logic [2:0] beat_count(logic [LAYER_W-1:0] count, tdm_mod_e [MAX_LAYERS-1:0] kinds);
    logic [6:0] bytes;
    bytes = '0;
    for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
      if (LAYER_W'(layer) < count) begin
        bytes = bytes + 7'({3'(kinds[layer]) + 3'd1, 1'b0});
      end
    end
    return 3'((bytes + 7'(BEAT_BYTES - 1)) >> 4);
  endfunction

  // RE token: the RE stamp in prb, the job stamp in tag
  always_comb begin
    llr_link.data = '0;
    llr_link.data.job.layers = layers;
    llr_link.data.job.mods = mods;
    llr_link.data.job.seq = seq;
    llr_link.data.job.tag = TAG_W'(jobs_sent);
    llr_link.data.prb = PRB_W'(re_sent);
    llr_link.data.flags.marker = marker;
    llr_link.data.flags.erased = erased;
    llr_link.data.flags.first_of_job = first_of_job;
    llr_link.data.flags.last_of_job = last_of_job;
    llr_link.data.flags.last_of_prb = last_of_prb;
  end

  assign llr_link.valid = in_valid;
  assign record_link.ready = record_ready;

  assign out_ctl.cfg = '0;
  assign out_ctl.abort = 1'b0;
  assign out_ctl.inject = '0;
  assign out_ctl.ended = ended;
  assign out_ctl.queue_valid = '0;
  assign out_ctl.queue_tag = '0;

  tdm_out u_out (
    .clk(clk),
    .rst_n(rst_n),
    .llr_i(llr_link),
    .m_axis_llr_tvalid(tvalid),
    .m_axis_llr_tready(tready),
    .m_axis_llr_tdata(tdata),
    .m_axis_llr_tkeep(tkeep),
    .m_axis_llr_tuser(tuser),
    .m_axis_llr_tlast(tlast),
    .record_o(record_link),
    .ctl(out_ctl)
  );

  assign push = llr_link.valid && llr_link.ready;
  assign beat_take = tvalid && tready;
  assign record_take = record_link.valid && record_link.ready;
  assign re_held = re_sent - re_expected;
  assign jobs_held = jobs_sent - jobs_expected;
  assign beats = beats_of[re_expected];

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Jobs of 1 to 8 layers, stalled tokens held
  logic past_stall;
  logic [$bits(tdm_llr_t)-1:0] past_token;

  always_ff @(posedge clk) begin
    past_stall <= rst_n && in_valid && !llr_link.ready;
    past_token <= llr_link.data;
  end

  always_comb begin
    assume (layers >= LAYER_W'(1) && layers <= LAYER_W'(MAX_LAYERS));
    if (started && rst_n && past_stall) begin
      assume (in_valid);
      assume (llr_link.data == past_token);
    end
  end

  // Record the beat count of every RE and count the jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_sent <= '0;
      jobs_sent <= '0;
    end else if (push) begin
      if (!marker) begin
        beats_of[re_sent] <= beat_count(layers, mods);
        first_of_job_of[re_sent] <= first_of_job;
        last_of_job_of[re_sent] <= last_of_job;
        last_of_prb_of[re_sent] <= last_of_prb;
        re_sent <= re_sent + 1'b1;
      end
      if (last_of_job) begin
        jobs_sent <= jobs_sent + 1'b1;
      end
    end
  end

  // Follow the beats of the oldest RE and the records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_expected <= '0;
      beat <= '0;
      jobs_expected <= '0;
    end else begin
      if (beat_take) begin
        if (beat == beats - 1'b1) begin
          beat <= '0;
          re_expected <= re_expected + 1'b1;
        end else begin
          beat <= beat + 1'b1;
        end
      end
      if (record_take) begin
        jobs_expected <= jobs_expected + 1'b1;
      end
    end
  end

  // Check every beat and record against the stamps
  always_comb begin
    if (started && rst_n) begin
      assert (re_held <= STAMP_W'(RE_HOLD));
      assert (jobs_held <= STAMP_W'(JOB_HOLD));
      if (beat_take) begin
        assert (re_held != '0);
        assert (tuser[13+:PRB_W] == PRB_W'(re_expected));
        assert (tuser[0] == (beat == '0));
        assert (beat < beats);
        assert (tuser[10] == (beat == '0 && first_of_job_of[re_expected]));
        assert (tuser[11] == (beat == beats - 1'b1 && last_of_job_of[re_expected]));
        assert (tlast == (beat == beats - 1'b1 && last_of_prb_of[re_expected]));
      end
      if (record_take) begin
        assert (jobs_held != '0);
        assert (record_link.data.tag == TAG_W'(jobs_expected));
      end
    end
  end

  // Long REs and records reach the output within the depth
  always_comb begin
    if (started && rst_n) begin
      cover (beat_take && beat == 3'd3);
      cover (record_take && jobs_expected == STAMP_W'(1));
    end
  end

  // Hold a stalled beat, with the fields checked above
  logic past_beat_stall;
  logic [PRB_W+3:0] past_beat;
  logic [PRB_W+3:0] beat_fields;

  assign beat_fields = {tuser[13+:PRB_W], tuser[11:10], tuser[0], tlast};

  always_ff @(posedge clk) begin
    past_beat_stall <= rst_n && tvalid && !tready;
    past_beat <= beat_fields;
  end

  always_comb begin
    if (started && rst_n && past_beat_stall) begin
      assert (tvalid);
      assert (beat_fields == past_beat);
    end
  end

endmodule
