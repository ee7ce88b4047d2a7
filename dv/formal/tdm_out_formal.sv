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
  input logic                         record_ready,
  input logic                         pick_re,
  input logic                         pick_job
);

  localparam int unsigned RE_HOLD = 4;
  localparam int unsigned JOB_HOLD = 5;
  localparam int unsigned HELD_W = 4;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned U_FIRST_BEAT = 0;
  localparam int unsigned U_FIRST_JOB = 10;
  localparam int unsigned U_LAST_JOB = 11;
  localparam int unsigned U_PRB = 13;

  tdm_stream_if #(.T(tdm_llr_t)) llr_link ();
  tdm_stream_if #(.T(tdm_record_t)) record_link ();
  tdm_ctl_if out_ctl ();

  logic tvalid;
  logic [AXIS_OUT_DATA_W-1:0] tdata;
  logic [AXIS_OUT_KEEP_W-1:0] tkeep;
  logic [AXIS_OUT_USER_W-1:0] tuser;
  logic tlast;

  logic push;
  logic re_push;
  logic job_push;
  logic beat_take;
  logic first_take;
  logic record_take;
  logic mark_re;
  logic mark_job;
  logic beat_marked;
  logic record_marked;

  logic [HELD_W-1:0] unstarted;
  logic [HELD_W-1:0] re_ahead;
  logic re_tracking;
  logic re_open;
  logic expect_first;
  logic [2:0] beats;
  logic [2:0] beat;
  logic marked_first_of_job;
  logic marked_last_of_job;
  logic marked_last_of_prb;
  logic marked_due;
  logic [2:0] marked_beat;
  logic marked_final;

  logic [HELD_W-1:0] jobs_held;
  logic [HELD_W-1:0] jobs_ahead;
  logic job_tracking;

  // LLR bytes and beats of an RE, counted here from the bits of each layer
  function automatic logic [6:0] byte_count(logic [LAYER_W-1:0] count, tdm_mod_e [MAX_LAYERS-1:0] kinds);
    logic [6:0] bytes;
    bytes = '0;
    for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
      if (LAYER_W'(layer) < count) begin
        bytes = bytes + 7'({3'(kinds[layer]) + 3'd1, 1'b0});
      end
    end
    return bytes;
  endfunction

  function automatic logic [2:0] beat_count(logic [LAYER_W-1:0] count, tdm_mod_e [MAX_LAYERS-1:0] kinds);
    return 3'((byte_count(count, kinds) + 7'(BEAT_BYTES - 1)) >> 4);
  endfunction

  // Mark one RE in bit 0 of prb and one job end in bit 0 of tag, both chosen freely
  assign mark_re = pick_re && !re_tracking && !marker;
  assign mark_job = pick_job && !job_tracking && last_of_job;

  always_comb begin
    llr_link.data = '0;
    llr_link.data.job.layers = layers;
    llr_link.data.job.mods = mods;
    llr_link.data.job.seq = seq;
    llr_link.data.job.tag = TAG_W'(mark_job);
    llr_link.data.prb = PRB_W'(mark_re);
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
  assign re_push = push && !marker;
  assign job_push = push && last_of_job;
  assign beat_take = tvalid && tready;
  assign first_take = beat_take && tuser[U_FIRST_BEAT];
  assign record_take = record_link.valid && record_link.ready;
  assign beat_marked = tuser[U_PRB];
  assign record_marked = record_link.data.tag[0];
  assign marked_due = re_open || (re_tracking && re_ahead == '0 && tuser[U_FIRST_BEAT]);
  assign marked_beat = re_open ? beat : '0;
  assign marked_final = marked_due && (marked_beat == beats - 1'b1);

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

  // Count the REs whose first beat has not left, and follow the marked RE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unstarted <= '0;
      re_tracking <= 1'b0;
      re_open <= 1'b0;
      re_ahead <= '0;
      beat <= '0;
      expect_first <= 1'b1;
    end else begin
      unstarted <= unstarted + HELD_W'(re_push) - HELD_W'(first_take);
      if (beat_take) begin
        expect_first <= marked_final;
      end
      if (re_push && mark_re) begin
        re_tracking <= 1'b1;
        re_ahead <= unstarted - HELD_W'(first_take);
        beats <= beat_count(layers, mods);
        marked_first_of_job <= first_of_job;
        marked_last_of_job <= last_of_job;
        marked_last_of_prb <= last_of_prb;
      end else if (beat_take && marked_due) begin
        re_tracking <= !marked_final;
        re_open <= !marked_final;
        beat <= marked_beat + 1'b1;
      end else if (first_take && re_tracking) begin
        re_ahead <= re_ahead - 1'b1;
      end
    end
  end

  // Count the job ends inside and follow the marked one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_held <= '0;
      job_tracking <= 1'b0;
      jobs_ahead <= '0;
    end else begin
      jobs_held <= jobs_held + HELD_W'(job_push) - HELD_W'(record_take);
      if (job_push && mark_job) begin
        job_tracking <= 1'b1;
        jobs_ahead <= jobs_held - HELD_W'(record_take);
      end else if (record_take && job_tracking && jobs_ahead == '0) begin
        job_tracking <= 1'b0;
      end else if (record_take && job_tracking) begin
        jobs_ahead <= jobs_ahead - 1'b1;
      end
    end
  end

  // Check every beat against the marked RE and every record against the marked job end
  always_comb begin
    if (started && rst_n) begin
      assert (unstarted <= HELD_W'(RE_HOLD));
      assert (jobs_held <= HELD_W'(JOB_HOLD));
      if (re_tracking) begin
        assert (re_ahead < unstarted || re_open);
      end
      if (job_tracking) begin
        assert (jobs_ahead < jobs_held);
      end
      if (beat_take) begin
        assert (!expect_first || tuser[U_FIRST_BEAT]);
        assert (!tuser[U_FIRST_BEAT] || unstarted != '0);
        assert (beat_marked == marked_due);
      end
      if (beat_take && marked_due) begin
        assert (tuser[U_FIRST_BEAT] == !re_open);
        assert (tuser[U_FIRST_JOB] == (!re_open && marked_first_of_job));
        assert (tuser[U_LAST_JOB] == (marked_final && marked_last_of_job));
        assert (tlast == (marked_final && marked_last_of_prb));
      end
      if (record_take) begin
        assert (jobs_held != '0);
        assert (record_marked == (job_tracking && jobs_ahead == '0));
      end
    end
  end

  // Invariants that make the checks inductive, asserted like the checks
  tdm_llr_t near;
  tdm_llr_t far;
  logic near_valid;
  logic far_valid;
  logic near_re;
  logic far_re;
  logic cur_re;
  logic out_first;
  logic cur_fresh;
  logic [3:0] re_marks;
  logic [3:0] re_units;
  logic [2:0] ahead_of_mark;
  logic [4:0] job_marks;
  logic [4:0] job_units;
  logic [2:0] jobs_ahead_of_mark;
  logic out_marked;
  logic cur_marked;
  logic [2:0] out_index;

  assign near = u_out.u_input.out_data.llr;
  assign far = u_out.u_input.spare_data.llr;
  assign near_valid = u_out.u_input.out_valid;
  assign far_valid = u_out.u_input.spare_valid;
  assign near_re = near_valid && !near.flags.marker;
  assign far_re = far_valid && !far.flags.marker;
  assign cur_re = u_out.cur_valid && !u_out.cur_marker;
  assign cur_fresh = cur_re && u_out.cur_beat == '0;
  assign out_first = u_out.out_valid && u_out.out_beat && tuser[U_FIRST_BEAT];
  assign out_marked = u_out.out_valid && u_out.out_beat && tuser[U_PRB];
  assign cur_marked = cur_re && u_out.cur_prb[0];
  assign out_index = re_open ? beat : '0;

  // REs not started, oldest first, and job ends inside, oldest first
  assign re_units = {far_re, near_re, cur_fresh, out_first};
  assign re_marks = {far_re && far.prb[0], near_re && near.prb[0], cur_fresh && u_out.cur_prb[0],
                     out_first && tuser[U_PRB]};
  assign job_units = {far_valid && far.flags.last_of_job, near_valid && near.flags.last_of_job,
                      u_out.cur_valid && u_out.cur_last_of_job,
                      u_out.out_valid && u_out.out_has_record, u_out.record_valid};
  assign job_marks = {job_units[4] && far.job.tag[0], job_units[3] && near.job.tag[0],
                      job_units[2] && u_out.cur_tag[0], job_units[1] && u_out.out_record.tag[0],
                      job_units[0] && u_out.record_data.tag[0]};

  always_comb begin
    ahead_of_mark = '0;
    for (int unsigned unit = 0; unit < 4; unit++) begin
      if (re_units[unit] && (re_marks & ((4'd1 << unit) - 4'd1)) == '0 && !re_marks[unit]) begin
        ahead_of_mark = ahead_of_mark + 1'b1;
      end
    end
    jobs_ahead_of_mark = '0;
    for (int unsigned unit = 0; unit < 5; unit++) begin
      if (job_units[unit] && (job_marks & ((5'd1 << unit) - 5'd1)) == '0 && !job_marks[unit]) begin
        jobs_ahead_of_mark = jobs_ahead_of_mark + 1'b1;
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // Counts
      assert (32'(unstarted) == 32'($countones(re_units)));
      assert (32'(jobs_held) == 32'($countones(job_units)));
      assert (!far_valid || near_valid);
      assert (!u_out.out_has_record || u_out.out_valid);
      assert (!u_out.out_has_record || !u_out.record_valid);

      // Position of the marked RE
      assert (!re_open || re_tracking);
      assert (!re_tracking || (beats != '0 && beats <= 3'd4));
      assert (!near_valid || (near.job.layers != '0 && near.job.layers <= LAYER_W'(MAX_LAYERS)));
      assert (!far_valid || (far.job.layers != '0 && far.job.layers <= LAYER_W'(MAX_LAYERS)));
      assert (!near_valid || u_out.u_input.out_data.bits == byte_count(near.job.layers, near.job.mods));
      assert (!far_valid || u_out.u_input.spare_data.bits == byte_count(far.job.layers, far.job.mods));
      if (!re_tracking) begin
        assert (re_marks == '0);
        assert (!out_marked && !cur_marked);
      end else if (!re_open) begin
        assert ($countones(re_marks) == 1);
        assert (32'(re_ahead) == 32'(ahead_of_mark));
        assert (!out_marked || out_first);
        assert (!cur_marked || cur_fresh || (out_first && out_marked));
      end else begin
        assert (re_marks == '0);
        assert (beat != '0 && beat < beats);
        assert (32'(beats) == 32'(beat) + 32'(out_marked)
                             + (cur_marked ? 32'(u_out.cur_last_beat) + 1 - 32'(u_out.cur_beat) : 0));
      end

      // Fields of the marked RE wherever it is
      if (near_re && near.prb[0]) begin
        assert (beats == beat_count(near.job.layers, near.job.mods));
        assert (near.flags.first_of_job == marked_first_of_job);
        assert (near.flags.last_of_job == marked_last_of_job);
        assert (near.flags.last_of_prb == marked_last_of_prb);
      end
      if (far_re && far.prb[0]) begin
        assert (beats == beat_count(far.job.layers, far.job.mods));
        assert (far.flags.first_of_job == marked_first_of_job);
        assert (far.flags.last_of_job == marked_last_of_job);
        assert (far.flags.last_of_prb == marked_last_of_prb);
      end
      if (cur_marked) begin
        assert (32'(beats) == 32'(u_out.cur_last_beat) + 1);
        assert (u_out.cur_first_of_job == marked_first_of_job);
        assert (u_out.cur_last_of_job == marked_last_of_job);
        assert (u_out.cur_last_of_prb == marked_last_of_prb);
        assert (u_out.cur_beat <= u_out.cur_last_beat);
      end
      if (out_marked) begin
        assert (tuser[U_FIRST_BEAT] == (out_index == '0));
        assert (u_out.out_re_end == (out_index == beats - 1'b1));
        assert (tuser[U_FIRST_JOB] == (out_index == '0 && marked_first_of_job));
        assert (tuser[U_LAST_JOB] == (u_out.out_re_end && marked_last_of_job));
        assert (tlast == (u_out.out_re_end && marked_last_of_prb));
      end

      // A beat that does not end its RE is followed by the rest of it
      if (u_out.out_valid && u_out.out_beat && !u_out.out_re_end) begin
        assert (cur_re && u_out.cur_beat != '0 && u_out.cur_prb[0] == tuser[U_PRB]);
      end
      if (cur_re && u_out.cur_beat != '0) begin
        assert (u_out.cur_beat <= u_out.cur_last_beat);
      end
      if (cur_re && u_out.cur_beat != '0 && u_out.out_valid) begin
        assert (u_out.out_beat && !u_out.out_re_end);
        assert (tuser[U_FIRST_BEAT] == (u_out.cur_beat == 3'd1));
      end
      if (expect_first && u_out.out_valid && u_out.out_beat) begin
        assert (tuser[U_FIRST_BEAT]);
      end
      if (expect_first && !(u_out.out_valid && u_out.out_beat) && cur_re) begin
        assert (u_out.cur_beat == '0);
      end

      // Position of the marked job end
      if (!job_tracking) begin
        assert (job_marks == '0);
      end else begin
        assert ($countones(job_marks) == 1);
        assert (32'(jobs_ahead) == 32'(jobs_ahead_of_mark));
      end
    end
  end

  // Long REs and records reach the output
  always_comb begin
    if (started && rst_n) begin
      cover (beat_take && marked_due && marked_beat == 3'd3);
      cover (record_take && record_marked && jobs_held == HELD_W'(2));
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
