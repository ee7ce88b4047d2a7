// Search stage checker

module tdm_search_stage_checker
  import tdm_pkg::*;
(
  input logic                         clk,
  input logic                         rst_n,
  input logic                         start,
  input logic                         work,
  input logic                         needs_bank,
  input logic [1:0]                   bank_valid,
  input logic                         bank,
  input logic [1:0][SEQ_W+PRB_W-1:0]  bank_tag,
  input logic [SEQ_W+PRB_W-1:0]       token_tag,
  input logic                         list_valid,
  input logic                         list_last,
  input logic                         result_in_ready,
  input logic [3:0]                   result_count,
  input logic [3:0]                   gather_count,
  input logic                         gather_work,
  input logic                         release_valid,
  input logic                         release_bank,
  input logic [1:0][5:0]              last_inside
);

  // Work and held tokens use a loaded bank
  a_bank_valid : assert property (@(posedge clk) disable iff (!rst_n)
    start && needs_bank |-> bank_valid[bank])
  else $error("token started on bank %0d, which is not loaded", bank);

  a_bank_tag : assert property (@(posedge clk) disable iff (!rst_n)
    start && needs_bank |-> bank_tag[bank] == token_tag)
  else $error("token of seq %0d PRB %0d used bank %0d loaded for seq %0d PRB %0d",
              token_tag[PRB_W+:SEQ_W], token_tag[PRB_W-1:0], bank,
              bank_tag[bank][PRB_W+:SEQ_W], bank_tag[bank][PRB_W-1:0]);

  a_work_needs_bank : assert property (@(posedge clk) disable iff (!rst_n)
    start && work |-> needs_bank)
  else $error("erased or marker token started work");

  // One final list per RE, and room for it
  a_list_last : assert property (@(posedge clk) disable iff (!rst_n)
    list_valid |-> list_last)
  else $error("selection network left more than one list for an RE");

  a_result_room : assert property (@(posedge clk) disable iff (!rst_n)
    list_valid |-> result_in_ready)
  else $error("final list lost, result queue full");

  a_result_behind_gather : assert property (@(posedge clk) disable iff (!rst_n)
    result_count <= gather_count)
  else $error("more final lists than started REs");

  a_gather_pairs : assert property (@(posedge clk) disable iff (!rst_n)
    gather_work |-> result_count != '0 && gather_count != '0)
  else $error("gather without a final list");

  // Every release matches a last token counted in at its start
  a_release_counted : assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> last_inside[release_bank] != '0)
  else $error("bank %0d released with no last token inside", release_bank);

endmodule

bind tdm_search_stage tdm_search_stage_checker u_search_stage_checker (
  .clk(clk),
  .rst_n(rst_n),
  .start(start),
  .work(work),
  .needs_bank(needs_bank),
  .bank_valid(bank_valid),
  .bank(in_tok.flags.bank),
  .bank_tag(bank_tag),
  .token_tag({in_tok.seq, in_tok.prb}),
  .list_valid(list_valid),
  .list_last(list_last),
  .result_in_ready(result_in_ready),
  .result_count(result_count),
  .gather_count(gather_count),
  .gather_work(gather_work),
  .release_valid(out_last_leaves),
  .release_bank(out_tok.flags.bank),
  .last_inside(last_inside)
);
