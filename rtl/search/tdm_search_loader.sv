// PRB state loader

module tdm_search_loader
  import tdm_pkg::*;
#(
  parameter int unsigned LEVELS = NUM_LEVELS,
  localparam int unsigned CONSUMERS = LEVELS + 2,
  localparam int unsigned CONSUMER_W = $clog2(CONSUMERS + 1),
  localparam int unsigned HDR_USED = ($bits(tdm_state_hdr_t) + SWORD_W - 1) / SWORD_W,
  localparam int unsigned RECOMPUTE_CAPPED_BIT = $bits(tdm_state_hdr_t),
  localparam int unsigned SEQ_WORD = ($bits(tdm_state_hdr_t) - SEQ_W) / SWORD_W
) (
  input  logic                         clk,
  input  logic                         rst_n,
  tdm_state_rd_if.reader               state_rd,
  input  logic                         abort,
  input  logic [JOB_QUEUE_DEPTH-1:0]   ended,

  // Contexts of the front end, one per own bank
  input  logic                         slot_free,
  output logic                         alloc,
  output logic                         alloc_bank,
  output tdm_state_hdr_t               alloc_hdr,
  output logic                         alloc_unnamed,
  output logic                         alloc_repair,
  output logic                         refresh,
  input  logic                         name_valid,
  input  tdm_job_t                     name_job,
  input  logic [PRB_W-1:0]             name_prb,
  input  tdm_chan_oldest_t             chan_oldest,
  output logic                         fe_set,
  output logic                         fe_set_erase,
  output logic                         recomputed,
  output logic                         current_bank,
  output logic                         active,
  output logic                         header_pending,

  // Front end bank words
  output logic                         fe_wr_valid,
  output logic                         fe_wr_bank,
  output logic [SADDR_W-1:0]           fe_wr_addr,
  output logic [SWORD_W-1:0]           fe_wr_data,

  // Stage banks
  output logic                         load_valid,
  output logic                         load_bank,
  output logic [3:0]                   load_level,
  output logic [SADDR_W-1:0]           load_addr,
  output logic [SWORD_W-1:0]           load_data,
  output logic                         load_set_valid,
  output logic                         load_set_erase,
  output logic [SEQ_W+PRB_W-1:0]       load_tag,
  input  logic [LEVELS-1:0][1:0]       stage_free,

  // LLR unit bank
  tdm_bank_load_if.loader              llr_load,

  tdm_stream_if.src                    chan_free_o,
  tdm_stream_if.src                    recompute_o,
  output logic                         parity_hit,
  output logic [TAG_W+PRB_W-1:0]       parity_info
);

  localparam int unsigned PENDING = 4;
  localparam int unsigned PENDING_W = $clog2(PENDING + 1);
  localparam int unsigned FE = 0;
  localparam int unsigned LLR = CONSUMERS - 1;

  typedef enum logic [3:0] {
    IDLE,
    HEADER_READ,
    HEADER_WAIT,
    DECIDE,
    ALLOCATE,
    NAME_WAIT,
    BANK_WAIT,
    WORDS,
    SET_WAIT,
    DRAIN,
    INVALIDATE,
    REQUEST,
    REDO_WAIT,
    RELEASE,
    DROP,
    ABANDON
  } state_e;

  typedef struct packed {
    logic header;
    logic [CONSUMER_W-1:0] consumer;
    logic [SADDR_W-1:0] addr;
  } pending_t;

  state_e state;
  logic [HDR_USED-1:0][SWORD_W-1:0] header_words;
  logic [HDR_USED*SWORD_W-1:0] header_flat;
  logic unused_header;
  tdm_state_hdr_t header;
  logic header_recompute_capped;
  logic first_recompute_capped;
  logic [2:0] header_count;
  logic [CONSUMER_W-1:0] consumer;
  logic [1:0] segment;
  logic [SADDR_W-1:0] word;
  logic allocated;
  logic bank;
  logic next_bank;
  logic hits;
  logic erase_mode;
  logic error;
  logic untrusted;
  logic seq_lost;
  logic repairing;
  logic refresh_pending;
  logic name_differs;
  logic header_differs;
  logic [SEQ_W-1:0] entry_seq;
  logic [TAG_W-1:0] entry_tag;
  logic [PRB_W-1:0] entry_prb;
  logic [SEQ_W-1:0] name_seq;
  logic [TAG_W-1:0] name_tag;
  tdm_job_t named_job;
  logic job_named;
  logic header_oldest;
  logic name_oldest;
  logic entry_oldest;
  tdm_prb_info_t request;
  tdm_prb_info_t request_q;
  logic decide_hit;
  logic word_hit;
  logic naming;
  logic live_ended;
  logic abandon;
  logic discard;
  logic deliver;

  pending_t pending[PENDING];
  logic [$clog2(PENDING)-1:0] pending_head;
  logic [$clog2(PENDING)-1:0] pending_tail;
  logic [PENDING_W-1:0] pending_count;
  logic issue;
  logic issue_header;
  logic [SADDR_W-1:0] issue_addr;
  logic retire;
  pending_t retired;

  logic [SADDR_W-1:0] segment_start;
  logic [SADDR_W-1:0] segment_length;
  logic [1:0] segment_last;
  logic consumer_free;
  logic [3:0] stage_index;
  logic [2:0] stage_pair;
  logic [15:0][1:0] stage_free_padded;
  logic set_now;

  assign header_flat = header_words;
  assign header = header_flat[$bits(tdm_state_hdr_t)-1:0];
  assign header_recompute_capped = header_flat[RECOMPUTE_CAPPED_BIT];
  assign unused_header = ^header_flat[HDR_USED*SWORD_W-1:RECOMPUTE_CAPPED_BIT+1];
  assign live_ended = ended[header.info.job.seq] && !seq_lost;
  assign name_seq = name_job.seq;
  assign name_tag = name_job.tag;
  assign name_differs = (name_seq != header.info.job.seq) || (name_prb != header.info.prb);

  // Names checked against the oldest live channel entry, which no state error can change
  assign header_oldest = chan_oldest.valid && (chan_oldest.seq == header.info.job.seq)
                      && (chan_oldest.prb == header.info.prb);
  assign name_oldest = chan_oldest.valid && (chan_oldest.seq == name_seq)
                    && (chan_oldest.prb == name_prb);
  assign entry_oldest = chan_oldest.valid && (chan_oldest.seq == entry_seq)
                     && (chan_oldest.prb == entry_prb);
  assign header_differs = (entry_seq != header.info.job.seq) || (entry_prb != header.info.prb);

  // Words of each consumer
  always_comb begin
    segment_start = '0;
    segment_length = '0;
    segment_last = '0;
    if (consumer == CONSUMER_W'(FE)) begin
      segment_last = 2'd1;
      segment_start = (segment == 2'd0) ? SADDR_W'(SA_HDR) : SADDR_W'(SA_QH);
      segment_length = (segment == 2'd0) ? SADDR_W'(HDR_USED) : SADDR_W'(SA_R - SA_QH);
    end else if (consumer == CONSUMER_W'(LLR)) begin
      segment_last = 2'd3;
      case (segment)
        2'd0: begin
          segment_start = SADDR_W'(SA_HDR);
          segment_length = SADDR_W'(HDR_USED);
        end
        2'd1: begin
          segment_start = SADDR_W'(SA_R);
          segment_length = SADDR_W'(MAX_LAYERS * MAX_LAYERS);
        end
        2'd2: begin
          segment_start = SADDR_W'(SA_T);
          segment_length = SADDR_W'(MAX_LAYERS * MAX_LAYERS);
        end
        default: begin
          segment_start = SADDR_W'(SA_REG);
          segment_length = SADDR_W'(MAX_LAYERS);
        end
      endcase
    end else begin
      segment_last = 2'd1;
      segment_start = (segment == 2'd0) ? SADDR_W'(SA_RRED) + SADDR_W'({stage_pair, 3'b000})
                                        : SADDR_W'(SA_RCP_RED) + SADDR_W'(stage_pair);
      segment_length = (segment == 2'd0) ? SADDR_W'(MAX_LAYERS) : SADDR_W'(1);
    end
  end

  // Own bank of the consumer being loaded, levels padded to a power of two
  assign stage_index = 4'(int'(LEVELS) - int'(consumer));
  assign stage_pair = stage_index[3:1];
  assign stage_free_padded = (2 * 16)'(stage_free);

  always_comb begin
    if (consumer == CONSUMER_W'(FE)) begin
      consumer_free = 1'b1;
    end else if (consumer == CONSUMER_W'(LLR)) begin
      consumer_free = llr_load.bank_free[bank];
    end else begin
      consumer_free = stage_free_padded[stage_index][bank];
    end
  end

  // Reads in flight. The header is read in full even after a parity hit, because the recompute
  // request needs it.
  assign issue = ((state == HEADER_READ) || ((state == WORDS) && !erase_mode && !error)) && !abort
              && (pending_count != PENDING_W'(PENDING));
  assign issue_header = (state == HEADER_READ);
  assign issue_addr = issue_header ? SADDR_W'(SA_HDR) + SADDR_W'(header_count) : segment_start + word;
  assign retire = state_rd.rvalid;
  assign retired = pending[pending_head];

  assign state_rd.rd_en = issue;
  assign state_rd.rd_addr = issue_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_head <= '0;
      pending_tail <= '0;
      pending_count <= '0;
    end else begin
      if (issue) begin
        pending_tail <= pending_tail + 1'b1;
      end
      if (retire) begin
        pending_head <= pending_head + 1'b1;
      end
      pending_count <= pending_count + PENDING_W'(issue) - PENDING_W'(retire);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pending[pending_tail] <= '{header: issue_header, consumer: consumer, addr: issue_addr};
    end
  end

  // Returned words, dropped after a parity hit and after an abort. A header word read with an
  // error is kept, because the buffer has replaced it by its copy when it sets repaired.
  assign discard = abort || (state == ABANDON);
  assign deliver = retire && !retired.header && !error && !state_rd.perr && !discard;

  always_ff @(posedge clk) begin
    if (retire && retired.header) begin
      header_words[retired.addr[2:0]] <= state_rd.rdata;
    end
  end

  assign fe_wr_valid = deliver && (retired.consumer == CONSUMER_W'(FE));
  assign fe_wr_bank = bank;
  assign fe_wr_addr = retired.addr;
  assign fe_wr_data = state_rd.rdata;

  assign set_now = (state == SET_WAIT) && (pending_count == '0) && !error && !abort;

  always_comb begin
    load_valid = deliver && (retired.consumer != CONSUMER_W'(FE))
              && (retired.consumer != CONSUMER_W'(LLR));
    load_bank = bank;
    load_level = load_valid ? 4'(int'(LEVELS) - int'(retired.consumer))
                            : 4'(int'(LEVELS) - int'(consumer));
    load_addr = retired.addr;
    load_data = state_rd.rdata;
    load_set_valid = set_now && (consumer != CONSUMER_W'(FE)) && (consumer != CONSUMER_W'(LLR));
    load_set_erase = erase_mode;
    load_tag = {entry_seq, entry_prb};
  end

  assign llr_load.wr_valid = deliver && (retired.consumer == CONSUMER_W'(LLR));
  assign llr_load.wr_bank = bank;
  assign llr_load.wr_addr = retired.addr;
  assign llr_load.wr_data = state_rd.rdata;
  assign llr_load.set_valid = set_now && (consumer == CONSUMER_W'(LLR));
  assign llr_load.set_erase = erase_mode;
  assign llr_load.set_recomputed = recomputed;
  assign llr_load.set_tag = {entry_seq, entry_prb};

  assign fe_set = set_now && (consumer == CONSUMER_W'(FE));
  assign fe_set_erase = erase_mode;

  // Entry sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      header_count <= '0;
      consumer <= '0;
      segment <= '0;
      word <= '0;
      allocated <= 1'b0;
      bank <= 1'b0;
      next_bank <= 1'b0;
      hits <= 1'b0;
      erase_mode <= 1'b0;
      error <= 1'b0;
      untrusted <= 1'b0;
      seq_lost <= 1'b0;
      repairing <= 1'b0;
      refresh_pending <= 1'b0;
      abandon <= 1'b0;
      first_recompute_capped <= 1'b0;
      job_named <= 1'b0;
    end else if (abort) begin
      // Abandon the entry, but finish a recompute request that is already offered
      state <= (state == REQUEST && !recompute_o.ready) ? REQUEST : ABANDON;
      abandon <= (state == REQUEST) && !recompute_o.ready;
      consumer <= '0;
      segment <= '0;
      word <= '0;
      allocated <= 1'b0;
      bank <= 1'b0;
      next_bank <= 1'b0;
      hits <= 1'b0;
      erase_mode <= 1'b0;
      error <= 1'b0;
      untrusted <= 1'b0;
      seq_lost <= 1'b0;
      repairing <= 1'b0;
      refresh_pending <= 1'b0;
      job_named <= 1'b0;
    end else begin
      if (retire && state_rd.perr && !discard) begin
        error <= 1'b1;
      end
      if (retire && retired.header && state_rd.perr && !state_rd.repaired && !discard) begin
        untrusted <= 1'b1;
        if (retired.addr == SADDR_W'(SA_HDR + SEQ_WORD)) begin
          seq_lost <= 1'b1;
        end
      end

      case (state)
        IDLE: begin
          if (state_rd.avail) begin
            state <= HEADER_READ;
            header_count <= '0;
            untrusted <= 1'b0;
            seq_lost <= 1'b0;
          end
        end

        HEADER_READ: begin
          if (issue) begin
            header_count <= header_count + 1'b1;
            if (header_count == 3'(HDR_USED - 1)) begin
              state <= HEADER_WAIT;
            end
          end
        end

        HEADER_WAIT: begin
          if (pending_count == '0) begin
            state <= DECIDE;
          end
        end

        DECIDE: begin
          refresh_pending <= 1'b0;
          if (error && !hits && !untrusted && live_ended && header_oldest) begin
            state <= DRAIN;
          end else if (error && !hits && !untrusted) begin
            // Name a repaired header from the order of the REs before its recompute, because
            // the copy may hold an even number of flips in its identity fields
            error <= 1'b0;
            repairing <= 1'b1;
            state <= ALLOCATE;
          end else if (error && live_ended && !allocated && header_oldest) begin
            error <= 1'b0;
            state <= DROP;
          end else if (error) begin
            // A second hit, or a header that neither the RAM nor the copy holds intact, erases
            // the PRB. A recompute request built from that header could name another PRB, so an
            // untrusted header gets no request, and its PRB is named by the front end instead.
            error <= 1'b0;
            erase_mode <= 1'b1;
            state <= allocated ? BANK_WAIT : ALLOCATE;
          end else if (allocated && hits && (consumer != CONSUMER_W'(FE))
                       && header_recompute_capped && !first_recompute_capped) begin
            // The recompute cap changed the result, and the consumers loaded before the hit
            // hold the first one, so the PRB is erased from the failing consumer on
            erase_mode <= 1'b1;
            state <= BANK_WAIT;
          end else if (allocated && header_differs) begin
            // A clean header read again must still name the PRB of its context
            erase_mode <= 1'b1;
            state <= BANK_WAIT;
          end else if (allocated) begin
            erase_mode <= erase_mode || (refresh_pending && header.info.flags.erased);
            state <= BANK_WAIT;
          end else if (!header_oldest) begin
            // A clean header that does not name the oldest live channel entry holds the same
            // even flips in the RAM word and its copy, so it is untrusted
            untrusted <= 1'b1;
            erase_mode <= 1'b1;
            state <= ALLOCATE;
          end else if (live_ended) begin
            state <= DROP;
          end else begin
            state <= ALLOCATE;
          end
        end

        ALLOCATE: begin
          if (slot_free) begin
            allocated <= 1'b1;
            bank <= next_bank;
            next_bank <= !next_bank;
            // Erase a PRB whose channel was erased even when its clean header says otherwise,
            // because the same flips in the RAM word and its copy can clear the flag
            erase_mode <= erase_mode
                       || ((header.info.flags.erased || chan_oldest.erased) && !repairing);
            consumer <= CONSUMER_W'(FE);
            segment <= '0;
            word <= '0;
            entry_seq <= header.info.job.seq;
            entry_tag <= header.info.job.tag;
            entry_prb <= header.info.prb;
            job_named <= 1'b0;
            state <= (untrusted || repairing) ? NAME_WAIT : BANK_WAIT;
          end
        end

        // Take the name of the first live RE that meets this context at the head of the front
        // end, because entries and live PRBs come in the same order
        NAME_WAIT: begin
          if (name_valid) begin
            entry_seq <= name_seq;
            entry_tag <= name_tag;
            entry_prb <= name_prb;
            named_job <= name_job;
            job_named <= 1'b1;
            repairing <= 1'b0;
            if (repairing && !name_differs && name_oldest && !chan_oldest.erased) begin
              hits <= 1'b1;
              first_recompute_capped <= header_recompute_capped;
              refresh_pending <= 1'b1;
              state <= INVALIDATE;
            end else begin
              // Erase a repaired header that names another PRB, or whose channel entry is gone or
              // was never written
              erase_mode <= 1'b1;
              state <= BANK_WAIT;
            end
          end
        end

        BANK_WAIT: begin
          if (consumer_free) begin
            state <= erase_mode ? SET_WAIT : WORDS;
          end
        end

        WORDS: begin
          if (error) begin
            state <= DRAIN;
          end else if (issue) begin
            if (word == segment_length - 1'b1) begin
              word <= '0;
              if (segment == segment_last) begin
                segment <= '0;
                state <= SET_WAIT;
              end else begin
                segment <= segment + 1'b1;
              end
            end else begin
              word <= word + 1'b1;
            end
          end
        end

        SET_WAIT: begin
          if (error) begin
            state <= DRAIN;
          end else if (set_now) begin
            if (consumer == CONSUMER_W'(LLR)) begin
              state <= RELEASE;
            end else begin
              consumer <= consumer + 1'b1;
              state <= BANK_WAIT;
            end
          end
        end

        DRAIN: begin
          if (pending_count == '0) begin
            error <= 1'b0;
            word <= '0;
            segment <= '0;
            if (hits || !(allocated ? entry_oldest : header_oldest)) begin
              // Second hit on this PRB, or no channel entry to recompute it from, so the rest of
              // its consumers get erased banks
              erase_mode <= 1'b1;
              state <= allocated ? BANK_WAIT : ALLOCATE;
            end else begin
              hits <= 1'b1;
              first_recompute_capped <= header_recompute_capped;
              state <= INVALIDATE;
            end
          end
        end

        INVALIDATE: begin
          state <= REQUEST;
        end

        REQUEST: begin
          if (recompute_o.ready) begin
            state <= abandon ? IDLE : REDO_WAIT;
            abandon <= 1'b0;
          end
        end

        REDO_WAIT: begin
          if (live_ended && !allocated) begin
            state <= DROP;
          end else if (state_rd.avail) begin
            state <= HEADER_READ;
            header_count <= '0;
            untrusted <= 1'b0;
            seq_lost <= 1'b0;
          end
        end

        RELEASE: begin
          if (chan_free_o.ready) begin
            state <= IDLE;
            allocated <= 1'b0;
            hits <= 1'b0;
            erase_mode <= 1'b0;
            consumer <= '0;
          end
        end

        DROP: begin
          state <= IDLE;
          hits <= 1'b0;
          erase_mode <= 1'b0;
        end

        ABANDON: begin
          if (pending_count == '0) begin
            state <= IDLE;
          end
        end

        default: state <= IDLE;
      endcase
    end
  end

  // The entry leaves the buffer once every consumer holds its part
  assign state_rd.pop = !abort && (((state == RELEASE) && chan_free_o.ready) || (state == DROP));
  assign state_rd.invalidate = !abort && (state == INVALIDATE);
  assign chan_free_o.valid = !abort && (state == RELEASE);

  // Release the channel entry by the PRB's name, so that no header field picks the entry
  always_comb begin
    chan_free_o.data = '0;
    chan_free_o.data.by_name = 1'b1;
    chan_free_o.data.seq = entry_seq;
    chan_free_o.data.prb = entry_prb;
  end

  // Recompute request for the PRB that failed its parity check, named by its context once it
  // has one. The channel entry is the oldest live one. The job of a repaired header comes from
  // the RE that named it, and its flags are cleared, because the copy may hold an even number of
  // flips in any field. tdm_qr and tdm_lll set the flags again.
  always_comb begin
    request = header.info;
    request.recompute = 1'b1;
    request.chan_entry = chan_oldest.entry;
    if (allocated && job_named) begin
      request.job = named_job;
      request.prb = entry_prb;
      request.flags = '0;
    end else if (allocated) begin
      request.job.seq = entry_seq;
      request.job.tag = entry_tag;
      request.prb = entry_prb;
    end
  end

  always_ff @(posedge clk) begin
    if (state == INVALIDATE) begin
      request_q <= request;
    end
  end

  assign recompute_o.data = request_q;
  assign recompute_o.valid = (state == REQUEST);

  // Context notices for the front end
  assign alloc = !abort && (state == ALLOCATE) && slot_free;
  assign alloc_bank = next_bank;
  assign alloc_hdr = header;
  assign alloc_unnamed = untrusted || repairing;
  assign alloc_repair = repairing;
  assign refresh = !abort && (state == DECIDE) && refresh_pending && !error && !header_differs;
  assign recomputed = hits && allocated;
  assign current_bank = bank;
  assign active = (state != IDLE) && (state != HEADER_READ) && (state != HEADER_WAIT);
  assign header_pending = (state == HEADER_READ) || (state == HEADER_WAIT)
                       || ((state == IDLE) && state_rd.avail);

  // Parity event, one for each pass over the entry. A hit on a header word of an entry without
  // a context is reported once the front end has named its PRB, and one on an entry of an
  // ended job once the whole header is in. A hit on a later word is reported at once, and the
  // entry is named by then.
  assign naming = (state == NAME_WAIT);
  assign word_hit = retire && !retired.header && state_rd.perr && !error && !discard;
  assign decide_hit = (state == DECIDE) && error && !abort
                   && !(!allocated && !live_ended && (untrusted || !hits));

  always_comb begin
    parity_hit = 1'b0;
    parity_info = {entry_tag, entry_prb};
    if (word_hit) begin
      parity_hit = 1'b1;
    end else if (decide_hit) begin
      parity_hit = 1'b1;
      if (!allocated) begin
        parity_info = {header.info.job.tag, header.info.prb};
      end
    end else if (naming && name_valid && !abort) begin
      parity_hit = 1'b1;
      parity_info = {name_tag, name_prb};
    end
  end

endmodule
