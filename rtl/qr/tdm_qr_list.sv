// QR replay list

module tdm_qr_list
  import tdm_pkg::*;
#(
  parameter  int unsigned LIST_DEPTH = 4,
  localparam int unsigned LIST_W = $clog2(LIST_DEPTH),
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1)
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       push,
  input  tdm_prb_info_t              push_info,
  input  logic                       replay,
  input  logic                       flush,
  input  logic                       commit,
  input  logic                       keep,
  input  logic [          SEQ_W-1:0] keep_seq,
  input  logic [          PRB_W-1:0] keep_prb,
  input  logic                       requeue,
  input  logic [          SEQ_W-1:0] commit_seq,
  input  logic [          PRB_W-1:0] commit_prb,
  input  logic [JOB_QUEUE_DEPTH-1:0] ended,
  output tdm_prb_info_t              next_info,
  output logic                       next_dead,
  output logic                       pending,
  output logic                       full,
  output logic                       match,
  output logic                       keep_match,
  output logic [   LIST_COUNT_W-1:0] count,
  output logic [   LIST_COUNT_W-1:0] issued
);

  // PRBs taken from the input whose entries are not committed yet, oldest first
  tdm_prb_info_t list_info[LIST_DEPTH];
  logic [LIST_DEPTH-1:0] list_dead;
  logic [LIST_DEPTH-1:0] list_used;
  logic [LIST_W-1:0] list_head;
  logic [LIST_COUNT_W-1:0] list_count;
  logic [LIST_COUNT_W-1:0] list_issued;
  logic [LIST_W-1:0] list_next;
  logic [LIST_W-1:0] list_tail;
  logic [LIST_COUNT_W-1:0] list_pops;
  logic list_match;
  logic list_keep;
  logic [LIST_COUNT_W-1:0] list_kept;
  logic [LIST_DEPTH-1:0] list_ended;

  assign list_next = list_head + LIST_W'(list_issued);
  assign list_tail = list_head + LIST_W'(list_count);
  // Mark a replayed PRB as recomputed, so that tdm_lll reduces it with the recompute cap
  always_comb begin
    next_info = list_info[list_next];
    next_info.flags.recomputed = 1'b1;
  end

  assign next_dead = list_dead[list_next] || list_ended[list_next];
  assign pending = (list_issued != list_count);
  assign full = (list_count == LIST_COUNT_W'(LIST_DEPTH));
  assign match = list_match;
  assign keep_match = list_keep;
  assign count = list_count;
  assign issued = list_issued;

  // Leave the list on commit, or at the head once the job has ended
  always_comb begin
    logic [LIST_W-1:0] slot;
    logic issued_slot;
    list_pops = '0;
    list_match = 1'b0;
    list_keep = 1'b0;
    list_kept = '0;
    if (list_count != '0 && list_dead[list_head]) begin
      list_pops = LIST_COUNT_W'(1);
    end
    for (int offset = LIST_DEPTH - 1; offset >= 0; offset--) begin
      slot = list_head + LIST_W'(offset);
      issued_slot = LIST_COUNT_W'(offset) < list_issued;
      if (commit && issued_slot && list_info[slot].job.seq == commit_seq
          && list_info[slot].prb == commit_prb) begin
        list_pops = LIST_COUNT_W'(offset + 1);
        list_match = 1'b1;
      end
      if (keep && issued_slot && list_info[slot].job.seq == keep_seq
          && list_info[slot].prb == keep_prb) begin
        list_kept = LIST_COUNT_W'(offset + 1);
        list_keep = 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < LIST_DEPTH; slot++) begin : g_list_used
    logic [LIST_W-1:0] offset;
    assign offset = LIST_W'(slot) - list_head;
    assign list_used[slot] = (LIST_COUNT_W'(offset) < list_count);
  end

  // Look up the end of every entry's job, so that the job table is read before the head selects an entry
  for (genvar slot = 0; slot < LIST_DEPTH; slot++) begin : g_list_ended
    assign list_ended[slot] = ended[list_info[slot].job.seq];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_head <= '0;
      list_count <= '0;
      list_issued <= '0;
      list_dead <= '0;
    end else begin
      list_head <= list_head + LIST_W'(list_pops);
      list_count <= list_count - list_pops + LIST_COUNT_W'(push);

      // A dead head may leave in the cycle it is taken again, so the take then counts for nothing.
      // A flush replays every PRB after the youngest one that tdm_lll keeps. A PRB that tdm_lll
      // hands back later is the last one issued, because nothing is taken in the meantime.
      if (flush && list_keep && list_kept > list_pops) begin
        list_issued <= list_kept - list_pops;
      end else if (flush || list_pops > list_issued) begin
        list_issued <= '0;
      end else begin
        list_issued <= list_issued - list_pops + LIST_COUNT_W'(replay) + LIST_COUNT_W'(push)
                       - LIST_COUNT_W'(requeue);
      end

      for (int slot = 0; slot < LIST_DEPTH; slot++) begin
        if (push && list_tail == LIST_W'(slot)) begin
          list_dead[slot] <= 1'b0;
        end else if (list_used[slot] && list_ended[slot]) begin
          list_dead[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      list_info[list_tail] <= push_info;
    end
  end

endmodule
