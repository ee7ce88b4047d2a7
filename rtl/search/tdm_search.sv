// K-best search unit

module tdm_search
  import tdm_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  tdm_stream_if.dst         re_i,
  tdm_state_rd_if.reader    state_rd,
  tdm_stream_if.src         chan_free_o,
  input  tdm_chan_oldest_t  chan_oldest,
  tdm_stream_if.src         recompute_o,
  tdm_bank_load_if.loader   llr_load,
  tdm_stream_if.src         list_o,
  tdm_stream_if.src         y0_o,
  tdm_ctl_if.unit           ctl
);

  localparam int unsigned INFLIGHT_W = 12;

  tdm_stream_if #(.T(tdm_tok_t)) root_link ();

  logic load_valid;
  logic load_bank;
  logic [3:0] load_level;
  logic [SADDR_W-1:0] load_addr;
  logic [SWORD_W-1:0] load_data;
  logic load_set_valid;
  logic load_set_erase;
  logic [SEQ_W+PRB_W-1:0] load_tag;
  logic [NUM_LEVELS-1:0][1:0] stage_free;
  logic watchdog_hit;
  logic [TAG_W-1:0] watchdog_tag;
  logic [PRB_W-1:0] watchdog_prb;
  logic watchdog_report;
  logic [TAG_W+PRB_W-1:0] watchdog_info;
  logic watchdog_held;
  logic [TAG_W+PRB_W-1:0] watchdog_held_info;
  logic fe_reports;
  tdm_event_t fe_event_q;
  logic [TAG_W+PRB_W-1:0] fe_info_q;
  logic watchdog_hit_q;
  logic [TAG_W+PRB_W-1:0] watchdog_name_q;
  tdm_event_t fe_event;
  logic [TAG_W+PRB_W-1:0] fe_info;
  logic fe_busy;
  logic [INFLIGHT_W-1:0] inflight;
  logic entered;
  logic left;
  tdm_tok_t list_token;
  logic list_last;
  logic unused_list;

  // Front end
  tdm_search_fe #(
    .LEVELS(NUM_LEVELS)
  ) u_fe (
    .clk           (clk),
    .rst_n         (rst_n),
    .re_i          (re_i),
    .state_rd      (state_rd),
    .chan_free_o   (chan_free_o),
    .chan_oldest   (chan_oldest),
    .recompute_o   (recompute_o),
    .llr_load      (llr_load),
    .tok_o         (root_link),
    .y0_o          (y0_o),
    .load_valid    (load_valid),
    .load_bank     (load_bank),
    .load_level    (load_level),
    .load_addr     (load_addr),
    .load_data     (load_data),
    .load_set_valid(load_set_valid),
    .load_set_erase(load_set_erase),
    .load_tag      (load_tag),
    .stage_free    (stage_free),
    .cfg           (ctl.cfg),
    .abort         (ctl.abort),
    .ended         (ctl.ended),
    .event_hit     (fe_event),
    .event_info    (fe_info),
    .busy          (fe_busy)
  );

  // Stages
  tdm_search_pipe #(
    .LEVELS(NUM_LEVELS),
    .M_MAX (MAX_M)
  ) u_pipe (
    .clk           (clk),
    .rst_n         (rst_n),
    .tok_i         (root_link),
    .tok_o         (list_o),
    .load_valid    (load_valid),
    .load_bank     (load_bank),
    .load_level    (load_level),
    .load_addr     (load_addr),
    .load_data     (load_data),
    .load_set_valid(load_set_valid),
    .load_set_erase(load_set_erase),
    .load_tag      (load_tag),
    .bank_free     (stage_free),
    .abort         (ctl.abort),
    .ended         (ctl.ended),
    .watchdog_limit(ctl.cfg.watchdog_limit),
    .watchdog_hit  (watchdog_hit),
    .watchdog_tag  (watchdog_tag),
    .watchdog_prb  (watchdog_prb)
  );

  // Tokens inside the stages
  assign entered = root_link.valid && root_link.ready;
  assign left = list_o.valid && list_o.ready;
  assign list_token = list_o.data;
  assign list_last = list_token.flags.last_of_prb;

  // The list itself is read by the LLR unit only
  assign unused_list = ^list_token;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + INFLIGHT_W'(entered) - INFLIGHT_W'(left);
    end
  end

  // Register the reports of the front end and the pipeline, so that no path runs from the RE
  // stream through the front end into the control unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fe_event_q <= '0;
      watchdog_hit_q <= 1'b0;
    end else begin
      fe_event_q <= fe_event;
      watchdog_hit_q <= watchdog_hit;
    end
  end

  always_ff @(posedge clk) begin
    fe_info_q <= fe_info;
    watchdog_name_q <= {watchdog_tag, watchdog_prb};
  end

  // Hold a watchdog report that meets an event of the front end until a cycle without one,
  // because the log entry of a cycle carries a single name. Cuts in the meantime join the held
  // report and keep its name.
  assign fe_reports = (fe_event_q != '0);
  assign watchdog_report = watchdog_held || watchdog_hit_q;
  assign watchdog_info = watchdog_held ? watchdog_held_info : watchdog_name_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watchdog_held <= 1'b0;
    end else begin
      watchdog_held <= watchdog_report && fe_reports;
    end
  end

  always_ff @(posedge clk) begin
    watchdog_held_info <= watchdog_info;
  end

  // Control sideband
  always_comb begin
    ctl.event_hit = fe_event_q;
    ctl.event_hit[EV_WATCHDOG] = watchdog_report && !fe_reports;
    ctl.event_info = fe_reports ? fe_info_q : watchdog_info;
  end

  assign ctl.busy = fe_busy || (inflight != '0) || fe_reports || watchdog_report;
  assign ctl.prb_done = left && list_last;

endmodule
