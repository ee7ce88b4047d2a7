// Search front end

module tdm_search_fe
  import tdm_pkg::*;
#(
  parameter int unsigned LEVELS = NUM_LEVELS
) (
  input  logic                       clk,
  input  logic                       rst_n,
  tdm_stream_if.dst                  re_i,
  tdm_state_rd_if.reader             state_rd,
  tdm_stream_if.src                  chan_free_o,
  input  tdm_chan_oldest_t           chan_oldest,
  tdm_stream_if.src                  recompute_o,
  tdm_bank_load_if.loader            llr_load,
  tdm_stream_if.src                  tok_o,
  tdm_stream_if.src                  y0_o,

  // Stage banks
  output logic                       load_valid,
  output logic                       load_bank,
  output logic [3:0]                 load_level,
  output logic [SADDR_W-1:0]         load_addr,
  output logic [SWORD_W-1:0]         load_data,
  output logic                       load_set_valid,
  output logic                       load_set_erase,
  output logic [SEQ_W+PRB_W-1:0]     load_tag,
  input  logic [LEVELS-1:0][1:0]     stage_free,

  // Control
  input  tdm_cfg_t                   cfg,
  input  logic                       abort,
  input  logic [JOB_QUEUE_DEPTH-1:0] ended,
  output tdm_event_t                 event_hit,
  output logic [TAG_W+PRB_W-1:0]     event_info,
  output logic                       busy
);

  localparam int unsigned TAG_BITS = 4;
  localparam int unsigned RING = 1 << TAG_BITS;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // One context per own bank, used in allocation order
  typedef struct packed {
    logic alloc;
    logic fe_loaded;
    logic erased;
    logic unnamed;
    logic [SEQ_W-1:0] seq;
    logic [PRB_W-1:0] prb;
    tdm_prb_flags_t prb_flags;
  } context_t;

  // Token fields kept until the rotation is done
  typedef struct packed {
    tdm_job_t job;
    logic [PRB_W-1:0] prb;
    logic [RE_IDX_W-1:0] re_idx;
    tdm_re_flags_t flags;
    tdm_prb_flags_t prb_flags;
    logic [C_W-1:0] c_eff;
  } meta_t;

  tdm_re_t re;
  context_t contexts[2];
  context_t head_context;
  logic head_pointer;

  logic slot_free;
  logic alloc;
  logic alloc_bank;
  tdm_state_hdr_t alloc_hdr;
  logic alloc_unnamed;
  logic alloc_repair;
  logic refresh;
  logic name_valid;
  logic fe_set;
  logic fe_set_erase;
  logic recomputed;
  logic current_bank;
  logic loader_active;
  logic header_pending;
  logic fe_wr_valid;
  logic fe_wr_bank;
  logic [SADDR_W-1:0] fe_wr_addr;
  logic [SWORD_W-1:0] fe_wr_data;
  logic parity_hit;
  logic [TAG_W+PRB_W-1:0] parity_info;

  tdm_cval_t [1:0][2*MAX_LAYERS-1:0][NUM_ANT-1:0] bank_qh;
  tdm_cval_t [1:0][2*MAX_LAYERS-1:0] bank_shift;

  // Decision for the head token
  logic dead;
  logic match;
  logic kept_match;
  logic erased;
  logic releases;
  logic token_ok;
  logic take_token;
  logic tight;
  logic tight_new;
  meta_t meta_new;

  // Issue stage
  logic advance;
  logic issue_valid;
  logic issue_compute;
  logic [GROUP_W-1:0] issue_group;
  logic [TAG_BITS-1:0] issue_tag;
  logic issue_bank;
  logic [LAYER_W-1:0] issue_layers;
  tdm_c16_t [NUM_ANT-1:0] issue_y;
  logic issue_free;
  logic issue_last;
  logic [TAG_BITS-1:0] next_tag;
  meta_t meta_ring[RING];

  logic rotate_valid;
  logic [TAG_BITS-1:0] rotate_tag;
  tdm_cval_t [MAX_LAYERS-1:0] rotate_y0;
  logic [NUM_LEVELS-1:0][VAL_W-1:0] rotate_yred;
  logic rotate_busy;
  meta_t meta_out;
  logic y0_full;
  logic y0_busy;
  tdm_tok_t token;
  tdm_y0_t y0_word;
  logic handshake;
  logic unused_fields;

  // Token taken in the previous cycle, whose fields enter the meta ring one cycle later
  logic pend_valid;
  logic [TAG_BITS-1:0] pend_tag;
  meta_t pend_meta;
  logic [SHIFT_W-1:0] pend_shift;
  meta_t ring_word;

  // PRB flags of the PRB whose REs are passing, kept across an abort
  logic kept_valid;
  logic [SEQ_W-1:0] kept_seq;
  logic [PRB_W-1:0] kept_prb;
  tdm_prb_flags_t kept_flags;

  assign re = re_i.data;
  assign head_context = contexts[head_pointer];

  // State loader
  tdm_search_loader #(
    .LEVELS(LEVELS)
  ) u_loader (
    .clk           (clk),
    .rst_n         (rst_n),
    .state_rd      (state_rd),
    .abort         (abort),
    .ended         (ended),
    .slot_free     (slot_free),
    .alloc         (alloc),
    .alloc_bank    (alloc_bank),
    .alloc_hdr     (alloc_hdr),
    .alloc_unnamed (alloc_unnamed),
    .alloc_repair  (alloc_repair),
    .refresh       (refresh),
    .name_valid    (name_valid),
    .name_job      (re.job),
    .name_prb      (re.prb),
    .chan_oldest   (chan_oldest),
    .fe_set        (fe_set),
    .fe_set_erase  (fe_set_erase),
    .recomputed    (recomputed),
    .current_bank  (current_bank),
    .active        (loader_active),
    .header_pending(header_pending),
    .fe_wr_valid   (fe_wr_valid),
    .fe_wr_bank    (fe_wr_bank),
    .fe_wr_addr    (fe_wr_addr),
    .fe_wr_data    (fe_wr_data),
    .load_valid    (load_valid),
    .load_bank     (load_bank),
    .load_level    (load_level),
    .load_addr     (load_addr),
    .load_data     (load_data),
    .load_set_valid(load_set_valid),
    .load_set_erase(load_set_erase),
    .load_tag      (load_tag),
    .stage_free    (stage_free),
    .llr_load      (llr_load),
    .chan_free_o   (chan_free_o),
    .recompute_o   (recompute_o),
    .parity_hit    (parity_hit),
    .parity_info   (parity_info)
  );

  // A bank is reused only once the issue stage has stopped reading it
  assign slot_free = !contexts[alloc_bank].alloc
                  && !(issue_valid && issue_compute && (issue_bank == alloc_bank));

  tdm_search_fe_bank u_bank (
    .clk     (clk),
    .wr_valid(fe_wr_valid),
    .wr_bank (fe_wr_bank),
    .wr_addr (fe_wr_addr),
    .wr_data (fe_wr_data),
    .qh      (bank_qh),
    .shift   (bank_shift)
  );

  // A token with state waits for its context, and one without passes erased
  assign dead = re.no_state || ended[re.job.seq];
  assign match = head_context.alloc && !head_context.unnamed && (head_context.seq == re.job.seq)
              && (head_context.prb == re.prb);
  assign erased = re.erased || re.marker || dead || head_context.erased;
  assign releases = !dead && re.last_of_prb;
  assign token_ok = re_i.valid && (dead || (match && head_context.fe_loaded));

  // Name a context whose state header could not be read after the first live RE that meets it
  assign name_valid = head_context.alloc && head_context.unnamed && re_i.valid && !dead;

  assign issue_free = !issue_valid || issue_last;
  assign take_token = advance && issue_free && token_ok;
  assign re_i.ready = take_token;

  // Backlog watermark, sampled at the start of every RE
  tdm_search_backlog u_backlog (
    .clk               (clk),
    .rst_n             (rst_n),
    .start             (take_token && !re.marker),
    .start_first_of_job(re.first_of_job),
    .start_first_of_prb(re.first_of_prb),
    .re_interval       (cfg.re_interval),
    .watermark         (cfg.watermark),
    .tight             (tight),
    .tight_new         (tight_new)
  );

  // Fields of the new token
  always_comb begin
    meta_new = '0;
    meta_new.job = re.job;
    meta_new.prb = re.prb;
    meta_new.re_idx = re.re_idx;
    meta_new.flags.first_of_prb = re.first_of_prb && !re.marker;
    meta_new.flags.last_of_prb = re.last_of_prb;
    meta_new.flags.first_of_job = re.first_of_job;
    meta_new.flags.last_of_job = re.last_of_job;
    meta_new.flags.erased = erased;
    meta_new.flags.no_state = dead;
    meta_new.flags.marker = re.marker;
    meta_new.flags.tightened = tight && !erased;
    meta_new.flags.bank = dead ? 1'b0 : head_pointer;
    meta_new.prb_flags = dead ? '0 : head_context.prb_flags;
    meta_new.c_eff = re.job.c;
  end

  // Contexts, all dropped by an abort
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      contexts[0] <= '0;
      contexts[1] <= '0;
      head_pointer <= 1'b0;
    end else begin
      if (alloc) begin
        contexts[alloc_bank].alloc <= 1'b1;
        contexts[alloc_bank].fe_loaded <= 1'b0;
        contexts[alloc_bank].erased <= !alloc_repair
                                     && (alloc_hdr.info.flags.erased || alloc_unnamed);
        contexts[alloc_bank].unnamed <= alloc_unnamed;
        contexts[alloc_bank].seq <= alloc_hdr.info.job.seq;
        contexts[alloc_bank].prb <= alloc_hdr.info.prb;
        if (alloc_repair) begin
          contexts[alloc_bank].prb_flags <= '0;
        end else if (alloc_unnamed) begin
          contexts[alloc_bank].prb_flags <= '{erased: 1'b1, default: 1'b0};
        end else begin
          contexts[alloc_bank].prb_flags <= alloc_hdr.info.flags;
        end
      end

      // Take the flags of a repaired header from its recomputed entry
      if (refresh) begin
        contexts[current_bank].erased <= alloc_hdr.info.flags.erased;
        contexts[current_bank].prb_flags <= alloc_hdr.info.flags;
      end
      if (name_valid) begin
        contexts[head_pointer].unnamed <= 1'b0;
        contexts[head_pointer].seq <= re.job.seq;
        contexts[head_pointer].prb <= re.prb;
      end
      if (fe_set) begin
        contexts[current_bank].fe_loaded <= 1'b1;
        if (fe_set_erase) begin
          contexts[current_bank].erased <= 1'b1;
          contexts[current_bank].prb_flags.erased <= 1'b1;
        end
      end
      if (recomputed) begin
        contexts[current_bank].prb_flags.recomputed <= 1'b1;
      end
      if (take_token && releases) begin
        contexts[head_pointer].alloc <= 1'b0;
        head_pointer <= !head_pointer;
      end
    end
  end

  // Hold the taken token for one cycle, so that the meta ring and the kept PRB flags are written
  // from registers and not from the RE stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else begin
      pend_valid <= take_token;
    end
  end

  always_ff @(posedge clk) begin
    if (take_token) begin
      pend_tag <= next_tag;
      pend_meta <= meta_new;
      pend_shift <= cfg.tight_shift;
    end
  end

  // Keep the flags of the PRB in progress, so that its REs that an abort ends carry the same
  // flags as those that passed before it. A token without state of the kept PRB takes them. The
  // entry ends with the PRB or the job, because a sequence number can name a new job only after
  // the last token of the old one.
  assign kept_match = kept_valid && (kept_seq == pend_meta.job.seq) && (kept_prb == pend_meta.prb);

  // Complete the ring entry with the kept flags and the tightened radius
  always_comb begin
    ring_word = pend_meta;
    if (pend_meta.flags.no_state && !pend_meta.flags.marker && kept_match) begin
      ring_word.prb_flags = kept_flags;
    end
    if (pend_meta.flags.tightened) begin
      ring_word.c_eff = pend_meta.job.c >> pend_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_valid <= 1'b0;
    end else if (pend_valid) begin
      if (pend_meta.flags.marker || pend_meta.flags.last_of_prb || pend_meta.flags.last_of_job) begin
        kept_valid <= 1'b0;
      end else if (!pend_meta.flags.no_state) begin
        kept_valid <= 1'b1;
      end else if (!kept_match) begin
        kept_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pend_valid && !pend_meta.flags.no_state) begin
      kept_seq <= pend_meta.job.seq;
      kept_prb <= pend_meta.prb;
      kept_flags <= pend_meta.prb_flags;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_valid) begin
      meta_ring[pend_tag] <= ring_word;
    end
  end

  // Issue one row group a cycle, or one slot for a token without work
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      issue_group <= '0;
      issue_compute <= 1'b0;
      next_tag <= '0;
    end else if (advance) begin
      if (take_token) begin
        issue_valid <= 1'b1;
        issue_compute <= !erased;
        issue_group <= !erased ? '0 : GROUP_W'(GROUPS - 1);
        next_tag <= next_tag + 1'b1;
      end else if (issue_valid && !issue_last) begin
        issue_group <= issue_group + 1'b1;
      end else begin
        issue_valid <= 1'b0;
      end
    end
  end

  assign issue_last = (issue_group == GROUP_W'(GROUPS - 1));

  always_ff @(posedge clk) begin
    if (take_token) begin
      issue_tag <= next_tag;
      issue_bank <= head_pointer;
      issue_layers <= re.job.layers;
      issue_y <= re.y;
    end
  end

  tdm_search_rotate #(
    .TAG_BITS(TAG_BITS)
  ) u_rotate (
    .clk       (clk),
    .rst_n     (rst_n),
    .advance   (advance),
    .in_valid  (issue_valid),
    .in_compute(issue_compute),
    .in_group  (issue_group),
    .in_last   (issue_last),
    .in_tag    (issue_tag),
    .in_bank   (issue_bank),
    .in_layers (issue_layers),
    .in_y      (issue_y),
    .bank_qh   (bank_qh),
    .bank_shift(bank_shift),
    .out_valid (rotate_valid),
    .out_tag   (rotate_tag),
    .out_y0    (rotate_y0),
    .out_yred  (rotate_yred),
    .busy      (rotate_busy)
  );

  // Token into the stages and y0 into the side FIFO, always together. The FIFO is written only
  // here, so it cannot fill while a token waits. The rotation takes more than one cycle, so the
  // ring entry of a token is written before the token leaves it.
  assign meta_out = meta_ring[rotate_tag];

  always_comb begin
    token = '0;
    token.job = meta_out.job;
    token.prb = meta_out.prb;
    token.re_idx = meta_out.re_idx;
    token.flags = meta_out.flags;
    token.prb_flags = meta_out.prb_flags;
    token.c_eff = meta_out.c_eff;
    token.yred = rotate_yred;
    token.count = CNT_W'(1);
    y0_word.y0 = rotate_y0;
  end

  assign tok_o.valid = rotate_valid && !y0_full;
  assign tok_o.data = token;
  assign handshake = tok_o.valid && tok_o.ready;
  assign advance = !rotate_valid || handshake;

  tdm_search_y0_fifo u_y0_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .write     (handshake),
    .write_data(y0_word),
    .full      (y0_full),
    .out       (y0_o),
    .busy      (y0_busy)
  );

  // Events
  always_comb begin
    event_hit = '0;
    event_hit[EV_PARITY_STATE] = parity_hit;
    event_hit[EV_TIGHTENED] = take_token && tight_new && !erased;
    event_info = parity_hit ? parity_info : {re.job.tag, re.prb};
  end

  // Fields this unit never reads
  assign unused_fields = ^{cfg.watchdog_limit, cfg.llr_clip, alloc_hdr.perm, alloc_hdr.gain};

  assign busy = issue_valid || rotate_busy || y0_busy || contexts[0].alloc || contexts[1].alloc
             || header_pending || loader_active || pend_valid;

endmodule
