// Bank tag check of the stages and the LLR unit

module tdm_bank_tag_tb;
  import tdm_pkg::*;

  parameter int unsigned MISMATCH = 0;

  localparam int unsigned LEVELS = 2;
  localparam logic [SEQ_W-1:0] SEQ = 4'd3;
  localparam logic [PRB_W-1:0] PRB = 9'd17;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic load_set_valid = 1'b0;
  logic [3:0] load_level = '0;
  logic [LEVELS-1:0][1:0] bank_free;
  logic watchdog_hit;
  logic [TAG_W-1:0] watchdog_tag;
  logic [PRB_W-1:0] watchdog_prb;
  tdm_tok_t token;
  tdm_y0_t y0_word;
  int unsigned cycles = 0;

  tdm_stream_if #(.T(tdm_tok_t)) tok_in ();
  tdm_stream_if #(.T(tdm_tok_t)) tok_out ();
  tdm_stream_if #(.T(tdm_y0_t)) y0_in ();
  tdm_stream_if #(.T(tdm_llr_t)) llr_out ();
  tdm_bank_load_if llr_load ();
  tdm_ctl_if ctl ();

  always #1 clk = !clk;

  tdm_search_pipe #(
    .LEVELS(LEVELS),
    .M_MAX (2)
  ) u_pipe (
    .clk           (clk),
    .rst_n         (rst_n),
    .tok_i         (tok_in),
    .tok_o         (tok_out),
    .load_valid    (1'b0),
    .load_bank     (1'b0),
    .load_level    (load_level),
    .load_addr     ('0),
    .load_data     ('0),
    .load_set_valid(load_set_valid),
    .load_set_erase(1'b1),
    .load_tag      ({SEQ, PRB}),
    .bank_free     (bank_free),
    .abort         (1'b0),
    .ended         ('0),
    .watchdog_limit(4'd8),
    .watchdog_hit  (watchdog_hit),
    .watchdog_tag  (watchdog_tag),
    .watchdog_prb  (watchdog_prb)
  );

  // The LLR unit takes the list and a y0 word
  assign y0_word = '0;
  assign y0_in.valid = tok_out.valid;
  assign y0_in.data = y0_word;
  assign llr_load.wr_valid = 1'b0;
  assign llr_load.wr_bank = 1'b0;
  assign llr_load.wr_addr = '0;
  assign llr_load.wr_data = '0;
  assign llr_load.set_erase = 1'b1;
  assign llr_load.set_recomputed = 1'b0;
  assign llr_load.set_tag = {SEQ, PRB};
  assign llr_out.ready = 1'b1;
  assign ctl.cfg = '0;
  assign ctl.abort = 1'b0;
  assign ctl.inject = '0;
  assign ctl.ended = '0;
  assign ctl.queue_valid = '0;
  assign ctl.queue_tag = '0;

  tdm_llr u_llr (
    .clk   (clk),
    .rst_n (rst_n),
    .list_i(tok_out),
    .y0_i  (y0_in),
    .load  (llr_load),
    .llr_o (llr_out),
    .ctl   (ctl)
  );

  // One erased-bank token of the tagged PRB, or of the next PRB
  always_comb begin
    token = '0;
    token.job.seq = SEQ;
    token.job.layers = 4'd1;
    token.job.m = 4'd1;
    token.prb = (MISMATCH != 0) ? PRB + 1'b1 : PRB;
    token.flags.first_of_prb = 1'b1;
    token.flags.last_of_prb = 1'b1;
    token.count = 4'd1;
  end

  assign tok_in.data = token;

  initial begin
    tok_in.valid = 1'b0;
    llr_load.set_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Load bank 0 of every consumer
    for (int level = LEVELS - 1; level >= 0; level--) begin
      @(negedge clk);
      load_level = 4'(level);
      load_set_valid = 1'b1;
      @(negedge clk);
      load_set_valid = 1'b0;
    end
    llr_load.set_valid = 1'b1;
    @(negedge clk);
    llr_load.set_valid = 1'b0;
    $display("banks loaded for seq %0d PRB %0d, token for PRB %0d", SEQ, PRB, token.prb);

    // Send the token and wait for its LLR word
    tok_in.valid = 1'b1;
    while (!tok_in.ready) begin
      @(negedge clk);
    end
    @(negedge clk);
    tok_in.valid = 1'b0;
    while (!(llr_out.valid && llr_out.ready) && cycles < 200) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= 200) begin
      $error("token never reached the LLR output");
    end
    $display("token left the LLR unit after %0d cycles", cycles);
    $finish;
  end

endmodule
