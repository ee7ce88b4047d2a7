// LLR unit checker

module tdm_llr_checker
  import tdm_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,
  input logic                        take_re,
  input logic                        needs_bank,
  input logic                        token_bank,
  input logic [SEQ_W+PRB_W-1:0]      token_tag,
  input logic [1:0][SEQ_W+PRB_W-1:0] bank_tag,
  input logic                        issue_free,
  input logic [1:0]                  bank_valid,
  input logic [1:0]                  closing,
  input logic                        wr_valid,
  input logic                        wr_bank,
  input logic                        set_valid,
  input logic                        release_valid,
  input logic                        release_bank,
  input logic                        out_valid,
  input logic                        out_ready,
  input logic [$bits(tdm_llr_t)-1:0] out_data
);

  localparam int unsigned RING = 16;
  localparam int unsigned COUNT_W = $clog2(RING) + 2;

  tdm_llr_t result;
  logic unused_fields;
  logic [COUNT_W-1:0] occupancy;
  logic prb_open;
  logic [SEQ_W-1:0] last_seq;
  logic [PRB_W-1:0] last_prb;
  tdm_prb_flags_t last_prb_flags;

  assign result = tdm_llr_t'(out_data);
  assign unused_fields = ^{result.job, result.prb, result.re_idx, result.prb_flags, result.flags};

  // Output handshake
  tdm_stream_checker #(
    .WIDTH($bits(tdm_llr_t)),
    .CHECK_RESET(1'b1)
  ) u_out_stream (
    .clk(clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data(out_data)
  );

  // Bank rules
  a_bank_valid_on_use : assert property (@(posedge clk) disable iff (!rst_n)
    take_re && needs_bank |-> bank_valid[token_bank] && !closing[token_bank])
  else $error("token took bank %0d before it was loaded", token_bank);

  a_bank_tag : assert property (@(posedge clk) disable iff (!rst_n)
    take_re && needs_bank |-> bank_tag[token_bank] == token_tag)
  else $error("token of seq %0d PRB %0d used bank %0d loaded for seq %0d PRB %0d",
              token_tag[PRB_W+:SEQ_W], token_tag[PRB_W-1:0], token_bank,
              bank_tag[token_bank][PRB_W+:SEQ_W], bank_tag[token_bank][PRB_W-1:0]);

  a_write_free_bank : assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> !bank_valid[wr_bank])
  else $error("word written into bank %0d while it is valid", wr_bank);

  a_set_free_bank : assert property (@(posedge clk) disable iff (!rst_n)
    set_valid |-> !bank_valid[wr_bank])
  else $error("bank %0d set valid twice", wr_bank);

  a_release_valid_bank : assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> bank_valid[release_bank])
  else $error("bank %0d released while not valid", release_bank);

  a_one_issue : assert property (@(posedge clk) disable iff (!rst_n)
    take_re |-> issue_free)
  else $error("RE taken while the issue stage is busy");

  // Count the REs inside, so that the tag ring is never overwritten under a live RE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + COUNT_W'(take_re) - COUNT_W'(out_valid && out_ready);
    end
  end

  a_ring_depth : assert property (@(posedge clk) disable iff (!rst_n)
    take_re |-> occupancy < COUNT_W'(RING))
  else $error("RE taken with %0d REs inside, more than the tag ring holds", occupancy);

  // Erased words carry no LLR and no clip count
  a_erased_zero : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && result.flags.erased |-> result.llr == '0 && result.clip_count == '0)
  else $error("erased RE with LLR bytes or clips");

  a_clipped_flag : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> result.clipped == (result.clip_count != '0))
  else $error("clipped flag disagrees with the clip count");

  // Track the PRB of the last word out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prb_open <= 1'b0;
    end else if (out_valid && out_ready) begin
      prb_open <= !(result.flags.marker || result.flags.last_of_prb || result.flags.last_of_job);
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid && out_ready) begin
      last_seq <= result.job.seq;
      last_prb <= result.prb;
      last_prb_flags <= result.prb_flags;
    end
  end

  // Every RE of a PRB leaves with the same PRB flags, across an abort as well
  a_prb_flags_same : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && prb_open && !result.flags.marker && result.job.seq == last_seq
    && result.prb == last_prb |-> result.prb_flags == last_prb_flags)
  else $error("RE %0d of seq %0d PRB %0d has PRB flags %b after %b", $sampled(result.re_idx),
              $sampled(result.job.seq), $sampled(result.prb), $sampled(result.prb_flags),
              $sampled(last_prb_flags));

endmodule

bind tdm_llr tdm_llr_checker u_llr_checker (
  .clk(clk),
  .rst_n(rst_n),
  .take_re(take_re),
  .needs_bank(needs_bank),
  .token_bank(token.flags.bank),
  .token_tag({token.job.seq, token.prb}),
  .bank_tag(bank_tag),
  .issue_free(issue_free),
  .bank_valid(bank_valid),
  .closing(closing),
  .wr_valid(load.wr_valid),
  .wr_bank(load.wr_bank),
  .set_valid(load.set_valid),
  .release_valid(release_valid),
  .release_bank(out_entry.bank),
  .out_valid(llr_o.valid),
  .out_ready(llr_o.ready),
  .out_data(llr_o.data)
);
