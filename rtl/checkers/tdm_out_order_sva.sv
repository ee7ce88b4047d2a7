// Output beat and record order checker

module tdm_out_order_sva
  import tdm_pkg::*;
#(
  parameter int unsigned RE_HOLD = 4,
  parameter int unsigned JOB_HOLD = 5
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       in_valid,
  input logic                       in_ready,
  input logic [LAYER_W-1:0]         in_layers,
  input tdm_mod_e [MAX_LAYERS-1:0]  in_mods,
  input logic [PRB_W-1:0]           in_prb,
  input logic [TAG_W-1:0]           in_tag,
  input logic                       in_marker,
  input logic                       in_first_of_job,
  input logic                       in_last_of_job,
  input logic                       in_last_of_prb,
  input logic                       tvalid,
  input logic                       tready,
  input logic [AXIS_OUT_USER_W-1:0] tuser,
  input logic                       tlast,
  input logic                       record_valid,
  input logic                       record_ready,
  input logic [TAG_W-1:0]           record_tag
);

  localparam int unsigned BEAT_BYTES = AXIS_OUT_DATA_W / 8;
  localparam int unsigned PTR_W = 3;
  localparam int unsigned ENTRIES = 1 << PTR_W;
  localparam int unsigned U_FIRST_BEAT = 0;
  localparam int unsigned U_FIRST_JOB = 10;
  localparam int unsigned U_LAST_JOB = 11;
  localparam int unsigned U_PRB = 13;
  localparam int unsigned U_TAG = U_PRB + PRB_W;

  typedef struct packed {
    logic [2:0] beats;
    logic [PRB_W-1:0] prb;
    logic [TAG_W-1:0] tag;
    logic first_of_job;
    logic last_of_job;
    logic last_of_prb;
  } re_t;

  // Beats of an RE from its layers and modulations, one LLR byte per bit
  function automatic logic [2:0] beat_count(logic [LAYER_W-1:0] layers, tdm_mod_e [MAX_LAYERS-1:0] mods);
    logic [6:0] bytes;
    bytes = '0;
    for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
      if (LAYER_W'(layer) < layers) begin
        bytes = bytes + 7'({3'(mods[layer]) + 3'd1, 1'b0});
      end
    end
    return 3'((bytes + 7'(BEAT_BYTES - 1)) >> 4);
  endfunction

  logic push;
  logic beat_take;
  logic record_take;
  re_t entering;
  re_t due;
  re_t res[ENTRIES];
  logic [PTR_W-1:0] re_head;
  logic [PTR_W-1:0] re_tail;
  logic [PTR_W:0] re_held;
  logic [TAG_W-1:0] tags[ENTRIES];
  logic [PTR_W-1:0] job_head;
  logic [PTR_W-1:0] job_tail;
  logic [PTR_W:0] jobs_held;
  logic [2:0] beat;
  logic re_done;

  assign push = in_valid && in_ready;
  assign beat_take = tvalid && tready;
  assign record_take = record_valid && record_ready;

  always_comb begin
    entering.beats = beat_count(in_layers, in_mods);
    entering.prb = in_prb;
    entering.tag = in_tag;
    entering.first_of_job = in_first_of_job;
    entering.last_of_job = in_last_of_job;
    entering.last_of_prb = in_last_of_prb;
  end

  assign due = res[re_head];
  assign re_done = beat_take && re_held != '0 && (beat == due.beats - 1'b1);

  // Queues of the REs and the job ends inside, oldest at the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_head <= '0;
      re_tail <= '0;
      re_held <= '0;
      job_head <= '0;
      job_tail <= '0;
      jobs_held <= '0;
      beat <= '0;
    end else begin
      if (push && !in_marker) begin
        res[re_tail] <= entering;
        re_tail <= re_tail + 1'b1;
      end
      if (push && in_last_of_job) begin
        tags[job_tail] <= in_tag;
        job_tail <= job_tail + 1'b1;
      end
      if (re_done) begin
        re_head <= re_head + 1'b1;
        beat <= '0;
      end else if (beat_take) begin
        beat <= beat + 1'b1;
      end
      if (record_take && jobs_held != '0) begin
        job_head <= job_head + 1'b1;
      end
      re_held <= re_held + (PTR_W + 1)'(push && !in_marker) - (PTR_W + 1)'(re_done);
      jobs_held <= jobs_held + (PTR_W + 1)'(push && in_last_of_job)
                 - (PTR_W + 1)'(record_take && jobs_held != '0);
    end
  end

  // Every beat belongs to the oldest RE, which has exactly its beat count
  a_beat_owner : assert property (@(posedge clk) disable iff (!rst_n)
    beat_take |-> re_held != '0)
  else $error("beat with no RE inside");

  a_beat_prb : assert property (@(posedge clk) disable iff (!rst_n)
    beat_take && re_held != '0 |-> tuser[U_PRB+:PRB_W] == due.prb && tuser[U_TAG+:TAG_W] == due.tag)
  else $error("beat of PRB %0d where PRB %0d was due", tuser[U_PRB+:PRB_W], due.prb);

  a_beat_count : assert property (@(posedge clk) disable iff (!rst_n)
    beat_take && re_held != '0 |-> beat < due.beats)
  else $error("RE has more than %0d beats", due.beats);

  a_first_once : assert property (@(posedge clk) disable iff (!rst_n)
    beat_take |-> tuser[U_FIRST_BEAT] == (beat == '0))
  else $error("first-beat flag on beat %0d", beat);

  a_job_flags : assert property (@(posedge clk) disable iff (!rst_n)
    beat_take && re_held != '0 |->
      tuser[U_FIRST_JOB] == (beat == '0 && due.first_of_job)
      && tuser[U_LAST_JOB] == (beat == due.beats - 1'b1 && due.last_of_job)
      && tlast == (beat == due.beats - 1'b1 && due.last_of_prb))
  else $error("job or PRB flag out of place on beat %0d", beat);

  a_re_held : assert property (@(posedge clk) disable iff (!rst_n)
    int'(re_held) <= int'(RE_HOLD))
  else $error("%0d REs inside, more than %0d", re_held, RE_HOLD);

  // One record per job end, in order
  a_record_owner : assert property (@(posedge clk) disable iff (!rst_n)
    record_take |-> jobs_held != '0)
  else $error("record with no job end inside");

  a_record_tag : assert property (@(posedge clk) disable iff (!rst_n)
    record_take && jobs_held != '0 |-> record_tag == tags[job_head])
  else $error("record of tag %0d where tag %0d was due", record_tag, tags[job_head]);

  a_jobs_held : assert property (@(posedge clk) disable iff (!rst_n)
    int'(jobs_held) <= int'(JOB_HOLD))
  else $error("%0d job ends inside, more than %0d", jobs_held, JOB_HOLD);

endmodule

bind tdm_out tdm_out_order_sva u_out_order_sva (
  .clk(clk),
  .rst_n(rst_n),
  .in_valid(llr_i.valid),
  .in_ready(llr_i.ready),
  .in_layers(llr_i.data.job.layers),
  .in_mods(llr_i.data.job.mods),
  .in_prb(llr_i.data.prb),
  .in_tag(llr_i.data.job.tag),
  .in_marker(llr_i.data.flags.marker),
  .in_first_of_job(llr_i.data.flags.first_of_job),
  .in_last_of_job(llr_i.data.flags.last_of_job),
  .in_last_of_prb(llr_i.data.flags.last_of_prb),
  .tvalid(m_axis_llr_tvalid),
  .tready(m_axis_llr_tready),
  .tuser(m_axis_llr_tuser),
  .tlast(m_axis_llr_tlast),
  .record_valid(record_o.valid),
  .record_ready(record_o.ready),
  .record_tag(record_o.data.tag)
);
