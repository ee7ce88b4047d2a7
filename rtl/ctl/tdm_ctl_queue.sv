// Job queue and running jobs

module tdm_ctl_queue
  import tdm_pkg::*;
#(
  localparam int unsigned COUNT_W = $clog2(JOB_QUEUE_DEPTH + 1),
  localparam int unsigned INDEX_W = $clog2(JOB_QUEUE_DEPTH)
) (
  input  logic                                    clk,
  input  logic                                    rst_n,

  input  logic                                    push,
  input  tdm_job_t                                push_job,
  input  logic                                    pop,
  input  logic                                    retire,
  input  logic                                    abort,
  input  logic                                    flush,
  input  logic [COUNT_W-1:0]                      remove,

  output tdm_job_t                                head_job,
  output logic [JOB_QUEUE_DEPTH-1:0]              queue_valid,
  output logic [JOB_QUEUE_DEPTH-1:0][TAG_W-1:0]   queue_tag,
  output logic [COUNT_W-1:0]                      queue_count,
  output logic [COUNT_W-1:0]                      run_count,
  output logic [JOB_QUEUE_DEPTH-1:0]              running,
  output logic [JOB_QUEUE_DEPTH-1:0]              ended,
  output logic [JOB_QUEUE_DEPTH-1:0]              live,
  output logic [JOB_QUEUE_DEPTH-1:0][TAG_W-1:0]   live_tag
);

  tdm_job_t queue_job[JOB_QUEUE_DEPTH];
  logic [SEQ_W-1:0] run_seq[JOB_QUEUE_DEPTH];
  logic [INDEX_W-1:0] run_read;
  logic [INDEX_W-1:0] run_write;
  logic [COUNT_W-1:0] push_slot;
  logic [JOB_QUEUE_DEPTH-1:0] start_mask;
  logic [JOB_QUEUE_DEPTH-1:0] retire_mask;
  logic [JOB_QUEUE_DEPTH-1:0] running_next;
  logic [JOB_QUEUE_DEPTH-1:0] flush_mask;
  logic [JOB_QUEUE_DEPTH-1:0] push_mask;
  logic [COUNT_W-1:0] drop_count;
  tdm_job_t shifted_job[JOB_QUEUE_DEPTH];

  // Queue outputs, index 0 is the head
  assign head_job = queue_job[0];
  assign push_slot = queue_count - COUNT_W'(pop);

  always_comb begin
    for (int i = 0; i < JOB_QUEUE_DEPTH; i++) begin
      queue_valid[i] = (COUNT_W'(i) < queue_count);
      queue_tag[i] = queue_job[i].tag;
    end
  end

  // Entries after the removal of the first jobs
  always_comb begin
    for (int i = 0; i < JOB_QUEUE_DEPTH; i++) begin
      shifted_job[i] = queue_job[i];
      for (int k = 1; i + k < JOB_QUEUE_DEPTH; k++) begin
        if (remove == COUNT_W'(k)) begin
          shifted_job[i] = queue_job[i+k];
        end
      end
    end
  end

  // Shift on pop or removal, write behind the last valid entry. A removal never meets a push or
  // a pop, because it comes only in the cycle after an abort write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < JOB_QUEUE_DEPTH; i++) begin
        queue_job[i] <= '0;
      end
    end else begin
      for (int i = 0; i < JOB_QUEUE_DEPTH; i++) begin
        if (push && COUNT_W'(i) == push_slot) begin
          queue_job[i] <= push_job;
        end else if (pop && i < JOB_QUEUE_DEPTH - 1) begin
          queue_job[i] <= queue_job[i+1];
        end else if (remove != '0) begin
          queue_job[i] <= shifted_job[i];
        end
      end
    end
  end

  // Queue count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else if (flush) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count + COUNT_W'(push) - COUNT_W'(pop) - remove;
    end
  end

  // Started jobs retire in start order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_read <= '0;
      run_write <= '0;
      run_count <= '0;
      for (int i = 0; i < JOB_QUEUE_DEPTH; i++) begin
        run_seq[i] <= '0;
      end
    end else begin
      if (pop) begin
        run_seq[run_write] <= head_job.seq;
        run_write <= run_write + 1'b1;
      end
      if (retire) begin
        run_read <= run_read + 1'b1;
      end
      run_count <= run_count + COUNT_W'(pop) - COUNT_W'(retire);
    end
  end

  // Running and ended masks by sequence number
  always_comb begin
    start_mask = '0;
    retire_mask = '0;
    if (pop) begin
      start_mask[head_job.seq] = 1'b1;
    end
    if (retire) begin
      retire_mask[run_seq[run_read]] = 1'b1;
    end
    running_next = (running | start_mask) & ~retire_mask;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
      ended <= '0;
    end else begin
      running <= running_next;
      ended <= (ended & ~retire_mask) | (abort ? running_next : '0);
    end
  end

  // Jobs whose record is not written yet, by sequence number, with their tags
  always_comb begin
    push_mask = '0;
    if (push) begin
      push_mask[push_job.seq] = 1'b1;
    end
    drop_count = flush ? queue_count : remove;
    flush_mask = '0;
    for (int i = 0; i < JOB_QUEUE_DEPTH; i++) begin
      if (COUNT_W'(i) < drop_count) begin
        flush_mask[queue_job[i].seq] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      live <= (live & ~retire_mask & ~flush_mask) | push_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_tag <= '0;
    end else if (push) begin
      live_tag[push_job.seq] <= push_job.tag;
    end
  end

endmodule
