// LLR output stream and completion records

module tdm_out
  import tdm_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,

  tdm_stream_if.dst                  llr_i,

  output logic                       m_axis_llr_tvalid,
  input  logic                       m_axis_llr_tready,
  output logic [AXIS_OUT_DATA_W-1:0] m_axis_llr_tdata,
  output logic [AXIS_OUT_KEEP_W-1:0] m_axis_llr_tkeep,
  output logic [AXIS_OUT_USER_W-1:0] m_axis_llr_tuser,
  output logic                       m_axis_llr_tlast,

  tdm_stream_if.src                  record_o,
  tdm_ctl_if.unit                    ctl
);

  localparam int unsigned RE_BYTES = 8 * MAX_LAYERS;
  localparam int unsigned BEAT_BYTES = AXIS_OUT_KEEP_W;
  localparam int unsigned BEATS_MAX = RE_BYTES / BEAT_BYTES;
  localparam int unsigned BEAT_W = $clog2(BEATS_MAX);
  localparam int unsigned BITS_W = $clog2(RE_BYTES + 1);
  localparam int unsigned KEEP_COUNT_W = $clog2(BEAT_BYTES + 1);

  // Output tuser bits
  localparam int unsigned U_FIRST_BEAT = 0;
  localparam int unsigned U_ERASED = 1;
  localparam int unsigned U_TIGHTENED = 2;
  localparam int unsigned U_WATCHDOG = 3;
  localparam int unsigned U_CLIPPED = 4;
  localparam int unsigned U_RANK_DEF = 5;
  localparam int unsigned U_CAPPED = 6;
  localparam int unsigned U_RECOMPUTED = 7;
  localparam int unsigned U_PRB_ERASED = 8;
  localparam int unsigned U_FIRST_PRB = 9;
  localparam int unsigned U_FIRST_JOB = 10;
  localparam int unsigned U_LAST_JOB = 11;
  localparam int unsigned U_ABORTED = 12;
  localparam int unsigned U_PRB = 13;
  localparam int unsigned U_TAG = U_PRB + PRB_W;

  // Counts of the job in progress
  typedef struct packed {
    logic [15:0] re_count;
    logic [15:0] erased_count;
    logic [23:0] clip_count;
    logic [PRB_W-1:0] capped_prbs;
    logic [PRB_W-1:0] recomputed_prbs;
    logic [PRB_W-1:0] rank_def_prbs;
    logic [PRB_W-1:0] erased_prbs;
    logic flagged;
    logic aborted;
  } tally_t;

  // Token with its size in bytes
  typedef struct packed {
    tdm_llr_t llr;
    logic [BITS_W-1:0] bits;
  } sized_t;

  logic [BITS_W-1:0] in_bits;
  sized_t in_sized;

  logic token_valid;
  logic token_ready;
  sized_t token_sized;
  tdm_llr_t token;

  logic token_erased;
  logic [BITS_W-1:0] token_bits;
  logic [BEAT_W-1:0] token_last_beat;
  logic [KEEP_COUNT_W-1:0] token_keep_count;
  logic [RE_BYTES-1:0][LLR_W-1:0] token_bytes;
  tally_t tally;
  tally_t tally_next;
  tdm_record_t cur_record;
  logic [JOB_QUEUE_DEPTH-1:0] ended_before;

  logic cur_valid;
  logic cur_marker;
  logic [RE_BYTES-1:0][LLR_W-1:0] cur_bytes;
  logic [BEAT_W-1:0] cur_beat;
  logic [BEAT_W-1:0] cur_last_beat;
  logic [AXIS_OUT_KEEP_W-1:0] cur_last_keep;
  logic [SEQ_W-1:0] cur_seq;
  logic [TAG_W-1:0] cur_tag;
  logic [PRB_W-1:0] cur_prb;
  logic erased_event;
  logic [TAG_W+PRB_W-1:0] erased_info;
  logic cur_tightened;
  logic cur_watchdog;
  tdm_prb_flags_t cur_prb_flags;
  logic cur_clipped;
  logic [CLIP_CNT_W-1:0] cur_clip_count;
  logic cur_erased;
  logic cur_aborted;
  logic cur_aborted_held;
  logic cur_gone;
  logic [AXIS_OUT_USER_W-1:0] cur_user;
  logic cur_first_of_prb;
  logic cur_first_of_job;
  logic cur_last_of_prb;
  logic cur_last_of_job;
  logic cur_final;
  logic cur_carries_record;
  logic cur_load;

  logic out_valid;
  logic out_beat;
  logic out_last;
  logic out_re_end;
  logic out_has_record;
  tdm_record_t out_record;
  logic out_leave;
  logic out_load;
  logic record_room;

  logic record_valid;
  logic record_ready;
  tdm_record_t record_data;
  logic re_done;
  logic unused;

  // Settings, queue view and RE index are not needed here
  assign unused = ^{ctl.cfg, ctl.abort, ctl.inject, ctl.queue_valid, ctl.queue_tag, token.re_idx};

  // Size of the RE from its job's layers
  always_comb begin
    in_bits = '0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (LAYER_W'(l) < llr_i.data.job.layers) begin
        in_bits = in_bits + BITS_W'({mod_half_bits(llr_i.data.job.mods[l]), 1'b0});
      end
    end
  end

  // Keep the size with the token in the input buffer, because the masks of the last beat miss
  // the clock when the sum runs from the buffer output
  assign in_sized.llr = llr_i.data;
  assign in_sized.bits = in_bits;

  // Input buffer keeps llr_i.ready off the output handshake path
  tdm_elastic #(
    .T (sized_t)
  ) u_input (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (llr_i.valid),
    .in_ready  (llr_i.ready),
    .in_data   (in_sized),
    .out_valid (token_valid),
    .out_ready (token_ready),
    .out_data  (token_sized)
  );

  assign token = token_sized.llr;
  assign token_bits = token_sized.bits;

  // Last beat and its byte count
  always_comb begin
    logic [BITS_W-1:0] bits_less_one;
    bits_less_one = (token_bits == '0) ? '0 : token_bits - 1'b1;
    token_last_beat = BEAT_W'(bits_less_one >> $clog2(BEAT_BYTES));
    token_keep_count = KEEP_COUNT_W'(token_bits - BITS_W'({token_last_beat, 4'b0000}));
  end

  // Erasure known from the token, and byte masking
  assign token_erased = token.flags.erased || token.prb_flags.erased;

  always_comb begin
    for (int n = 0; n < RE_BYTES; n++) begin
      token_bytes[n] = (!token_erased && BITS_W'(n) < token_bits) ? token.llr[n] : '0;
    end
  end

  // Decide the abort on the RE's first beat and keep it for the others. The ended vector is taken
  // from the cycle before, because the abort write answers one cycle after it is set, and an RE
  // whose first beat is valid when that answer is given must keep its LLRs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_before <= '0;
    end else begin
      ended_before <= ctl.ended;
    end
  end

  assign cur_aborted = (cur_beat == '0) ? ended_before[cur_seq] : cur_aborted_held;
  assign cur_gone = cur_erased || cur_aborted;

  // Flags shared by every beat of the RE
  always_comb begin
    cur_user = '0;
    cur_user[U_ERASED] = cur_gone;
    cur_user[U_TIGHTENED] = cur_tightened && !cur_gone;
    cur_user[U_WATCHDOG] = cur_watchdog && !cur_gone;
    cur_user[U_CLIPPED] = cur_clipped && !cur_gone;
    cur_user[U_RANK_DEF] = cur_prb_flags.rank_def;
    cur_user[U_CAPPED] = cur_prb_flags.capped;
    cur_user[U_RECOMPUTED] = cur_prb_flags.recomputed;
    cur_user[U_PRB_ERASED] = cur_prb_flags.erased;
    cur_user[U_ABORTED] = cur_aborted;
    cur_user[U_PRB+:PRB_W] = cur_prb;
    cur_user[U_TAG+:TAG_W] = cur_tag;
  end

  // Add the current RE to the job counts. The tally holds the counts before the RE and is cleared
  // when a job's first RE is loaded, to keep the job-start select (81 loads) off the adders. The
  // marker of an ended job adds nothing but the abort.
  always_comb begin
    logic present;
    logic prb_start;
    present = !cur_marker;
    prb_start = present && cur_first_of_prb;
    tally_next = tally;
    tally_next.re_count = tally.re_count + 16'(present);
    tally_next.erased_count = tally.erased_count + 16'(present && cur_gone);
    tally_next.clip_count = tally.clip_count
                          + ((present && !cur_gone) ? 24'(cur_clip_count) : 24'd0);
    tally_next.capped_prbs = tally.capped_prbs + PRB_W'(prb_start && cur_prb_flags.capped);
    tally_next.recomputed_prbs = tally.recomputed_prbs
                               + PRB_W'(prb_start && cur_prb_flags.recomputed);
    tally_next.rank_def_prbs = tally.rank_def_prbs + PRB_W'(prb_start && cur_prb_flags.rank_def);
    tally_next.erased_prbs = tally.erased_prbs + PRB_W'(prb_start && cur_prb_flags.erased);
    tally_next.flagged = tally.flagged
                       || (present && (cur_gone || cur_tightened
                                       || cur_watchdog || (cur_prb_flags != '0)));
    tally_next.aborted = tally.aborted || cur_aborted;
  end

  always_comb begin
    cur_record = '0;
    cur_record.tag = cur_tag;
    cur_record.status = tally_next.aborted ? STATUS_ABORTED
                      : tally_next.flagged ? STATUS_FLAGGED : STATUS_OK;
    cur_record.re_count = tally_next.re_count;
    cur_record.erased_count = tally_next.erased_count;
    cur_record.clip_count = tally_next.clip_count;
    cur_record.capped_prbs = tally_next.capped_prbs;
    cur_record.recomputed_prbs = tally_next.recomputed_prbs;
    cur_record.rank_def_prbs = tally_next.rank_def_prbs;
    cur_record.erased_prbs = tally_next.erased_prbs;
  end

  // Beat stage: one beat per cycle into the output register
  assign cur_final = cur_marker || (cur_beat == cur_last_beat);
  assign cur_carries_record = cur_final && cur_last_of_job;
  assign out_leave = out_valid && (!out_beat || m_axis_llr_tready);

  // A record may enter the output register only when its path to record_o is clear
  assign record_room = (!record_valid || record_ready) && !(out_valid && out_has_record);
  assign out_load = cur_valid && (!out_valid || out_leave)
                  && (!cur_carries_record || record_room);
  assign token_ready = !cur_valid || (out_load && cur_final);
  assign cur_load = token_valid && token_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_beat <= '0;
      tally <= '0;
    end else begin
      if (cur_load) begin
        cur_valid <= 1'b1;
        cur_beat <= '0;
      end else if (out_load) begin
        cur_valid <= !cur_final;
        cur_beat <= cur_beat + 1'b1;
      end

      // Add the RE after its last beat, clear the counts when a job's first RE is loaded. The load
      // is split by cur_valid to keep the output handshake off the clear.
      if (out_load && cur_final) begin
        tally <= (cur_last_of_job || (token_valid && token.flags.first_of_job)) ? '0 : tally_next;
      end else if (!cur_valid && token_valid && token.flags.first_of_job) begin
        tally <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cur_load) begin
      cur_marker <= token.flags.marker;
      cur_bytes <= token_bytes;
      cur_last_beat <= token_last_beat;
      cur_last_keep <= AXIS_OUT_KEEP_W'((AXIS_OUT_KEEP_W + 1)'(1) << token_keep_count) - 1'b1;
      cur_seq <= token.job.seq;
      cur_tag <= token.job.tag;
      cur_prb <= token.prb;
      cur_tightened <= token.flags.tightened;
      cur_watchdog <= token.flags.watchdog;
      cur_prb_flags <= token.prb_flags;
      cur_clipped <= token.clipped;
      cur_clip_count <= token.clip_count;
      cur_erased <= token_erased;
      cur_first_of_prb <= token.flags.first_of_prb;
      cur_first_of_job <= token.flags.first_of_job;
      cur_last_of_prb <= token.flags.last_of_prb;
      cur_last_of_job <= token.flags.last_of_job;
    end
    if (out_load && cur_beat == '0) begin
      cur_aborted_held <= cur_aborted;
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_beat <= 1'b0;
      out_re_end <= 1'b0;
      out_has_record <= 1'b0;
    end else if (out_load) begin
      out_valid <= 1'b1;
      out_beat <= !cur_marker;
      out_re_end <= !cur_marker && cur_final;
      out_has_record <= cur_carries_record;
    end else if (out_leave) begin
      out_valid <= 1'b0;
      out_has_record <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      logic first;
      first = (cur_beat == '0);
      m_axis_llr_tdata <= cur_aborted ? '0 : cur_bytes[BEAT_BYTES*cur_beat +: BEAT_BYTES];
      m_axis_llr_tkeep <= (cur_beat == cur_last_beat) ? cur_last_keep : '1;
      m_axis_llr_tuser <= cur_user;
      m_axis_llr_tuser[U_FIRST_BEAT] <= first;
      m_axis_llr_tuser[U_FIRST_PRB] <= first && cur_first_of_prb;
      m_axis_llr_tuser[U_FIRST_JOB] <= first && cur_first_of_job;
      m_axis_llr_tuser[U_LAST_JOB] <= cur_final && cur_last_of_job;
      out_record <= cur_record;
    end
  end

  // Reset tlast with the valid bit so that it is known from reset on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_last <= 1'b0;
    end else if (out_load) begin
      out_last <= cur_final && cur_last_of_prb;
    end
  end

  assign m_axis_llr_tvalid = rst_n && out_valid && out_beat;
  assign m_axis_llr_tlast = rst_n && out_last;

  // Completion record once the job's last beat is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else if (out_leave && out_has_record) begin
      record_valid <= 1'b1;
    end else if (record_ready) begin
      record_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_leave && out_has_record) begin
      record_data <= out_record;
    end
  end

  assign record_ready = record_o.ready;
  assign record_o.valid = record_valid;
  assign record_o.data = record_data;

  // RE count for the performance counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_done <= 1'b0;
    end else begin
      re_done <= out_leave && out_beat && out_re_end;
    end
  end

  // Erased PRB event on the PRB's first RE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      erased_event <= 1'b0;
      erased_info <= '0;
    end else begin
      erased_event <= out_load && (cur_beat == '0) && !cur_marker && cur_first_of_prb
                    && cur_prb_flags.erased;
      erased_info <= {cur_tag, cur_prb};
    end
  end

  assign ctl.prb_done = re_done;
  assign ctl.busy = token_valid || cur_valid || out_valid || record_valid;
  assign ctl.event_hit = NUM_EVENTS'(erased_event) << EV_PRB_ERASED;
  assign ctl.event_info = erased_info;

endmodule
