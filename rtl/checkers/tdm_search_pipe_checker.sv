// Search pipeline checker

module tdm_search_pipe_checker #(
  parameter int unsigned LEVELS = tdm_pkg::NUM_LEVELS,
  parameter int unsigned M_MAX = tdm_pkg::MAX_M
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        in_valid,
  input logic                        in_ready,
  input tdm_pkg::tdm_tok_t           in_tok,
  input logic                        out_valid,
  input logic                        out_ready,
  input tdm_pkg::tdm_tok_t           out_tok,
  input logic                        load_valid,
  input logic                        load_bank,
  input logic [3:0]                  load_level,
  input logic                        load_set_valid,
  input logic [LEVELS-1:0][1:0]      bank_free
);

  import tdm_pkg::*;

  localparam int unsigned ID_W = SEQ_W + PRB_W + RE_IDX_W + 5;
  localparam int unsigned HELD_W = 10;

  logic push;
  logic pop;
  logic [HELD_W-1:0] held;
  logic [ID_W-1:0] in_id;
  logic [ID_W-1:0] out_id;
  logic out_work;
  logic [M_W-1:0] m_limit;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign in_id = {in_tok.job.seq, in_tok.prb, in_tok.re_idx, in_tok.flags.first_of_prb,
                  in_tok.flags.last_of_prb, in_tok.flags.last_of_job, in_tok.flags.marker,
                  in_tok.flags.bank};
  assign out_id = {out_tok.job.seq, out_tok.prb, out_tok.re_idx, out_tok.flags.first_of_prb,
                   out_tok.flags.last_of_prb, out_tok.flags.last_of_job, out_tok.flags.marker,
                   out_tok.flags.bank};
  assign out_work = !out_tok.flags.erased && !out_tok.flags.marker && out_tok.job.layers != '0;
  assign m_limit = (out_tok.job.m > M_W'(M_MAX)) ? M_W'(M_MAX) : out_tok.job.m;

  // Tokens inside the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (push && !pop) begin
      held <= held + 1'b1;
    end else if (pop && !push) begin
      held <= held - 1'b1;
    end
  end

  // Handshakes
  tdm_stream_checker #(
    .WIDTH($bits(tdm_tok_t)),
    .CHECK_RESET(1'b0)
  ) u_in_stream (
    .clk(clk),
    .rst_n(rst_n),
    .valid(in_valid),
    .ready(in_ready),
    .data(in_tok)
  );

  tdm_stream_checker #(
    .WIDTH($bits(tdm_tok_t)),
    .CHECK_RESET(1'b1)
  ) u_out_stream (
    .clk(clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data(out_tok)
  );

  // Tokens leave in order
  tdm_order_checker #(
    .WIDTH(ID_W),
    .COUNT_W(HELD_W),
    .REGISTERED_OUT(1'b0)
  ) u_order (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .in_data(in_id),
    .pop(pop),
    .out_data(out_id),
    .count(held)
  );

  a_no_phantom : assert property (@(posedge clk) disable iff (!rst_n)
    pop |-> held != '0 || push)
  else $error("token left with none inside");

  // Final list of a searched token
  a_count : assert property (@(posedge clk) disable iff (!rst_n)
    pop && out_work |-> out_tok.count >= M_W'(1) && out_tok.count <= m_limit)
  else $error("survivor count %0d outside 1 .. M", out_tok.count);

  for (genvar entry = 1; entry < MAX_M; entry++) begin : g_sorted
    a_sorted : assert property (@(posedge clk) disable iff (!rst_n)
      pop && out_work && M_W'(entry) < out_tok.count |->
        out_tok.metric[entry] >= out_tok.metric[entry-1])
    else $error("survivors %0d and %0d out of key order", entry - 1, entry);

    a_tail_zero : assert property (@(posedge clk) disable iff (!rst_n)
      pop && out_work && M_W'(entry) >= out_tok.count |->
        out_tok.metric[entry] == '0 && out_tok.sym[entry] == '0)
    else $error("entry %0d past the count is not zero", entry);
  end

  // The job table holds one job per sequence number, so a number must keep its job while any
  // of its tokens is inside
  logic [JOB_QUEUE_DEPTH-1:0][HELD_W-1:0] seq_inside;
  tdm_job_t [JOB_QUEUE_DEPTH-1:0] seq_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_inside <= '0;
    end else begin
      for (int unsigned seq = 0; seq < JOB_QUEUE_DEPTH; seq++) begin
        seq_inside[seq] <= seq_inside[seq] + HELD_W'(push && in_tok.job.seq == SEQ_W'(seq))
                         - HELD_W'(pop && out_tok.job.seq == SEQ_W'(seq));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      seq_job[in_tok.job.seq] <= in_tok.job;
    end
  end

  a_seq_kept : assert property (@(posedge clk) disable iff (!rst_n)
    push && seq_inside[in_tok.job.seq] != '0 |-> in_tok.job == seq_job[in_tok.job.seq])
  else $error("sequence number %0d given to another job while its tokens are inside",
              in_tok.job.seq);

  // The loader writes only banks that are free
  a_load_free : assert property (@(posedge clk) disable iff (!rst_n)
    (load_valid || load_set_valid) && 32'(load_level) < LEVELS |->
      bank_free[load_level[$clog2(LEVELS)-1:0]][load_bank])
  else $error("load into bank %0d of stage %0d while it is in use", load_bank, load_level);

endmodule

bind tdm_search_pipe tdm_search_pipe_checker #(
  .LEVELS(LEVELS),
  .M_MAX(M_MAX)
) u_search_pipe_checker (
  .clk(clk),
  .rst_n(rst_n),
  .in_valid(tok_i.valid),
  .in_ready(tok_i.ready),
  .in_tok(tok_i.data),
  .out_valid(tok_o.valid),
  .out_ready(tok_o.ready),
  .out_tok(tok_o.data),
  .load_valid(load_valid),
  .load_bank(load_bank),
  .load_level(load_level),
  .load_set_valid(load_set_valid),
  .bank_free(bank_free)
);
