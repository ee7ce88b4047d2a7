// Search stage token order checker

module tdm_search_stage_order_sva #(
  parameter int unsigned LEVELS = tdm_pkg::NUM_LEVELS,
  parameter int unsigned M_MAX = tdm_pkg::MAX_M,
  parameter int unsigned CTX_DEPTH = 16,
  localparam int unsigned ID_W = tdm_pkg::SEQ_W + tdm_pkg::PRB_W + tdm_pkg::RE_IDX_W
) (
  input logic            clk,
  input logic            rst_n,
  input logic            in_valid,
  input logic            in_ready,
  input logic [ID_W-1:0] in_id,
  input logic            out_valid,
  input logic            out_ready,
  input logic [ID_W-1:0] out_id
);

  // Context queue, its head and the output register
  localparam int unsigned HELD_MAX = CTX_DEPTH + 2;

  // Slowest searched token from acceptance to output: centre, batches, enumerator, sort, merge
  // tree, then the slot mark, the result queue, the gather head and the output register. The
  // enumerator issues at most M_MAX batches per RE.
  localparam int unsigned CENTRE_STAGES = $clog2(LEVELS) + 9;
  localparam int unsigned EXPAND_STAGES = 9;
  localparam int unsigned SORT_STAGES = $clog2(tdm_pkg::BATCH) * ($clog2(tdm_pkg::BATCH) + 1) / 2;
  localparam int unsigned MERGE_STAGES = $clog2(M_MAX) * ($clog2(M_MAX) + 1);
  localparam int unsigned PATIENCE = CENTRE_STAGES + M_MAX + EXPAND_STAGES + SORT_STAGES
                                   + MERGE_STAGES + 4;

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
  a_stage_no_phantom : assert property (@(posedge clk) disable iff (!rst_n)
    pop |-> held != '0)
  else $error("token left the stage with none inside");

  a_stage_in_order : assert property (@(posedge clk) disable iff (!rst_n)
    pop && held != '0 |-> out_id == ids[head])
  else $error("token %h left the stage where %h was due", out_id, ids[head]);

  a_stage_held_max : assert property (@(posedge clk) disable iff (!rst_n)
    int'(held) <= int'(HELD_MAX))
  else $error("%0d tokens inside the stage, more than %0d", held, HELD_MAX);

  // Count the cycles without output while a token is inside and the output is ready
  assign waiting = held != '0 && out_ready && !pop;

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting) begin
      waited <= '0;
    end else if (waited != WAIT_W'(PATIENCE)) begin
      waited <= waited + 1'b1;
    end
  end

  a_stage_progress : assert property (@(posedge clk) disable iff (!rst_n)
    int'(waited) < int'(PATIENCE))
  else $error("no token left the stage for %0d cycles with its output ready", PATIENCE);

endmodule

bind tdm_search_stage tdm_search_stage_order_sva #(
  .LEVELS(LEVELS),
  .M_MAX(M_MAX),
  .CTX_DEPTH(CTX_DEPTH)
) u_search_stage_order_sva (
  .clk(clk),
  .rst_n(rst_n),
  .in_valid(in_valid),
  .in_ready(in_ready),
  .in_id({in_tok.seq, in_tok.prb, in_tok.re_idx}),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_id({out_tok.seq, out_tok.prb, out_tok.re_idx})
);
