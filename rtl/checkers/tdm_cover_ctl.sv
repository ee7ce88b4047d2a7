// Control cover points

module tdm_cover_ctl
  import tdm_pkg::*;
#(
  parameter int unsigned SOURCES = 8
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic                             push_write,
  input tdm_reject_e                      push_reason,
  input logic                             abort_write,
  input logic                             flush_write,
  input logic                             job_valid,
  input logic                             job_ready,
  input logic [LAYER_W-1:0]               job_layers,
  input tdm_mod_e [MAX_LAYERS-1:0]        job_mods,
  input logic [M_W-1:0]                   job_m,
  input logic                             job_lll_en,
  input logic                             job_adaptive_en,
  input logic [CAP_W-1:0]                 job_swap_cap,
  input tdm_event_t [SOURCES-1:0]         event_hit
);

  logic job_pop;
  tdm_event_t events;
  logic [MAX_LAYERS-1:0][3:0] mod_match;
  logic aborted;
  logic flushed;

  assign job_pop = job_valid && job_ready;

  // Merge the event sources
  always_comb begin
    events = '0;
    for (int source = 0; source < SOURCES; source++) begin
      events |= event_hit[source];
    end
  end

  // Used layers that all carry one modulation
  always_comb begin
    for (int layers = 1; layers <= MAX_LAYERS; layers++) begin
      for (int mod = 0; mod < 4; mod++) begin
        mod_match[layers-1][mod] = 1'b1;
        for (int layer = 0; layer < layers; layer++) begin
          if (job_mods[layer] != tdm_mod_e'(mod)) begin
            mod_match[layers-1][mod] = 1'b0;
          end
        end
      end
    end
  end

  // Remember an abort until the next job starts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborted <= 1'b0;
      flushed <= 1'b0;
    end else if (abort_write) begin
      aborted <= 1'b1;
      flushed <= flush_write;
    end else if (job_pop) begin
      aborted <= 1'b0;
      flushed <= 1'b0;
    end
  end

  // Layer counts against modulations, written out because Verilator merges the counts of a generate loop
`define TDM_COVER_LAYERS_MOD(LAYERS, MOD) \
  c_layers_``LAYERS``_mod_``MOD : cover property (@(posedge clk) disable iff (!rst_n) \
    job_pop && job_layers == LAYER_W'(LAYERS) && mod_match[LAYERS-1][MOD]);

  `TDM_COVER_LAYERS_MOD(1, 0)
  `TDM_COVER_LAYERS_MOD(1, 1)
  `TDM_COVER_LAYERS_MOD(1, 2)
  `TDM_COVER_LAYERS_MOD(1, 3)
  `TDM_COVER_LAYERS_MOD(2, 0)
  `TDM_COVER_LAYERS_MOD(2, 1)
  `TDM_COVER_LAYERS_MOD(2, 2)
  `TDM_COVER_LAYERS_MOD(2, 3)
  `TDM_COVER_LAYERS_MOD(3, 0)
  `TDM_COVER_LAYERS_MOD(3, 1)
  `TDM_COVER_LAYERS_MOD(3, 2)
  `TDM_COVER_LAYERS_MOD(3, 3)
  `TDM_COVER_LAYERS_MOD(4, 0)
  `TDM_COVER_LAYERS_MOD(4, 1)
  `TDM_COVER_LAYERS_MOD(4, 2)
  `TDM_COVER_LAYERS_MOD(4, 3)
  `TDM_COVER_LAYERS_MOD(5, 0)
  `TDM_COVER_LAYERS_MOD(5, 1)
  `TDM_COVER_LAYERS_MOD(5, 2)
  `TDM_COVER_LAYERS_MOD(5, 3)
  `TDM_COVER_LAYERS_MOD(6, 0)
  `TDM_COVER_LAYERS_MOD(6, 1)
  `TDM_COVER_LAYERS_MOD(6, 2)
  `TDM_COVER_LAYERS_MOD(6, 3)
  `TDM_COVER_LAYERS_MOD(7, 0)
  `TDM_COVER_LAYERS_MOD(7, 1)
  `TDM_COVER_LAYERS_MOD(7, 2)
  `TDM_COVER_LAYERS_MOD(7, 3)
  `TDM_COVER_LAYERS_MOD(8, 0)
  `TDM_COVER_LAYERS_MOD(8, 1)
  `TDM_COVER_LAYERS_MOD(8, 2)
  `TDM_COVER_LAYERS_MOD(8, 3)
`undef TDM_COVER_LAYERS_MOD

  // Search and reduction settings
  c_m_1 : cover property (@(posedge clk) disable iff (!rst_n) job_pop && job_m == M_W'(1));
  c_m_4 : cover property (@(posedge clk) disable iff (!rst_n) job_pop && job_m == M_W'(4));
  c_m_8 : cover property (@(posedge clk) disable iff (!rst_n) job_pop && job_m == M_W'(8));
  c_adaptive : cover property (@(posedge clk) disable iff (!rst_n) job_pop && job_adaptive_en);
  c_swap_cap_0 : cover property (@(posedge clk) disable iff (!rst_n)
    job_pop && job_lll_en && job_swap_cap == CAP_W'(0));
  c_swap_cap_1 : cover property (@(posedge clk) disable iff (!rst_n)
    job_pop && job_lll_en && job_swap_cap == CAP_W'(1));
  c_swap_cap_3 : cover property (@(posedge clk) disable iff (!rst_n)
    job_pop && job_lll_en && job_swap_cap == CAP_W'(3));
  c_swap_cap_255 : cover property (@(posedge clk) disable iff (!rst_n)
    job_pop && job_lll_en && job_swap_cap == CAP_W'(255));

  // Refused pushes
  c_reject_queue_full : cover property (@(posedge clk) disable iff (!rst_n)
    push_write && push_reason == REJ_QUEUE_FULL);
  c_reject_ring_full : cover property (@(posedge clk) disable iff (!rst_n)
    push_write && push_reason == REJ_RING_FULL);
  c_reject_first_prb : cover property (@(posedge clk) disable iff (!rst_n)
    push_write && push_reason == REJ_FIRST_PRB);
  c_reject_prb_count : cover property (@(posedge clk) disable iff (!rst_n)
    push_write && push_reason == REJ_PRB_COUNT);
  c_reject_prb_range : cover property (@(posedge clk) disable iff (!rst_n)
    push_write && push_reason == REJ_PRB_RANGE);
  c_reject_layers : cover property (@(posedge clk) disable iff (!rst_n)
    push_write && push_reason == REJ_LAYERS);
  c_reject_delta : cover property (@(posedge clk) disable iff (!rst_n)
    push_write && push_reason == REJ_DELTA);
  c_reject_m : cover property (@(posedge clk) disable iff (!rst_n)
    push_write && push_reason == REJ_M);
  c_reject_reserved : cover property (@(posedge clk) disable iff (!rst_n)
    push_write && push_reason == REJ_RESERVED);
  c_reject_dup_tag : cover property (@(posedge clk) disable iff (!rst_n)
    push_write && push_reason == REJ_DUP_TAG);

  // Events of every unit
  c_event_framing_ch : cover property (@(posedge clk) disable iff (!rst_n) events[EV_FRAMING_CH]);
  c_event_framing_re : cover property (@(posedge clk) disable iff (!rst_n) events[EV_FRAMING_RE]);
  c_event_parity_ch : cover property (@(posedge clk) disable iff (!rst_n) events[EV_PARITY_CH]);
  c_event_parity_re : cover property (@(posedge clk) disable iff (!rst_n) events[EV_PARITY_RE]);
  c_event_parity_state : cover property (@(posedge clk) disable iff (!rst_n) events[EV_PARITY_STATE]);
  c_event_rank_def : cover property (@(posedge clk) disable iff (!rst_n) events[EV_RANK_DEF]);
  c_event_lll_cap : cover property (@(posedge clk) disable iff (!rst_n) events[EV_LLL_CAP]);
  c_event_watchdog : cover property (@(posedge clk) disable iff (!rst_n) events[EV_WATCHDOG]);
  c_event_tightened : cover property (@(posedge clk) disable iff (!rst_n) events[EV_TIGHTENED]);
  c_event_prb_erased : cover property (@(posedge clk) disable iff (!rst_n) events[EV_PRB_ERASED]);

  // Abort with and without flush, then a queued job
  c_abort : cover property (@(posedge clk) disable iff (!rst_n) abort_write && !flush_write);
  c_abort_flush : cover property (@(posedge clk) disable iff (!rst_n) flush_write);
  c_job_after_abort : cover property (@(posedge clk) disable iff (!rst_n) job_pop && aborted && !flushed);
  c_job_after_flush : cover property (@(posedge clk) disable iff (!rst_n) job_pop && flushed);

endmodule

bind tdm_ctl tdm_cover_ctl #(
  .SOURCES (SOURCES)
) u_cover_ctl (
  .clk             (clk),
  .rst_n           (rst_n),
  .push_write      (push_write),
  .push_reason     (push_reason),
  .abort_write     (abort_write),
  .flush_write     (flush_write),
  .job_valid       (job_valid),
  .job_ready       (job_ready),
  .job_layers      (head_job.layers),
  .job_mods        (head_job.mods),
  .job_m           (head_job.m),
  .job_lll_en      (head_job.lll_en),
  .job_adaptive_en (head_job.adaptive_en),
  .job_swap_cap    (head_job.swap_cap),
  .event_hit       (event_hit)
);
