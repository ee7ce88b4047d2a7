// LLR unit

module tdm_llr
  import tdm_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  tdm_stream_if.dst         list_i,
  tdm_stream_if.dst         y0_i,
  tdm_bank_load_if.consumer load,
  tdm_stream_if.src         llr_o,
  tdm_ctl_if.unit           ctl
);

  localparam int unsigned LANES = 2;
  localparam int unsigned PHASES = MAX_M / LANES;
  localparam int unsigned PHASE_BITS = $clog2(PHASES);
  localparam int unsigned TAG_BITS = 4;
  localparam int unsigned RING = 1 << TAG_BITS;
  localparam int unsigned Y0_RING = 8;
  localparam int unsigned Y0_BITS = $clog2(Y0_RING);
  localparam int unsigned D_W = 40;
  localparam int unsigned SLOT_BITS = 8 * MAX_LAYERS;

  // Everything an RE needs at the output
  typedef struct packed {
    tdm_job_t job;
    logic [PRB_W-1:0] prb;
    logic [RE_IDX_W-1:0] re_idx;
    tdm_re_flags_t flags;
    tdm_prb_flags_t prb_flags;
    logic erased;
    logic release_bank;
    logic bank;
    tdm_gain_t gain;
  } meta_t;

  // Output word with what the bank release needs when it leaves
  typedef struct packed {
    tdm_llr_t word;
    logic release_bank;
    logic bank;
  } out_entry_t;

  tdm_tok_t token;
  tdm_y0_t y0_word;
  logic advance;

  logic [1:0] bank_valid;
  logic [1:0] bank_erase;
  logic [1:0] bank_recomputed;
  tdm_state_hdr_t [1:0] bank_hdr;
  tdm_cval_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0] bank_r;
  tdm_cint_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0] bank_t;
  logic [1:0][MAX_LAYERS-1:0][REG_W-1:0] bank_reg;
  logic release_valid;
  logic [1:0] closing;

  // The bound checker alone reads the tags
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][SEQ_W+PRB_W-1:0] bank_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  logic pair_valid;
  logic needs_bank;
  logic bank_ready;
  logic marked_erased;
  logic issue_free;
  logic take_re;

  // PRB flags of the last RE taken, kept across an abort
  logic kept_valid;
  logic [SEQ_W-1:0] kept_seq;
  logic [PRB_W-1:0] kept_prb;
  tdm_prb_flags_t kept_flags;
  logic kept_match;

  logic issue_valid;
  logic [PHASE_BITS-1:0] issue_phase;
  logic [TAG_BITS-1:0] issue_tag;
  logic issue_bank;
  logic issue_erased;
  logic [LAYER_W-1:0] issue_layers;
  logic [M_W-1:0] issue_count;
  logic [MAX_LAYERS-1:0][2:0] issue_half_bits;
  tdm_mod_e [MAX_LAYERS-1:0] issue_mods;
  logic [MAX_LAYERS-1:0][PERM_W-1:0] issue_perm;
  logic signed [MAX_M-1:0][NUM_LEVELS-1:0][SYM_W-1:0] issue_sym;
  logic [TAG_BITS-1:0] next_tag;

  meta_t meta_ring[RING];
  tdm_cval_t [MAX_LAYERS-1:0] y0_ring[Y0_RING];
  logic [MAX_LAYERS-1:0][5:0] offset_ring[RING];
  logic [MAX_LAYERS-1:0][3:0] bits_ring[RING];
  logic [MAX_LAYERS-1:0][5:0] layer_offset;
  logic [MAX_LAYERS-1:0][3:0] layer_bits;
  logic [MAX_LAYERS-1:0][5:0] prefix_offset;
  logic [MAX_LAYERS-1:0][3:0] prefix_bits;
  logic [MAX_LAYERS-1:0][5:0] layout_offset;
  logic [MAX_LAYERS-1:0][3:0] layout_bits;
  meta_t meta_new;
  meta_t meta_out;
  tdm_gain_t ring_gain;
  logic [MAX_LAYERS-1:0][5:0] ring_offset;
  logic [MAX_LAYERS-1:0][3:0] ring_bits;
  logic unused_fields;

  logic [LANES-1:0] slot_lane_ok;
  logic signed [LANES-1:0][NUM_LEVELS-1:0][SYM_W-1:0] slot_sym;

  logic metric_valid;
  logic metric_last;
  logic [PHASE_BITS-1:0] metric_phase;
  logic [TAG_BITS-1:0] metric_tag;
  logic [LANES-1:0] metric_lane_ok;
  logic [LANES-1:0][D_W-1:0] metric_d;
  logic [LANES-1:0][SLOT_BITS-1:0] metric_bits;
  logic [LANES-1:0][4:0] metric_clips;
  logic [TAG_BITS-1:0] y0_tag;
  logic metric_busy;

  logic [TAG_BITS-1:0] gain_tag;
  logic [TAG_BITS-1:0] layout_tag;
  logic soft_valid;
  logic [TAG_BITS-1:0] soft_tag;
  logic [CLIP_CNT_W-1:0] soft_clip_count;
  logic [8*MAX_LAYERS-1:0][LLR_W-1:0] soft_llr;
  logic soft_busy;
  out_entry_t result;
  out_entry_t out_entry;
  logic out_space;

  assign token = list_i.data;
  assign y0_word = y0_i.data;
  assign advance = !soft_valid || out_space;

  // Coefficient banks
  tdm_llr_bank u_bank (
    .clk          (clk),
    .rst_n        (rst_n),
    .wr_valid     (load.wr_valid),
    .wr_bank      (load.wr_bank),
    .wr_addr      (load.wr_addr),
    .wr_data      (load.wr_data),
    .set_valid    (load.set_valid),
    .set_erase    (load.set_erase),
    .set_recomputed(load.set_recomputed),
    .clear        (ctl.abort),
    .release_valid(release_valid),
    .release_bank (out_entry.bank),
    .valid        (bank_valid),
    .erase        (bank_erase),
    .recomputed   (bank_recomputed),
    .hdr          (bank_hdr),
    .r            (bank_r),
    .t            (bank_t),
    .reg_c        (bank_reg)
  );

  assign load.bank_free = ~bank_valid;

  // Pair each list token with its y0 word. A token of a PRB with state waits for its bank,
  // erased or not, unless its job has ended.
  assign pair_valid = list_i.valid && y0_i.valid;
  assign needs_bank = !token.flags.no_state && !ctl.ended[token.job.seq];
  assign bank_ready = bank_valid[token.flags.bank] && !closing[token.flags.bank];
  assign marked_erased = needs_bank && bank_erase[token.flags.bank];
  assign issue_free = !issue_valid || (issue_phase == PHASE_BITS'(PHASES - 1));
  assign take_re = pair_valid && advance && issue_free && (bank_ready || !needs_bank);
  assign kept_match = kept_valid && !needs_bank && !token.flags.marker
                   && (kept_seq == token.job.seq) && (kept_prb == token.prb);
  assign list_i.ready = take_re;
  assign y0_i.ready = take_re;

  // A bank whose last token is inside still reads valid, and no later token may use it until
  // the loader sets it again.
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.abort) begin
      closing <= '0;
    end else begin
      if (load.set_valid) begin
        closing[load.wr_bank] <= 1'b0;
      end
      if (take_re && needs_bank && token.flags.last_of_prb) begin
        closing[token.flags.bank] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load.set_valid) begin
      bank_tag[load.wr_bank] <= load.set_tag;
    end
  end

  // Output fields of the new RE
  always_comb begin
    meta_new.job = token.job;
    meta_new.prb = token.prb;
    meta_new.re_idx = token.re_idx;
    meta_new.flags = token.flags;
    meta_new.flags.erased = token.flags.erased || token.flags.marker || !needs_bank
                         || marked_erased;
    meta_new.prb_flags = token.prb_flags;
    if (needs_bank && !bank_erase[token.flags.bank]) begin
      meta_new.prb_flags = token.prb_flags | bank_hdr[token.flags.bank].info.flags;
    end
    meta_new.prb_flags.erased = meta_new.prb_flags.erased || marked_erased;

    // Take the recompute mark from the bank as well, because the front end may have sent the
    // first tokens of the PRB before the hit and the header of an erased bank is not read
    meta_new.prb_flags.recomputed = meta_new.prb_flags.recomputed
                                 || (needs_bank && bank_recomputed[token.flags.bank]);

    // Give the REs that an abort ends the flags that the bank gave the earlier REs of the PRB
    if (kept_match) begin
      meta_new.prb_flags = meta_new.prb_flags | kept_flags;
    end

    meta_new.erased = meta_new.flags.erased;
    meta_new.release_bank = needs_bank && token.flags.last_of_prb;
    meta_new.bank = token.flags.bank;
    meta_new.gain = bank_hdr[token.flags.bank].gain;
  end

  // Keep the flags of the PRB in progress. The abort clears the banks but not these, and the
  // entry ends with the PRB or the job, because a sequence number names a new job only after the
  // last token of the old one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_valid <= 1'b0;
    end else if (take_re) begin
      kept_valid <= !(token.flags.marker || token.flags.last_of_prb || token.flags.last_of_job);
    end
  end

  always_ff @(posedge clk) begin
    if (take_re) begin
      kept_seq <= token.job.seq;
      kept_prb <= token.prb;
      kept_flags <= meta_new.prb_flags;
    end
  end

  // Side rings, indexed by the RE tag
  always_ff @(posedge clk) begin
    if (take_re) begin
      meta_ring[next_tag] <= meta_new;
      y0_ring[next_tag[Y0_BITS-1:0]] <= y0_word.y0;
    end
  end

  // Issue two candidates a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      issue_phase <= '0;
      next_tag <= '0;
    end else if (advance) begin
      if (take_re) begin
        issue_valid <= 1'b1;
        issue_phase <= '0;
        next_tag <= next_tag + 1'b1;
      end else if (issue_valid) begin
        issue_valid <= (issue_phase != PHASE_BITS'(PHASES - 1));
        issue_phase <= issue_phase + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_re) begin
      logic [MAX_LAYERS-1:0][PERM_W-1:0] perm;
      perm = bank_hdr[token.flags.bank].perm;
      issue_tag <= next_tag;
      issue_bank <= token.flags.bank;
      issue_erased <= meta_new.erased;
      issue_layers <= token.job.layers;
      issue_count <= token.count;
      issue_sym <= token.sym;
      issue_mods <= token.job.mods;
      issue_perm <= perm;
      for (int j = 0; j < MAX_LAYERS; j++) begin
        issue_half_bits[j] <= (j < int'(token.job.layers))
                            ? mod_half_bits(token.job.mods[perm[j]]) : 3'd1;
      end
    end
  end

  // Byte layout of the RE, from the issue registers. The offsets by layer are registered in the
  // first phase, put in the order of the permutation in the second, and written to the ring in
  // the third, to keep the prefix sum, the permutation select and the ring select apart.
  always_comb begin
    logic [5:0] offset;
    offset = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      layer_bits[layer] = (layer < int'(issue_layers))
                        ? {mod_half_bits(issue_mods[layer]), 1'b0} : '0;
      layer_offset[layer] = offset;
      offset = offset + 6'(layer_bits[layer]);
    end
  end

  always_ff @(posedge clk) begin
    if (advance && issue_valid && issue_phase == PHASE_BITS'(0)) begin
      prefix_offset <= layer_offset;
      prefix_bits <= layer_bits;
    end
    if (advance && issue_valid && issue_phase == PHASE_BITS'(1)) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        layout_offset[j] <= prefix_offset[issue_perm[j]];
        layout_bits[j] <= (j < int'(issue_layers)) ? prefix_bits[issue_perm[j]] : '0;
      end
    end
    if (advance && issue_valid && issue_phase == PHASE_BITS'(2)) begin
      offset_ring[issue_tag] <= layout_offset;
      bits_ring[issue_tag] <= layout_bits;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      slot_lane_ok[lane] = !issue_erased
                         && ((LANES * int'(issue_phase) + lane) < int'(issue_count));
      slot_sym[lane] = issue_sym[LANES*int'(issue_phase)+lane];
    end
  end

  // Candidate metrics
  tdm_llr_metric #(
    .LANES     (LANES),
    .TAG_BITS  (TAG_BITS),
    .PHASE_BITS(PHASE_BITS)
  ) u_metric (
    .clk         (clk),
    .rst_n       (rst_n),
    .advance     (advance),
    .in_valid    (issue_valid),
    .in_last     (issue_phase == PHASE_BITS'(PHASES - 1)),
    .in_phase    (issue_phase),
    .in_tag      (issue_tag),
    .in_bank     (issue_bank),
    .in_layers   (issue_layers),
    .in_half_bits(issue_half_bits),
    .in_lane_ok  (slot_lane_ok),
    .in_sym      (slot_sym),
    .bank_t      (bank_t),
    .bank_r      (bank_r),
    .bank_reg    (bank_reg),
    .y0_tag      (y0_tag),
    .y0          (y0_ring[y0_tag[Y0_BITS-1:0]]),
    .out_valid   (metric_valid),
    .out_last    (metric_last),
    .out_phase   (metric_phase),
    .out_tag     (metric_tag),
    .out_lane_ok (metric_lane_ok),
    .out_d       (metric_d),
    .out_bits    (metric_bits),
    .out_clips   (metric_clips),
    .busy        (metric_busy)
  );

  // Sort, counter-hypotheses and gain
  assign ring_gain = meta_ring[gain_tag].gain;
  assign ring_offset = offset_ring[layout_tag];
  assign ring_bits = bits_ring[layout_tag];

  tdm_llr_soft #(
    .LANES     (LANES),
    .TAG_BITS  (TAG_BITS),
    .PHASE_BITS(PHASE_BITS)
  ) u_soft (
    .clk           (clk),
    .rst_n         (rst_n),
    .advance       (advance),
    .in_valid      (metric_valid),
    .in_last       (metric_last),
    .in_phase      (metric_phase),
    .in_tag        (metric_tag),
    .in_lane_ok    (metric_lane_ok),
    .in_d          (metric_d),
    .in_bits       (metric_bits),
    .in_clips      (metric_clips),
    .gain_tag      (gain_tag),
    .gain          (ring_gain),
    .llr_clip      (ctl.cfg.llr_clip),
    .layout_tag    (layout_tag),
    .layout_offset (ring_offset),
    .layout_bits   (ring_bits),
    .out_valid     (soft_valid),
    .out_tag       (soft_tag),
    .out_clip_count(soft_clip_count),
    .out_llr       (soft_llr),
    .busy          (soft_busy)
  );

  // Output word
  assign meta_out = meta_ring[soft_tag];

  always_comb begin
    result.word.job = meta_out.job;
    result.word.prb = meta_out.prb;
    result.word.re_idx = meta_out.re_idx;
    result.word.flags = meta_out.flags;
    result.word.prb_flags = meta_out.prb_flags;
    result.word.clip_count = meta_out.erased ? '0 : soft_clip_count;
    result.word.clipped = !meta_out.erased && (soft_clip_count != '0);
    result.word.llr = meta_out.erased ? '0 : soft_llr;
    result.release_bank = meta_out.release_bank;
    result.bank = meta_out.bank;
  end

  // The output buffer gives the pipeline a stall signal from its own register, not from llr_o
  tdm_elastic #(
    .T(out_entry_t)
  ) u_out_buffer (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (soft_valid),
    .in_ready (out_space),
    .in_data  (result),
    .out_valid(llr_o.valid),
    .out_ready(llr_o.ready),
    .out_data (out_entry)
  );

  assign llr_o.data = out_entry.word;

  // Bank release by the last token of a PRB, unless an abort has cleared the bank since
  assign release_valid = llr_o.valid && llr_o.ready && out_entry.release_bank
                      && !ctl.ended[out_entry.word.job.seq];

  // Fields this unit passes by or never reads
  assign unused_fields = ^{token.yred, token.metric, token.c_eff, y0_tag[TAG_BITS-1:Y0_BITS],
                           meta_out.gain};

  // Control sideband
  assign ctl.busy = issue_valid || metric_busy || soft_busy || soft_valid || llr_o.valid;
  assign ctl.prb_done = release_valid;
  assign ctl.event_hit = '0;
  assign ctl.event_info = '0;

endmodule
