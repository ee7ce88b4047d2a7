// Ingest buffer checkers

module tdm_ingest_buffers_checker
  import tdm_pkg::*;
  import tdm_ingest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              chan_req,
    input logic                              chan_gnt,
    input logic                              chan_bank,
    input logic                              ch_write_valid,
    input logic                              ch_write_bank,
    input logic                              ch_write_hold,
    input logic                              allocate,
    input logic             [CHBUF_PRBS-1:0] allocated,
    input logic             [CHBUF_PRBS-1:0] zombie,
    input logic             [CH_ENTRY_W-1:0] pick_entry,
    input logic                              free_valid,
    input logic                              free_by_name,
    input logic             [CHBUF_PRBS-1:0] free_mask,
    input logic                              abort,
    input tdm_chan_oldest_t                  oldest,
    input logic             [     SEQ_W-1:0] entry_seq     [CHBUF_PRBS],
    input logic             [     PRB_W-1:0] entry_prb     [CHBUF_PRBS],
    input logic                              record_take,
    input logic             [CH_ENTRY_W-1:0] record_entry,
    input logic                              record_erased_flag,

    input logic [          REBUF_COUNT_W-1:0] count,
    input logic                               write_take,
    input logic                               re_write_valid,
    input logic                               issue_read,
    input logic                               read_ptr_step,
    input logic                               q_push,
    input logic [$clog2(RELEASE_DEPTH+1)-1:0] q_count,

    input logic                                  jobs_head_valid,
    input tdm_job_t                              jobs_head,
    input tdm_job_t                              jobs_entry,
    input logic     [$clog2(STARTED_JOBS)-1:0]   jobs_read_ptr,
    input logic     [$clog2(STARTED_JOBS+1)-1:0] jobs_count,
    input logic     [STARTED_JOBS-1:0]           jobs_live,
    input logic     [STARTED_JOBS-1:0]           jobs_behind
);

  localparam int unsigned READ_WAIT_MAX = CH_BEATS;

  logic [5:0] read_wait;
  logic [STARTED_JOBS-1:0] jobs_live_expected;
  logic [STARTED_JOBS-1:0] jobs_behind_expected;

  // Allocation order kept apart from the design
  logic [31:0] taken;
  logic [31:0] taken_at[CHBUF_PRBS];
  logic [CHBUF_PRBS-1:0] live;
  logic [CHBUF_PRBS-1:0] live_q;
  logic [SEQ_W-1:0] seq_q[CHBUF_PRBS];
  logic [PRB_W-1:0] prb_q[CHBUF_PRBS];
  logic older_live;
  logic [CHBUF_PRBS-1:0] recorded;
  logic [CHBUF_PRBS-1:0] recorded_q;
  logic [CHBUF_PRBS-1:0] record_erased;
  logic [CHBUF_PRBS-1:0] record_erased_q;

  // Count the cycles a read request waits
  always_ff @(posedge clk) begin
    if (!rst_n || !chan_req || chan_gnt) begin
      read_wait <= '0;
    end else begin
      read_wait <= read_wait + 6'd1;
    end
  end

  a_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n) read_wait <= 6'(READ_WAIT_MAX))
  else $error("read request waited %0d cycles", read_wait);

  a_hold_frees_bank :
  assert property (@(posedge clk) disable iff (!rst_n) ch_write_hold |=> !ch_write_valid)
  else $error("stream write in the cycle held for a waiting read");

  // Channel buffer: a stream write owns its bank for the cycle
  a_bank_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_gnt |-> !(ch_write_valid && ch_write_bank == chan_bank))
  else $error("read granted on a bank under a stream write");

  a_allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> !allocated[pick_entry])
  else $error("channel entry allocated twice");

  a_zombie_held :
  assert property (@(posedge clk) disable iff (!rst_n) (zombie & ~allocated) == '0)
  else $error("entry of an ended job marked free");

  // A release by name finds exactly one live entry
  a_free_by_name :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid && free_by_name |-> $onehot(free_mask))
  else $error("release by name matched entries %b", free_mask);

  // Stamp every allocation with its count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else if (allocate) begin
      taken <= taken + 32'd1;
    end
    if (allocate) begin
      taken_at[pick_entry] <= taken;
    end
  end

  // Register the live entries and their names, as chan_oldest shows them a cycle later
  assign live = allocated & ~zombie;

  always_ff @(posedge clk) begin
    live_q <= live;
    seq_q  <= entry_seq;
    prb_q  <= entry_prb;
  end

  // Find a live entry taken before the one named
  always_comb begin
    older_live = 1'b0;
    for (int unsigned entry = 0; entry < CHBUF_PRBS; entry++) begin
      if (live_q[entry] && taken_at[entry] < taken_at[oldest.entry]) begin
        older_live = 1'b1;
      end
    end
  end

  // Keep the erased flag of the record that names each entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recorded <= '0;
    end else begin
      if (allocate) begin
        recorded[pick_entry] <= 1'b0;
      end
      if (record_take) begin
        recorded[record_entry] <= 1'b1;
      end
    end
    if (record_take) begin
      record_erased[record_entry] <= record_erased_flag;
    end
    recorded_q <= recorded;
    record_erased_q <= record_erased;
  end

  a_oldest_erased :
  assert property (@(posedge clk) disable iff (!rst_n)
    oldest.valid && recorded_q[oldest.entry] |-> oldest.erased == record_erased_q[oldest.entry])
  else $error("chan_oldest gives erased %0b for entry %0d, whose record gave %0b", oldest.erased,
              oldest.entry, record_erased_q[oldest.entry]);

  // Oldest live channel entry
  a_oldest_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !abort |=> oldest.valid == $past(|live))
  else $error("chan_oldest valid is %0b with live entries %b a cycle before", oldest.valid, live_q);

  a_oldest_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !oldest.valid)
  else $error("chan_oldest valid in the cycle after an abort");

  a_oldest_live :
  assert property (@(posedge clk) disable iff (!rst_n) oldest.valid |-> live_q[oldest.entry])
  else $error("chan_oldest names entry %0d, which was not live", oldest.entry);

  a_oldest_name :
  assert property (@(posedge clk) disable iff (!rst_n)
    oldest.valid |-> oldest.seq == seq_q[oldest.entry] && oldest.prb == prb_q[oldest.entry])
  else
    $error(
        "chan_oldest names seq %0d PRB %0d, entry %0d holds seq %0d PRB %0d",
        oldest.seq,
        oldest.prb,
        oldest.entry,
        seq_q[oldest.entry],
        prb_q[oldest.entry]
    );

  a_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n) oldest.valid |-> !older_live)
  else $error("chan_oldest names entry %0d, and a live entry was taken before it", oldest.entry);

  // RE buffer fill level
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= REBUF_COUNT_W'(REBUF_RES))
  else $error("RE buffer holds more than its capacity");

  a_write_space :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_take |-> count < REBUF_COUNT_W'(REBUF_RES))
  else $error("RE written into a full buffer");

  a_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n) read_ptr_step |-> count != '0)
  else $error("RE slot released from an empty buffer");

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(re_write_valid && issue_read))
  else $error("RE buffer read and written in one cycle");

  a_queue_space :
  assert property (@(posedge clk) disable iff (!rst_n) q_push |-> q_count < ($clog2(
      RELEASE_DEPTH + 1
  ))'(RELEASE_DEPTH))
  else $error("release queue overflow");

  // Started-job head register
  a_jobs_head :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_head_valid |-> jobs_head == jobs_entry)
  else $error("started-job head differs from the entry at the read pointer");

  // Started-job masks against the pointers
  always_comb begin
    jobs_live_expected = '0;
    for (int unsigned position = 0; position < STARTED_JOBS; position++) begin
      if (position < 32'(jobs_count)) begin
        jobs_live_expected[($clog2(STARTED_JOBS))'(32'(jobs_read_ptr) + position)] = 1'b1;
      end
    end
    jobs_behind_expected = jobs_live_expected;
    jobs_behind_expected[jobs_read_ptr] = 1'b0;
  end

  a_jobs_live :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_live == jobs_live_expected)
  else
    $error(
        "started-job live mask %b, the pointers give %b",
        $sampled(jobs_live),
        $sampled(jobs_live_expected)
    );

  a_jobs_behind :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_behind == jobs_behind_expected)
  else
    $error(
        "started-job mask behind the head %b, the pointers give %b",
        $sampled(jobs_behind),
        $sampled(jobs_behind_expected)
    );

endmodule

bind tdm_ingest tdm_ingest_buffers_checker u_buffers_checker (
    .clk(clk),
    .rst_n(rst_n),
    .chan_req(chan_rd.req),
    .chan_gnt(chan_rd.gnt),
    .chan_bank(chan_rd.entry[0]),
    .ch_write_valid(u_chbuf.write_valid),
    .ch_write_bank(u_chbuf.write_bank),
    .ch_write_hold(u_chbuf.write_hold),
    .allocate(u_chbuf.allocate),
    .allocated(u_chbuf.allocated),
    .zombie(u_chbuf.zombie),
    .pick_entry(u_chbuf.pick_entry),
    .free_valid(chan_free_i.valid),
    .free_by_name(u_chbuf.free.by_name),
    .free_mask(u_chbuf.free_mask),
    .abort(u_chbuf.abort),
    .oldest(chan_oldest),
    .entry_seq(u_chbuf.entry_seq),
    .entry_prb(u_chbuf.entry_prb),
    .record_take(prb_o.valid && prb_o.ready),
    .record_entry(prb_o.data.chan_entry),
    .record_erased_flag(prb_o.data.flags.erased),
    .count(u_rebuf.count),
    .write_take(u_rebuf.write_take),
    .re_write_valid(u_rebuf.write_valid),
    .issue_read(u_rebuf.issue_read),
    .read_ptr_step(u_rebuf.read_ptr_step),
    .q_push(u_rebuf.q_push),
    .q_count(u_rebuf.q_count),
    .jobs_head_valid(u_jobs.head_valid),
    .jobs_head(u_jobs.head_job),
    .jobs_entry(u_jobs.entries[u_jobs.read_ptr]),
    .jobs_read_ptr(u_jobs.read_ptr),
    .jobs_count(u_jobs.count),
    .jobs_live(u_jobs.live),
    .jobs_behind(u_jobs.behind)
);
