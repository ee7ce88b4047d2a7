// tdm_ctl checker

module tdm_ctl_checker
  import tdm_pkg::*;
#(
  localparam int unsigned COUNT_W = $clog2(JOB_QUEUE_DEPTH + 1)
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       awvalid,
  input logic                       awready,
  input logic                       wvalid,
  input logic                       wready,
  input logic                       bvalid,
  input logic                       bready,
  input logic [1:0]                 bresp,
  input logic                       arvalid,
  input logic                       arready,
  input logic                       rvalid,
  input logic                       rready,
  input logic [AXIL_DATA_W-1:0]     rdata,
  input logic [1:0]                 rresp,
  input logic                       irq,
  input logic [3:0]                 irq_status,
  input logic [3:0]                 irq_enable,
  input logic                       job_valid,
  input logic                       job_ready,
  input tdm_job_t                   job_data,
  input logic                       abort_write,
  input logic                       abort_pulse,
  input logic                       record_arrived,
  input logic                       record_lost,
  input logic                       push_accept,
  input logic [COUNT_W-1:0]         held_remove,
  input logic [COUNT_W-1:0]         queue_count,
  input logic [COUNT_W-1:0]         run_count,
  input logic [COUNT_W-1:0]         ring_count,
  input logic [COUNT_W:0]           outstanding,
  input logic [JOB_QUEUE_DEPTH-1:0] running,
  input logic [JOB_QUEUE_DEPTH-1:0] ended,
  input logic [JOB_QUEUE_DEPTH-1:0] live,
  input logic [JOB_QUEUE_DEPTH-1:0][TAG_W-1:0] live_tag,
  input logic [SEQ_W-1:0]           push_seq
);

  // Two live jobs share a tag
  function automatic logic repeated_tag(logic [JOB_QUEUE_DEPTH-1:0] mask,
                                        logic [JOB_QUEUE_DEPTH-1:0][TAG_W-1:0] tags);
    logic found;
    found = 1'b0;
    for (int a = 0; a < JOB_QUEUE_DEPTH; a++) begin
      for (int b = a + 1; b < JOB_QUEUE_DEPTH; b++) begin
        if (mask[a] && mask[b] && tags[a] == tags[b]) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // Response channels
  tdm_stream_checker #(
    .WIDTH (2)
  ) u_b (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (bvalid),
    .ready (bready),
    .data  (bresp)
  );

  tdm_stream_checker #(
    .WIDTH (AXIL_DATA_W + 2)
  ) u_r (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (rvalid),
    .ready (rready),
    .data  ({rdata, rresp})
  );

  // Nothing accepted while in reset
  a_ready_low_in_reset : assert property (@(posedge clk)
    !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid && !irq)
  else $error("register port or irq active in reset");

  // One write and one read at a time
  a_one_write : assert property (@(posedge clk) disable iff (!rst_n)
    bvalid |-> !awready && !wready)
  else $error("write taken while a response is pending");

  a_one_read : assert property (@(posedge clk) disable iff (!rst_n)
    rvalid |-> !arready)
  else $error("read taken while a response is pending");

  a_unused_inputs : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({awvalid, wvalid, arvalid}))
  else $error("register port request is unknown");

  // The job offer is held until taken, except when an abort closes the queue
  a_job_held : assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> (job_valid && $stable(job_data)) || abort_write || abort_pulse)
  else $error("job offer withdrawn without an abort");

  a_no_pop_in_abort : assert property (@(posedge clk) disable iff (!rst_n)
    abort_write || abort_pulse |-> !job_valid)
  else $error("job offered while an abort takes effect");

  a_abort_single : assert property (@(posedge clk) disable iff (!rst_n)
    abort_pulse |=> !abort_pulse)
  else $error("abort longer than one cycle");

  // Jobs started by held beats leave the queue alone
  a_remove_alone : assert property (@(posedge clk) disable iff (!rst_n)
    held_remove != '0 |-> !push_accept && !job_valid && held_remove <= queue_count)
  else $error("%0d held starts removed beside a push or a pop, or past the queue", held_remove);

  // Reservation keeps every count within the ring
  a_outstanding : assert property (@(posedge clk) disable iff (!rst_n)
    outstanding <= (COUNT_W + 1)'(RING_DEPTH))
  else $error("%0d jobs outstanding", outstanding);

  a_queue_count : assert property (@(posedge clk) disable iff (!rst_n)
    queue_count <= COUNT_W'(JOB_QUEUE_DEPTH) && run_count <= COUNT_W'(JOB_QUEUE_DEPTH)
    && ring_count <= COUNT_W'(RING_DEPTH))
  else $error("count out of range");

  a_push_room : assert property (@(posedge clk) disable iff (!rst_n)
    push_accept |-> outstanding < (COUNT_W + 1)'(RING_DEPTH))
  else $error("push accepted without a ring slot");

  a_record_kept : assert property (@(posedge clk) disable iff (!rst_n)
    record_arrived |-> !record_lost)
  else $error("completion record lost");

  a_running_count : assert property (@(posedge clk) disable iff (!rst_n)
    $countones(running) == int'(run_count))
  else $error("running mask disagrees with the running count");

  a_ended_running : assert property (@(posedge clk) disable iff (!rst_n)
    (ended & ~running) == '0)
  else $error("ended job that is not running");

  // Sequence numbers and tags stay unique among live jobs
  a_running_live : assert property (@(posedge clk) disable iff (!rst_n)
    (running & ~live) == '0)
  else $error("running job that is not live");

  a_live_count : assert property (@(posedge clk) disable iff (!rst_n)
    $countones(live) == int'(queue_count) + int'(run_count))
  else $error("live jobs disagree with the queued and running counts");

  a_push_seq_free : assert property (@(posedge clk) disable iff (!rst_n)
    push_accept |-> !live[push_seq])
  else $error("push accepted onto a live sequence number");

  a_unique_tags : assert property (@(posedge clk) disable iff (!rst_n)
    !repeated_tag(live, live_tag))
  else $error("two live jobs share a tag");

  // The abort write answers after the ended vector is set
  a_abort_b_late : assert property (@(posedge clk) disable iff (!rst_n)
    abort_pulse |-> !bvalid ##1 bvalid)
  else $error("abort write answered in the wrong cycle");

  // Level interrupt one cycle behind its registers
  a_irq : assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> irq == |($past(irq_status) & $past(irq_enable)))
  else $error("irq disagrees with status and enable");

endmodule

bind tdm_ctl tdm_ctl_checker u_ctl_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .awvalid        (s_axil_awvalid),
  .awready        (s_axil_awready),
  .wvalid         (s_axil_wvalid),
  .wready         (s_axil_wready),
  .bvalid         (s_axil_bvalid),
  .bready         (s_axil_bready),
  .bresp          (s_axil_bresp),
  .arvalid        (s_axil_arvalid),
  .arready        (s_axil_arready),
  .rvalid         (s_axil_rvalid),
  .rready         (s_axil_rready),
  .rdata          (s_axil_rdata),
  .rresp          (s_axil_rresp),
  .irq            (irq),
  .irq_status     (irq_status),
  .irq_enable     (irq_enable),
  .job_valid      (job_valid),
  .job_ready      (job_ready),
  .job_data       (head_job),
  .abort_write    (abort_write),
  .abort_pulse    (abort_pulse),
  .record_arrived (record_arrived),
  .record_lost    (record_lost),
  .push_accept    (push_accept),
  .held_remove    (held_remove),
  .queue_count    (queue_count),
  .run_count      (run_count),
  .ring_count     (ring_count),
  .outstanding    (outstanding),
  .running        (running),
  .ended          (ended),
  .live           (live),
  .live_tag       (live_tag),
  .push_seq       (next_seq)
);
