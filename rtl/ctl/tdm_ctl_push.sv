// Descriptor staging and push checks

module tdm_ctl_push
  import tdm_pkg::*;
  import tdm_ctl_pkg::*;
#(
  localparam int unsigned COUNT_W = $clog2(JOB_QUEUE_DEPTH + 1)
) (
  input  logic                                  clk,
  input  logic                                  rst_n,

  input  logic                                  write_en,
  input  logic [WORD_W-1:0]                     write_word,
  input  logic [AXIL_DATA_W-1:0]                write_data,

  input  logic [COUNT_W-1:0]                    queue_count,
  input  logic [COUNT_W-1:0]                    run_count,
  input  logic [COUNT_W-1:0]                    ring_count,
  input  logic [JOB_QUEUE_DEPTH-1:0]            live,
  input  logic [JOB_QUEUE_DEPTH-1:0][TAG_W-1:0] live_tag,

  output logic [3:0][AXIL_DATA_W-1:0]           desc,
  output tdm_job_t                              push_job,
  output logic                                  push_write,
  output tdm_reject_e                           push_reason,
  output logic                                  push_accept,
  output logic [SEQ_W-1:0]                      next_seq,
  output logic [AXIL_DATA_W-1:0]                push_result,
  output logic [COUNT_W:0]                      outstanding
);

  logic [PRB_W:0] prb_end;
  logic [JOB_QUEUE_DEPTH-1:0] tag_match;

  // Descriptor staging
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc <= '0;
    end else begin
      for (int w = 0; w < 4; w++) begin
        if (write_to(write_en, write_word, A_DESC0 + WORD_W'(w))) begin
          desc[w] <= write_data;
        end
      end
    end
  end

  // Descriptor fields
  always_comb begin
    push_job = '0;
    push_job.seq = next_seq;
    push_job.tag = desc[0][7:0];
    push_job.layers = desc[0][11:8];
    push_job.m = desc[0][15:12];
    push_job.delta = desc[0][22:16];
    push_job.adaptive_en = desc[0][24];
    push_job.lll_en = desc[0][25];
    push_job.first_prb = desc[1][8:0];
    push_job.prb_count = desc[1][24:16];
    push_job.mods = desc[2][15:0];
    push_job.c = desc[2][23:16];
    push_job.swap_cap = desc[2][31:24];
    push_job.llr_scale = desc[3][7:0];
  end

  // Push checks, lowest code first
  assign outstanding = (COUNT_W + 1)'(queue_count) + (COUNT_W + 1)'(run_count)
                     + (COUNT_W + 1)'(ring_count);
  assign prb_end = (PRB_W + 1)'(push_job.first_prb) + (PRB_W + 1)'(push_job.prb_count);

  // Tags of queued and running jobs
  always_comb begin
    for (int s = 0; s < JOB_QUEUE_DEPTH; s++) begin
      tag_match[s] = live[s] && (live_tag[s] == push_job.tag);
    end
  end

  always_comb begin
    if (queue_count >= COUNT_W'(JOB_QUEUE_DEPTH)) begin
      push_reason = REJ_QUEUE_FULL;
    end else if (outstanding >= (COUNT_W + 1)'(RING_DEPTH)) begin
      push_reason = REJ_RING_FULL;
    end else if (push_job.first_prb >= PRB_W'(NUM_PRB)) begin
      push_reason = REJ_FIRST_PRB;
    end else if (push_job.prb_count == '0 || push_job.prb_count > PRB_W'(PRB_COUNT_MAX)) begin
      push_reason = REJ_PRB_COUNT;
    end else if (prb_end > (PRB_W + 1)'(NUM_PRB)) begin
      push_reason = REJ_PRB_RANGE;
    end else if (push_job.layers == '0 || push_job.layers > LAYER_W'(MAX_LAYERS)) begin
      push_reason = REJ_LAYERS;
    end else if (push_job.delta < DELTA_W'(DELTA_MIN) || push_job.delta > DELTA_W'(DELTA_MAX)) begin
      push_reason = REJ_DELTA;
    end else if (push_job.m == '0 || push_job.m > M_W'(MAX_M)) begin
      push_reason = REJ_M;
    end else if ((desc[0] & DESC0_RESERVED) != '0 || (desc[1] & DESC1_RESERVED) != '0
                 || (desc[3] & DESC3_RESERVED) != '0) begin
      push_reason = REJ_RESERVED;
    end else if (live[next_seq]) begin
      push_reason = REJ_SEQ_BUSY;
    end else if (tag_match != '0) begin
      push_reason = REJ_DUP_TAG;
    end else begin
      push_reason = REJ_NONE;
    end
  end

  assign push_write = write_to(write_en, write_word, A_PUSH);
  assign push_accept = push_write && (push_reason == REJ_NONE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= '0;
      push_result <= '0;
    end else if (push_write) begin
      if (push_accept) begin
        next_seq <= next_seq + 1'b1;
      end
      push_result[3:0] <= push_reason;
      push_result[7:4] <= push_accept ? next_seq : '0;
      push_result[15:8] <= push_job.tag;
      push_result[23:16] <= push_result[23:16] + 1'b1;
    end
  end

endmodule
