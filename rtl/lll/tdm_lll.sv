// Lattice reduction unit

module tdm_lll
  import tdm_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  tdm_stream_if.dst          qr_i,
  tdm_state_wr_if.writer     state_wr,
  tdm_pre_if.lll             pre,
  tdm_ctl_if.unit            ctl
);

  // A recomputed PRB, and every PRB replayed behind it, gets at most this many swaps, so that
  // a parity hit on a PRB that needs many swaps still recovers within the specification's limit
  localparam logic [CAP_W-1:0] RECOMPUTE_SWAP_CAP = CAP_W'(16);
  localparam int unsigned FREE_W = $clog2(STATE_ENTRIES + 1);

  // Input PRB, kept for the writer while the engine works on it
  tdm_qr_state_t in_data;
  // The unreduced reciprocals are not part of the state entry
  /* verilator lint_off UNUSEDSIGNAL */
  tdm_qr_state_t held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic held_valid;
  logic in_take;
  logic in_dead;
  logic in_start;
  logic [CAP_W-1:0] in_cap;
  logic held_dead;

  // Engine
  logic core_idle;
  logic core_done;
  logic core_capped;
  logic core_overflow;
  logic [CAP_W-1:0] core_swaps;
  logic [15:0] core_cycles;
  tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] core_r_red;
  tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0] core_qh_red;
  tdm_cval_t [MAX_LAYERS-1:0] core_s_red;
  tdm_rcp_t [MAX_LAYERS-1:0] core_rcp_red;
  tdm_cint_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] core_t;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  tdm_cint_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] core_t_inv;
  logic core_residual;
  /* verilator lint_on UNUSEDSIGNAL */
  logic core_abandon;
  logic result_take;

  // Engine PRB kept through a flush
  logic engine_keep;
  logic engine_kept;
  logic engine_requeue;
  logic recompute_waiting;

  // Writer
  logic writer_idle;
  logic writer_waiting;
  logic writer_preload;
  logic preloaded;
  logic writer_midload;
  logic midloaded;
  logic core_final;
  logic writer_free;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic writer_ended;
  /* verilator lint_on UNUSEDSIGNAL */
  logic writer_committed;
  logic writer_commit_now;
  logic writer_keep;
  logic [SEQ_W-1:0] writer_seq;
  logic [PRB_W-1:0] writer_prb;
  tdm_state_hdr_t out_hdr;
  logic recompute_capped;

  // Per-PRB cycle count, read by the testbench for the performance figures
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] prb_cycles;
  logic [CAP_W-1:0] prb_swaps;
  logic prb_measured;
  /* verilator lint_on UNUSEDSIGNAL */

  // The cast gives the stream's data its type when the unit is linted alone
  assign in_data = tdm_qr_state_t'(qr_i.data);
  assign in_take = qr_i.valid && qr_i.ready;
  assign in_dead = ctl.ended[in_data.info.job.seq];
  assign held_dead = ctl.ended[held.info.job.seq];
  assign qr_i.ready = core_idle && !held_valid;
  assign in_start = in_take && !in_dead && !pre.flush;
  assign in_cap = (in_data.info.flags.recomputed && in_data.info.job.swap_cap > RECOMPUTE_SWAP_CAP)
                  ? RECOMPUTE_SWAP_CAP : in_data.info.job.swap_cap;

  // Take the next PRB unless its job has ended or tdm_qr flushes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (in_start) begin
      held_valid <= 1'b1;
    end else if (result_take || core_abandon) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      held <= in_data;
    end
  end

  // Keep reducing the engine's PRB through a flush when the buffer has a slot for it after the
  // writer's entry, which is then kept too. The recompute takes the engine from it if it is not
  // done by the time the recompute result arrives, and tdm_qr then replays it. A reduced PRB
  // behind a kept entry is dropped, because its entry would hold the writer for a whole entry
  // ahead of the redo entry.
  assign engine_keep = held_valid && !held_dead && !held.info.recompute
                    && (writer_idle ? (state_wr.free != '0)
                                    : (writer_keep && state_wr.free > FREE_W'(1) && !core_done));
  assign recompute_waiting = qr_i.valid && in_data.info.recompute;
  assign engine_requeue = engine_kept && held_valid && !held_dead && !core_done
                       && recompute_waiting && !pre.flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_kept <= 1'b0;
    end else if (pre.flush) begin
      engine_kept <= engine_keep;
    end else if (result_take || core_abandon) begin
      engine_kept <= 1'b0;
    end
  end

  assign core_abandon = (pre.flush && !engine_keep) || (held_valid && held_dead) || engine_requeue;
  assign result_take = held_valid && core_done && writer_free && !held_dead && !pre.flush;

  // Send the words of a redo entry that the reduction leaves alone while the engine reduces it,
  // because the head entry holds up the front end until the redo commits. The rotated words
  // follow once the final size reduction has begun, and the rest once the result is taken.
  assign writer_preload = held_valid && held.info.recompute && !preloaded && writer_idle
                       && !held_dead && !pre.flush;
  assign writer_midload = held_valid && held.info.recompute && preloaded && !midloaded
                       && writer_waiting && (core_final || core_done) && !held_dead && !pre.flush;
  assign writer_free = held.info.recompute ? (writer_waiting && midloaded) : writer_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preloaded <= 1'b0;
      midloaded <= 1'b0;
    end else if (in_start || result_take || core_abandon) begin
      preloaded <= 1'b0;
      midloaded <= 1'b0;
    end else begin
      if (writer_preload) begin
        preloaded <= 1'b1;
      end
      if (writer_midload) begin
        midloaded <= 1'b1;
      end
    end
  end

  tdm_lll_core u_core (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (in_start),
    .abandon        (core_abandon),
    .release_result (result_take),
    .enable         (in_data.info.job.lll_en && !in_data.info.flags.erased),
    .layers         (in_data.info.job.layers),
    .delta          (in_data.info.job.delta),
    .cap            (in_cap),
    .r_in           (in_data.r),
    .qh_in          (in_data.qh),
    .s_in           (in_data.s),
    .rcp_in         (in_data.rcp),
    .idle           (core_idle),
    .done           (core_done),
    .final_pass     (core_final),
    .capped         (core_capped),
    .overflow       (core_overflow),
    .residual       (core_residual),
    .swaps          (core_swaps),
    .cycles         (core_cycles),
    .r_red          (core_r_red),
    .qh_red         (core_qh_red),
    .s_red          (core_s_red),
    .rcp_red        (core_rcp_red),
    .t_out          (core_t),
    .t_inv_out      (core_t_inv)
  );

  // Header with the capped flag of this unit
  always_comb begin
    out_hdr.info = held.info;
    out_hdr.info.flags.capped = held.info.flags.capped || core_capped || core_overflow;
    out_hdr.perm = held.perm;
    out_hdr.gain = held.gain;
  end

  // Flag a loop that the recompute cap ended below the descriptor's cap, because its result
  // differs from the first one and the front end must not mix the two
  assign recompute_capped = core_capped && held.info.flags.recomputed
                         && (held.info.job.swap_cap > RECOMPUTE_SWAP_CAP);

  tdm_lll_writer u_writer (
    .clk        (clk),
    .rst_n      (rst_n),
    .load       (result_take),
    .preload    (writer_preload),
    .midload    (writer_midload),
    .hdr_in     (out_hdr),
    .erased_in  (held.info.flags.erased),
    .redo_in    (held.info.recompute),
    .recompute_capped_in (recompute_capped),
    .r_in       (held.r),
    .qh_in      (held.qh),
    .s_in       (held.s),
    .reg_in     (held.reg_c),
    .r_red_in   (core_r_red),
    .qh_red_in  (core_qh_red),
    .s_red_in   (core_s_red),
    .rcp_red_in (core_rcp_red),
    .t_in       (core_t),
    .ended      (ctl.ended),
    .flush      (pre.flush),
    .idle       (writer_idle),
    .waiting    (writer_waiting),
    .ended_entry (writer_ended),
    .committed  (writer_committed),
    .commit_now (writer_commit_now),
    .keep       (writer_keep),
    .entry_seq  (writer_seq),
    .entry_prb  (writer_prb),
    .wr_valid   (state_wr.valid),
    .wr_addr    (state_wr.addr),
    .wr_data    (state_wr.data),
    .wr_commit  (state_wr.commit),
    .wr_redo    (state_wr.redo),
    .wr_drop    (state_wr.drop),
    .wr_ready   (state_wr.ready)
  );

  // Report new entries to tdm_qr as they commit, and the entry that a flush leaves alone
  assign pre.commit = writer_commit_now && !state_wr.redo;
  assign pre.keep = writer_keep || engine_keep;
  assign pre.keep_seq = engine_keep ? held.info.job.seq : writer_seq;
  assign pre.keep_prb = engine_keep ? held.info.prb : writer_prb;
  assign pre.hold = engine_kept && held_valid && !core_done;
  assign pre.requeue = engine_requeue;
  assign pre.commit_seq = writer_seq;
  assign pre.commit_prb = writer_prb;

  // Events, counters and status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.event_hit <= '0;
      ctl.event_info <= '0;
      ctl.prb_done <= 1'b0;
      ctl.busy <= 1'b0;
      prb_measured <= 1'b0;
      prb_cycles <= '0;
      prb_swaps <= '0;
    end else begin
      ctl.event_hit <= '0;
      ctl.event_hit[EV_LLL_CAP] <= result_take && core_capped;
      ctl.event_hit[EV_LLL_OVERFLOW] <= result_take && core_overflow;
      if (result_take) begin
        ctl.event_info <= {held.info.job.tag, held.info.prb};
      end
      ctl.prb_done <= writer_committed;
      ctl.busy <= (held_valid && !core_done) || (!writer_idle && !(state_wr.valid && !state_wr.ready));
      prb_measured <= result_take;
      if (result_take) begin
        prb_cycles <= core_cycles;
        prb_swaps <= core_swaps;
      end
    end
  end

endmodule
