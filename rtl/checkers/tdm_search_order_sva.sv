// Search pipeline token order checker

module tdm_search_order_sva #(
  parameter int unsigned LEVELS = tdm_pkg::NUM_LEVELS,
  parameter int unsigned STAGE_HOLD = 20,
  parameter int unsigned STAGE_PATIENCE = 64,
  localparam int unsigned ID_W = tdm_pkg::SEQ_W + tdm_pkg::PRB_W + tdm_pkg::RE_IDX_W
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   in_valid,
  input logic                   in_ready,
  input logic [ID_W-1:0]        in_id,
  input logic                   out_valid,
  input logic                   out_ready,
  input logic [ID_W-1:0]        out_id,
  input logic [LEVELS-1:0][1:0] bank_free
);

  localparam int unsigned HELD_MAX = LEVELS * STAGE_HOLD;
  localparam int unsigned PATIENCE = LEVELS * STAGE_PATIENCE;
  localparam int unsigned PTR_W = $clog2(HELD_MAX + 1);
  localparam int unsigned ENTRIES = 1 << PTR_W;
  localparam int unsigned WAIT_W = $clog2(PATIENCE + 1);

  logic push;
  logic pop;
  logic [ID_W-1:0] ids[ENTRIES];
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic [PTR_W:0] held;
  logic [WAIT_W-1:0] waited;
  logic waiting;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Queue of the tokens inside, oldest at the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      held <= '0;
    end else begin
      if (push) begin
        ids[tail] <= in_id;
        tail <= tail + 1'b1;
      end
      if (pop && held != '0) begin
        head <= head + 1'b1;
      end
      held <= held + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop && held != '0);
    end
  end

  // Every token leaves once, in order
  a_no_phantom : assert property (@(posedge clk) disable iff (!rst_n)
    pop |-> held != '0)
  else $error("token left with none inside");

  a_in_order : assert property (@(posedge clk) disable iff (!rst_n)
    pop && held != '0 |-> out_id == ids[head])
  else $error("token %h left where %h was due", out_id, ids[head]);

  a_held_max : assert property (@(posedge clk) disable iff (!rst_n)
    int'(held) <= int'(HELD_MAX))
  else $error("%0d tokens inside, more than %0d", held, HELD_MAX);

  // Cycles without output while the oldest token can move. With no bank free anywhere, the bank
  // of the oldest token is loaded, because any older user of that bank would be older still. An
  // abort frees every bank, so it also stops the count.
  assign waiting = held != '0 && out_ready && !pop && bank_free == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting) begin
      waited <= '0;
    end else if (waited != WAIT_W'(PATIENCE)) begin
      waited <= waited + 1'b1;
    end
  end

  a_progress : assert property (@(posedge clk) disable iff (!rst_n)
    int'(waited) < int'(PATIENCE))
  else $error("no token left for %0d cycles with the output ready", PATIENCE);

endmodule

bind tdm_search_pipe tdm_search_order_sva #(
  .LEVELS(LEVELS)
) u_search_order_sva (
  .clk(clk),
  .rst_n(rst_n),
  .in_valid(tok_i.valid),
  .in_ready(tok_i.ready),
  .in_id({tok_i.data.job.seq, tok_i.data.prb, tok_i.data.re_idx}),
  .out_valid(tok_o.valid),
  .out_ready(tok_o.ready),
  .out_id({tok_o.data.job.seq, tok_o.data.prb, tok_o.data.re_idx}),
  .bank_free(bank_free)
);
