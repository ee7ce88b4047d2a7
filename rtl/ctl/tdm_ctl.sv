// Control unit

module tdm_ctl
  import tdm_pkg::*;
  import tdm_ctl_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,

  input  logic                     s_axil_awvalid,
  output logic                     s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_awaddr,
  input  logic [2:0]               s_axil_awprot,
  input  logic                     s_axil_wvalid,
  output logic                     s_axil_wready,
  input  logic [AXIL_DATA_W-1:0]   s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
  output logic                     s_axil_bvalid,
  input  logic                     s_axil_bready,
  output logic [1:0]               s_axil_bresp,
  input  logic                     s_axil_arvalid,
  output logic                     s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_araddr,
  input  logic [2:0]               s_axil_arprot,
  output logic                     s_axil_rvalid,
  input  logic                     s_axil_rready,
  output logic [AXIL_DATA_W-1:0]   s_axil_rdata,
  output logic [1:0]               s_axil_rresp,

  output logic                     irq,

  tdm_stream_if.src                job_o,
  tdm_stream_if.dst                record_i,

  tdm_ctl_if.ctl                   ingest_ctl,
  tdm_ctl_if.ctl                   qr_ctl,
  tdm_ctl_if.ctl                   lll_ctl,
  tdm_ctl_if.ctl                   state_ctl,
  tdm_ctl_if.ctl                   search_ctl,
  tdm_ctl_if.ctl                   llr_ctl,
  tdm_ctl_if.ctl                   out_ctl,
  tdm_start_if.ctl                 ingest_start
);

  localparam int unsigned COUNT_W = $clog2(JOB_QUEUE_DEPTH + 1);
  localparam int unsigned SOURCES = 8;
  localparam int unsigned INFO_W = TAG_W + PRB_W;
  localparam int unsigned PERF_W = 32;
  localparam int unsigned EVENT_COUNTER_W = 16;
  localparam int unsigned IRQ_W = 4;
  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h5444_4D01;

  // Sources of the error log
  localparam int unsigned SRC_CTL = 0;
  localparam int unsigned SRC_OUT = 7;

  logic write_en;
  logic [AXIL_ADDR_W-1:0] write_addr;
  logic [AXIL_DATA_W-1:0] write_data;
  logic write_error;
  logic read_en;
  logic [AXIL_ADDR_W-1:0] read_addr;
  logic [AXIL_DATA_W-1:0] read_data;
  logic read_error;
  logic [WORD_W-1:0] write_word;
  logic [WORD_W-1:0] read_word;

  logic [WDOG_W-1:0] watchdog_limit;
  logic [INTERVAL_W-1:0] re_interval;
  logic [WATERMARK_W-1:0] watermark;
  logic [SHIFT_W-1:0] tight_shift;
  logic [LLR_MAG_W-1:0] llr_clip;
  tdm_cfg_t cfg;
  logic [3:0][AXIL_DATA_W-1:0] desc;

  logic push_write;
  logic push_accept;
  tdm_reject_e push_reason;
  tdm_job_t push_job;
  logic [SEQ_W-1:0] next_seq;
  logic [AXIL_DATA_W-1:0] push_result;

  logic abort_write;
  logic flush_write;
  logic abort_pulse;
  logic flush_pulse;
  logic [COUNT_W-1:0] held_remove;
  logic [2:0] inject_pulse;

  tdm_job_t head_job;
  logic job_valid;
  logic job_ready;
  logic job_pop;
  logic [JOB_QUEUE_DEPTH-1:0] queue_valid;
  logic [JOB_QUEUE_DEPTH-1:0][TAG_W-1:0] queue_tag;
  logic [COUNT_W-1:0] queue_count;
  logic [COUNT_W-1:0] run_count;
  logic [JOB_QUEUE_DEPTH-1:0] running;
  logic [JOB_QUEUE_DEPTH-1:0] ended;
  logic [JOB_QUEUE_DEPTH-1:0] live;
  logic [JOB_QUEUE_DEPTH-1:0][TAG_W-1:0] live_tag;
  logic [COUNT_W:0] outstanding;

  tdm_record_t record;
  logic record_arrived;
  logic record_lost;
  logic record_write;
  logic record_retire;
  logic ring_pop;
  tdm_record_t head_record;
  logic [COUNT_W-1:0] ring_count;
  logic ring_written;
  logic [COUNT_W-1:0] flush_count;

  tdm_event_t [SOURCES-1:0] event_hit;
  logic [SOURCES-1:0][INFO_W-1:0] event_info;
  logic [3:0] control_reason;
  logic log_pop;
  logic log_overflow_clear;
  logic [NUM_EVENTS-1:0] counter_clear;
  tdm_event_t log_events;
  logic [2:0] log_source;
  logic [3:0] log_reason;
  logic [INFO_W-1:0] log_info;
  logic [COUNT_W-1:0] log_count;
  logic log_overflow;
  logic [NUM_EVENTS-1:0][EVENT_COUNTER_W-1:0] event_counter;
  logic event_reported;

  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_set;
  logic irq_raised;
  logic idle;
  logic idle_before;
  logic units_busy;

  logic perf_clear;
  logic [PERF_W-1:0] perf_cycles;
  logic [PERF_W-1:0] perf_res_out;
  logic [PERF_W-1:0] perf_qr_busy;
  logic [PERF_W-1:0] perf_qr_prbs;
  logic [PERF_W-1:0] perf_lll_busy;
  logic [PERF_W-1:0] perf_lll_prbs;
  logic [3:0] perf_sample;
  logic res_out_sample;

  logic unused;

  // Protection bits, byte strobes and read strobes carry no meaning here. The sequence number and
  // the outstanding count are kept for the bound checkers.
  assign unused = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb, write_addr[1:0], read_addr[1:0],
                    ingest_ctl.prb_done, state_ctl.prb_done, search_ctl.prb_done,
                    llr_ctl.prb_done, running, read_en, next_seq, outstanding};

  // Register port
  tdm_ctl_axil u_axil (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .write_en       (write_en),
    .write_addr     (write_addr),
    .write_data     (write_data),
    .write_error    (write_error),
    .write_late     (abort_write),
    .read_en        (read_en),
    .read_addr      (read_addr),
    .read_data      (read_data),
    .read_error     (read_error)
  );

  assign write_word = write_addr[AXIL_ADDR_W-1:2];
  assign read_word = read_addr[AXIL_ADDR_W-1:2];

  // Address decode
  function automatic logic mapped(logic [WORD_W-1:0] word);
    case (word)
      A_ID, A_STATUS, A_CONTROL, A_INJECT, A_IRQ_STATUS, A_IRQ_ENABLE,
      A_WATCHDOG, A_RE_INTERVAL, A_WATERMARK, A_TIGHT_SHIFT, A_LLR_CLIP,
      A_DESC0, A_DESC1, A_DESC2, A_DESC3, A_PUSH, A_PUSH_RESULT,
      A_REC0, A_REC1, A_REC2, A_REC3, A_REC4, A_REC_POP,
      A_LOG_STATUS, A_LOG0, A_LOG1, A_LOG_POP,
      A_PERF_CYCLES, A_PERF_RES_OUT, A_PERF_QR_BUSY, A_PERF_QR_PRBS,
      A_PERF_LLL_BUSY, A_PERF_LLL_PRBS, A_PERF_CLEAR: return 1'b1;
      default: return (word >= A_EVENT_COUNT) && (word < A_EVENT_COUNT + WORD_W'(NUM_EVENTS));
    endcase
  endfunction

  assign write_error = !mapped(write_word);
  assign read_error = !mapped(read_word);

  // Settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watchdog_limit <= WDOG_DEFAULT;
      re_interval <= INTERVAL_DEFAULT;
      watermark <= WATERMARK_DEFAULT;
      tight_shift <= SHIFT_DEFAULT;
      llr_clip <= LLR_CLIP_DEFAULT;
    end else begin
      if (write_to(write_en, write_word, A_WATCHDOG)) watchdog_limit <= write_data[WDOG_W-1:0];
      if (write_to(write_en, write_word, A_RE_INTERVAL)) re_interval <= write_data[INTERVAL_W-1:0];
      if (write_to(write_en, write_word, A_WATERMARK)) watermark <= write_data[WATERMARK_W-1:0];
      if (write_to(write_en, write_word, A_TIGHT_SHIFT)) tight_shift <= write_data[SHIFT_W-1:0];
      if (write_to(write_en, write_word, A_LLR_CLIP)) llr_clip <= write_data[LLR_MAG_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= '0;
    end else begin
      cfg.watchdog_limit <= watchdog_limit;
      cfg.re_interval <= re_interval;
      cfg.watermark <= watermark;
      cfg.tight_shift <= tight_shift;
      cfg.llr_clip <= llr_clip;
    end
  end

  // Descriptor and push
  tdm_ctl_push u_push (
    .clk         (clk),
    .rst_n       (rst_n),
    .write_en    (write_en),
    .write_word  (write_word),
    .write_data  (write_data),
    .queue_count (queue_count),
    .run_count   (run_count),
    .ring_count  (ring_count),
    .live        (live),
    .live_tag    (live_tag),
    .desc        (desc),
    .push_job    (push_job),
    .push_write  (push_write),
    .push_reason (push_reason),
    .push_accept (push_accept),
    .next_seq    (next_seq),
    .push_result (push_result),
    .outstanding (outstanding)
  );

  // Abort and parity injection pulses
  assign abort_write = write_to(write_en, write_word, A_CONTROL) && write_data[0];
  assign flush_write = abort_write && write_data[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_pulse <= 1'b0;
      flush_pulse <= 1'b0;
      inject_pulse <= '0;
    end else begin
      abort_pulse <= abort_write;
      flush_pulse <= flush_write;
      inject_pulse <= write_to(write_en, write_word, A_INJECT) ? write_data[2:0] : '0;
    end
  end

  // Remove the queued jobs whose start-of-job beats tdm_ingest held when the abort took effect.
  // tdm_ingest registers the count, so it is read in the cycle after the write, while the queue
  // still waits for the abort and takes neither a push nor a pop.
  assign held_remove = (abort_pulse && !flush_pulse) ? ingest_start.held_starts : '0;

  // Job queue, closed to tdm_ingest while an abort takes effect
  assign job_valid = (queue_count != '0) && !abort_write && !abort_pulse;
  assign job_ready = job_o.ready;
  assign job_pop = job_valid && job_ready;
  assign job_o.valid = job_valid;
  assign job_o.data = head_job;

  tdm_ctl_queue u_queue (
    .clk         (clk),
    .rst_n       (rst_n),
    .push        (push_accept),
    .push_job    (push_job),
    .pop         (job_pop),
    .retire      (record_retire),
    .abort       (abort_write),
    .flush       (flush_write),
    .remove      (held_remove),
    .head_job    (head_job),
    .queue_valid (queue_valid),
    .queue_tag   (queue_tag),
    .queue_count (queue_count),
    .run_count   (run_count),
    .running     (running),
    .ended       (ended),
    .live        (live),
    .live_tag    (live_tag)
  );

  // Completion records, always taken because every job reserved its slot
  assign record_i.ready = 1'b1;
  assign record = record_i.data;
  assign record_arrived = record_i.valid;
  assign record_lost = record_arrived
                     && (run_count == '0 || ring_count >= COUNT_W'(RING_DEPTH));
  assign record_write = record_arrived && !record_lost;
  assign record_retire = record_arrived && (run_count != '0);
  assign ring_pop = write_to(write_en, write_word, A_REC_POP);
  assign flush_count = flush_write ? queue_count : held_remove;

  tdm_ctl_ring u_ring (
    .clk          (clk),
    .rst_n        (rst_n),
    .write        (record_write),
    .write_record (record),
    .flush_count  (flush_count),
    .flush_tag    (queue_tag),
    .pop          (ring_pop),
    .head_record  (head_record),
    .count        (ring_count),
    .written      (ring_written)
  );

  // Event sources
  always_comb begin
    event_hit = '0;
    event_info = '0;
    control_reason = '0;
    if (push_write && !push_accept) begin
      event_hit[SRC_CTL][EV_DESC_REJECT] = 1'b1;
      event_info[SRC_CTL] = {push_job.tag, push_job.first_prb};
      control_reason = push_reason;
    end
    if (abort_write) begin
      event_hit[SRC_CTL][EV_ABORT] = 1'b1;
      control_reason = {3'b000, flush_write};
    end
    event_hit[1] = ingest_ctl.event_hit;
    event_info[1] = ingest_ctl.event_info;
    event_hit[2] = qr_ctl.event_hit;
    event_info[2] = qr_ctl.event_info;
    event_hit[3] = lll_ctl.event_hit;
    event_info[3] = lll_ctl.event_info;
    event_hit[4] = state_ctl.event_hit;
    event_info[4] = state_ctl.event_info;
    event_hit[5] = search_ctl.event_hit;
    event_info[5] = search_ctl.event_info;
    event_hit[6] = llr_ctl.event_hit;
    event_info[6] = llr_ctl.event_info;
    event_hit[SRC_OUT] = out_ctl.event_hit;
    event_info[SRC_OUT] = out_ctl.event_info;
    if (record_lost) begin
      event_hit[SRC_OUT][EV_RING_LOST] = 1'b1;
      event_info[SRC_OUT] = {record.tag, PRB_W'(0)};
    end
  end

  assign log_pop = write_to(write_en, write_word, A_LOG_POP);
  assign log_overflow_clear = write_to(write_en, write_word, A_LOG_STATUS) && write_data[8];

  always_comb begin
    for (int e = 0; e < NUM_EVENTS; e++) begin
      counter_clear[e] = write_to(write_en, write_word, A_EVENT_COUNT + WORD_W'(e));
    end
  end

  tdm_ctl_log #(
    .SOURCES   (SOURCES),
    .COUNTER_W (EVENT_COUNTER_W)
  ) u_log (
    .clk            (clk),
    .rst_n          (rst_n),
    .hit            (event_hit),
    .info           (event_info),
    .control_reason (control_reason),
    .pop            (log_pop),
    .overflow_clear (log_overflow_clear),
    .counter_clear  (counter_clear),
    .head_events    (log_events),
    .head_source    (log_source),
    .head_reason    (log_reason),
    .head_info      (log_info),
    .count          (log_count),
    .overflow       (log_overflow),
    .counter        (event_counter),
    .reported       (event_reported)
  );

  // Idle when nothing is queued, running or held by a unit
  assign units_busy = ingest_ctl.busy || qr_ctl.busy || lll_ctl.busy || state_ctl.busy
                    || search_ctl.busy || llr_ctl.busy || out_ctl.busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b1;
      idle_before <= 1'b1;
    end else begin
      idle <= (queue_count == '0) && (run_count == '0) && !units_busy;
      idle_before <= idle;
    end
  end

  // Interrupt
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_RECORD] = ring_written;
    irq_set[IRQ_REJECT] = push_write && !push_accept;
    irq_set[IRQ_EVENT] = event_reported;
    irq_set[IRQ_IDLE] = idle && !idle_before;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq_raised <= 1'b0;
    end else begin
      if (write_to(write_en, write_word, A_IRQ_STATUS)) begin
        irq_status <= (irq_status & ~write_data[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end
      if (write_to(write_en, write_word, A_IRQ_ENABLE)) begin
        irq_enable <= write_data[IRQ_W-1:0];
      end
      irq_raised <= |(irq_status & irq_enable);
    end
  end

  // Low throughout reset, like the ready and valid outputs
  assign irq = rst_n && irq_raised;

  // Performance counters
  assign perf_clear = write_to(write_en, write_word, A_PERF_CLEAR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_sample <= '0;
      res_out_sample <= 1'b0;
    end else begin
      perf_sample <= {lll_ctl.prb_done, lll_ctl.busy, qr_ctl.prb_done, qr_ctl.busy};
      res_out_sample <= out_ctl.prb_done;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || perf_clear) begin
      perf_cycles <= '0;
      perf_res_out <= '0;
      perf_qr_busy <= '0;
      perf_qr_prbs <= '0;
      perf_lll_busy <= '0;
      perf_lll_prbs <= '0;
    end else begin
      perf_cycles <= perf_cycles + 1'b1;
      perf_res_out <= perf_res_out + PERF_W'(res_out_sample);
      perf_qr_busy <= perf_qr_busy + PERF_W'(perf_sample[0]);
      perf_qr_prbs <= perf_qr_prbs + PERF_W'(perf_sample[1]);
      perf_lll_busy <= perf_lll_busy + PERF_W'(perf_sample[2]);
      perf_lll_prbs <= perf_lll_prbs + PERF_W'(perf_sample[3]);
    end
  end

  // Read data
  always_comb begin
    read_data = '0;
    case (read_word)
      A_ID: read_data = ID_VALUE;
      A_STATUS: begin
        read_data[0] = idle;
        read_data[8:4] = queue_count;
        read_data[16:12] = run_count;
        read_data[24:20] = ring_count;
      end
      A_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status;
      A_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable;
      A_WATCHDOG: read_data[WDOG_W-1:0] = watchdog_limit;
      A_RE_INTERVAL: read_data[INTERVAL_W-1:0] = re_interval;
      A_WATERMARK: read_data[WATERMARK_W-1:0] = watermark;
      A_TIGHT_SHIFT: read_data[SHIFT_W-1:0] = tight_shift;
      A_LLR_CLIP: read_data[LLR_MAG_W-1:0] = llr_clip;
      A_DESC0: read_data = desc[0];
      A_DESC1: read_data = desc[1];
      A_DESC2: read_data = desc[2];
      A_DESC3: read_data = desc[3];
      A_PUSH_RESULT: read_data = push_result;
      A_REC0: begin
        read_data[7:0] = head_record.tag;
        read_data[9:8] = head_record.status;
        read_data[31] = (ring_count != '0);
      end
      A_REC1: read_data = {head_record.erased_count, head_record.re_count};
      A_REC2: read_data[23:0] = head_record.clip_count;
      A_REC3: begin
        read_data[8:0] = head_record.capped_prbs;
        read_data[24:16] = head_record.recomputed_prbs;
      end
      A_REC4: begin
        read_data[8:0] = head_record.rank_def_prbs;
        read_data[24:16] = head_record.erased_prbs;
      end
      A_LOG_STATUS: begin
        read_data[4:0] = log_count;
        read_data[8] = log_overflow;
      end
      A_LOG0: begin
        read_data[NUM_EVENTS-1:0] = log_events;
        read_data[18:16] = log_source;
        read_data[23:20] = log_reason;
        read_data[31] = (log_count != '0);
      end
      A_LOG1: begin
        read_data[8:0] = log_info[PRB_W-1:0];
        read_data[23:16] = log_info[INFO_W-1:PRB_W];
      end
      A_PERF_CYCLES: read_data = perf_cycles;
      A_PERF_RES_OUT: read_data = perf_res_out;
      A_PERF_QR_BUSY: read_data = perf_qr_busy;
      A_PERF_QR_PRBS: read_data = perf_qr_prbs;
      A_PERF_LLL_BUSY: read_data = perf_lll_busy;
      A_PERF_LLL_PRBS: read_data = perf_lll_prbs;
      default: begin
        for (int e = 0; e < NUM_EVENTS; e++) begin
          if (read_word == A_EVENT_COUNT + WORD_W'(e)) begin
            read_data[EVENT_COUNTER_W-1:0] = event_counter[e];
          end
        end
      end
    endcase
  end

  // Broadcast to every unit
  assign ingest_ctl.cfg = cfg;
  assign qr_ctl.cfg = cfg;
  assign lll_ctl.cfg = cfg;
  assign state_ctl.cfg = cfg;
  assign search_ctl.cfg = cfg;
  assign llr_ctl.cfg = cfg;
  assign out_ctl.cfg = cfg;

  assign ingest_ctl.abort = abort_pulse;
  assign qr_ctl.abort = abort_pulse;
  assign lll_ctl.abort = abort_pulse;
  assign state_ctl.abort = abort_pulse;
  assign search_ctl.abort = abort_pulse;
  assign llr_ctl.abort = abort_pulse;
  assign out_ctl.abort = abort_pulse;

  assign ingest_ctl.ended = ended;
  assign qr_ctl.ended = ended;
  assign lll_ctl.ended = ended;
  assign state_ctl.ended = ended;
  assign search_ctl.ended = ended;
  assign llr_ctl.ended = ended;
  assign out_ctl.ended = ended;

  assign ingest_ctl.queue_valid = queue_valid;
  assign qr_ctl.queue_valid = queue_valid;
  assign lll_ctl.queue_valid = queue_valid;
  assign state_ctl.queue_valid = queue_valid;
  assign search_ctl.queue_valid = queue_valid;
  assign llr_ctl.queue_valid = queue_valid;
  assign out_ctl.queue_valid = queue_valid;

  assign ingest_ctl.queue_tag = queue_tag;
  assign qr_ctl.queue_tag = queue_tag;
  assign lll_ctl.queue_tag = queue_tag;
  assign state_ctl.queue_tag = queue_tag;
  assign search_ctl.queue_tag = queue_tag;
  assign llr_ctl.queue_tag = queue_tag;
  assign out_ctl.queue_tag = queue_tag;

  // Channel and RE buffers on tdm_ingest, state buffer on its own unit
  assign ingest_ctl.inject = inject_pulse[1:0];
  assign state_ctl.inject = {1'b0, inject_pulse[2]};
  assign qr_ctl.inject = '0;
  assign lll_ctl.inject = '0;
  assign search_ctl.inject = '0;
  assign llr_ctl.inject = '0;
  assign out_ctl.inject = '0;

endmodule
