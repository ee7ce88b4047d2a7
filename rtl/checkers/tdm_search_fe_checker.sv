// Search front end checker

module tdm_search_fe_checker
  import tdm_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,
  input logic                        tok_valid,
  input logic                        tok_ready,
  input logic [$bits(tdm_tok_t)-1:0] tok_data,
  input logic                        y0_valid,
  input logic                        y0_ready,
  input logic [$bits(tdm_y0_t)-1:0]  y0_data,
  input logic                        handshake,
  input logic                        y0_full,
  input logic                        take_token,
  input logic                        dead,
  input logic                        marker,
  input logic                        no_state,
  input logic                        context_alloc,
  input logic                        context_loaded,
  input logic [SEQ_W+PRB_W-1:0]      context_tag,
  input logic [SEQ_W+PRB_W-1:0]      token_tag,
  input logic                        issue_free,
  input logic                        name_valid,
  input logic                        loader_naming,
  input logic                        alloc,
  input logic                        alloc_unnamed,
  input logic                        alloc_repair,
  input logic                        refresh,
  input logic                        refresh_alloc,
  input logic                        refresh_unnamed,
  input logic                        refresh_loaded,
  input logic                        free_valid,
  input logic                        free_by_name,
  input logic                        tight,
  input logic                        tight_new,
  input tdm_chan_oldest_t            chan_oldest,
  input logic                        recompute_valid,
  input tdm_prb_info_t               recompute_data,
  input logic                        abandon
);

  tdm_tok_t token;
  logic unused_fields;
  logic unused_request;

  assign token = tdm_tok_t'(tok_data);
  assign unused_fields = ^{token.job, token.prb, token.re_idx, token.prb_flags, token.c_eff,
                           token.yred, token.count, token.metric, token.sym};
  assign unused_request = ^{recompute_data.job, recompute_data.first_of_job,
                            recompute_data.last_of_job, recompute_data.recompute,
                            recompute_data.flags};

  // Output handshakes
  tdm_stream_checker #(
    .WIDTH($bits(tdm_tok_t)),
    .CHECK_RESET(1'b1)
  ) u_tok_stream (
    .clk(clk),
    .rst_n(rst_n),
    .valid(tok_valid),
    .ready(tok_ready),
    .data(tok_data)
  );

  tdm_stream_checker #(
    .WIDTH($bits(tdm_y0_t)),
    .CHECK_RESET(1'b1)
  ) u_y0_stream (
    .clk(clk),
    .rst_n(rst_n),
    .valid(y0_valid),
    .ready(y0_ready),
    .data(y0_data)
  );

  // Token and y0 word leave together
  a_side_room : assert property (@(posedge clk) disable iff (!rst_n)
    handshake |-> !y0_full)
  else $error("token sent while the y0 FIFO was full");

  // Bank rules
  a_own_bank : assert property (@(posedge clk) disable iff (!rst_n)
    take_token && !dead |-> context_alloc && context_loaded)
  else $error("RE with state started before the front end bank was loaded");

  a_bank_tag : assert property (@(posedge clk) disable iff (!rst_n)
    take_token && !dead |-> context_tag == token_tag)
  else $error("token of seq %0d PRB %0d used the context of seq %0d PRB %0d",
              token_tag[PRB_W+:SEQ_W], token_tag[PRB_W-1:0], context_tag[PRB_W+:SEQ_W],
              context_tag[PRB_W-1:0]);

  a_name_wanted : assert property (@(posedge clk) disable iff (!rst_n)
    name_valid |-> loader_naming)
  else $error("context named while the loader did not wait for a name");

  // Repaired headers and channel releases
  a_repair_unnamed : assert property (@(posedge clk) disable iff (!rst_n)
    alloc && alloc_repair |-> alloc_unnamed)
  else $error("context of a repaired header allocated with the name read from the header");

  a_refresh_named : assert property (@(posedge clk) disable iff (!rst_n)
    refresh |-> refresh_alloc && !refresh_unnamed && !refresh_loaded)
  else $error("flags of a repaired header taken by a context that is not named or already loaded");

  a_free_by_name : assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> free_by_name)
  else $error("channel entry released by the number read from a state header");

  // Oldest live channel entry
  a_oldest_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(chan_oldest))
  else $error("chan_oldest unknown after reset");

  // Check a request only until the loader abandons its entry, because an abort can leave an
  // offered request to finish after the channel buffer was flushed.
  a_request_oldest : assert property (@(posedge clk) disable iff (!rst_n)
    recompute_valid && !abandon |-> chan_oldest.valid
                                 && recompute_data.chan_entry == chan_oldest.entry
                                 && recompute_data.job.seq == chan_oldest.seq
                                 && recompute_data.prb == chan_oldest.prb)
  else $error("request seq %0d PRB %0d entry %0d, oldest seq %0d PRB %0d entry %0d valid %0d",
              recompute_data.job.seq, recompute_data.prb, recompute_data.chan_entry,
              chan_oldest.seq, chan_oldest.prb, chan_oldest.entry, chan_oldest.valid);

  a_marker_no_state : assert property (@(posedge clk) disable iff (!rst_n)
    take_token && marker |-> no_state)
  else $error("marker record without no_state");

  a_one_issue : assert property (@(posedge clk) disable iff (!rst_n)
    take_token |-> issue_free)
  else $error("token issued while the issue stage was busy");

  // Backlog trigger and flags
  a_tight_new : assert property (@(posedge clk) disable iff (!rst_n)
    tight_new |-> tight)
  else $error("tightening event without a tightened RE");

  a_tight_not_erased : assert property (@(posedge clk) disable iff (!rst_n)
    tok_valid |-> !(token.flags.tightened && token.flags.erased))
  else $error("erased RE flagged tightened");

  a_marker_erased : assert property (@(posedge clk) disable iff (!rst_n)
    tok_valid && token.flags.marker |-> token.flags.erased)
  else $error("marker token not erased");

  a_root_count : assert property (@(posedge clk) disable iff (!rst_n)
    tok_valid |-> token.count == CNT_W'(1))
  else $error("root token without exactly one survivor");

endmodule

bind tdm_search_fe tdm_search_fe_checker u_fe_checker (
  .clk(clk),
  .rst_n(rst_n),
  .tok_valid(tok_o.valid),
  .tok_ready(tok_o.ready),
  .tok_data(tok_o.data),
  .y0_valid(y0_o.valid),
  .y0_ready(y0_o.ready),
  .y0_data(y0_o.data),
  .handshake(handshake),
  .y0_full(y0_full),
  .take_token(take_token),
  .dead(dead),
  .marker(re.marker),
  .no_state(re.no_state),
  .context_alloc(head_context.alloc),
  .context_loaded(head_context.fe_loaded),
  .context_tag({head_context.seq, head_context.prb}),
  .token_tag({re.job.seq, re.prb}),
  .issue_free(issue_free),
  .name_valid(name_valid),
  .loader_naming(u_loader.naming),
  .alloc(alloc),
  .alloc_unnamed(alloc_unnamed),
  .alloc_repair(alloc_repair),
  .refresh(refresh),
  .refresh_alloc(contexts[current_bank].alloc),
  .refresh_unnamed(contexts[current_bank].unnamed),
  .refresh_loaded(contexts[current_bank].fe_loaded),
  .free_valid(chan_free_o.valid),
  .free_by_name(chan_free_o.data.by_name),
  .tight(tight),
  .tight_new(tight_new),
  .chan_oldest(chan_oldest),
  .recompute_valid(recompute_o.valid),
  .recompute_data(recompute_o.data),
  .abandon(u_loader.abandon)
);
