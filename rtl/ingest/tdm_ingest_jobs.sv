// Started-job FIFO

module tdm_ingest_jobs
  import tdm_pkg::*;
#(
    localparam int unsigned PTR_W   = $clog2(STARTED_JOBS),
    localparam int unsigned COUNT_W = $clog2(STARTED_JOBS + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                   push,
    input  tdm_job_t               push_job,
    input  logic                   pop,
    output logic                   full,
    output logic                   head_valid,
    output tdm_job_t               head_job,
    output logic     [COUNT_W-1:0] count,

    input  logic [TAG_W-1:0] match_tag,
    output logic             later_match
);

  tdm_job_t entries[STARTED_JOBS];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] next_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic [STARTED_JOBS-1:0] live;
  logic [STARTED_JOBS-1:0] live_next;
  logic [STARTED_JOBS-1:0] behind;
  logic [STARTED_JOBS-1:0] behind_next;
  tdm_job_t head_next;

  assign full = (count == COUNT_W'(STARTED_JOBS));
  assign head_valid = (count != '0);

  // Match the tag of any job behind the head. The entries behind the head are kept as a mask, to
  // keep the read pointer (79 loads) off the framing decisions.
  always_comb begin
    later_match = 1'b0;
    for (int unsigned entry = 0; entry < STARTED_JOBS; entry++) begin
      if (behind[entry] && entries[entry].tag == match_tag) begin
        later_match = 1'b1;
      end
    end
  end

  // Mark the entries in use and those behind the head
  always_comb begin
    logic [PTR_W-1:0] head_ptr;
    live_next = live;
    if (pop) begin
      live_next[read_ptr] = 1'b0;
    end
    if (push) begin
      live_next[write_ptr] = 1'b1;
    end
    head_ptr = pop ? next_ptr : read_ptr;
    behind_next = live_next;
    behind_next[head_ptr] = 1'b0;
  end

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      next_ptr <= PTR_W'(1);
      write_ptr <= '0;
      live <= '0;
      behind <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + PTR_W'(1);
      end
      if (pop) begin
        read_ptr <= next_ptr;
        next_ptr <= next_ptr + PTR_W'(1);
      end
      live <= live_next;
      behind <= behind_next;
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr] <= push_job;
    end
  end

  // Hold the head in its own register so that no pointer read sits in front of the framing
  // decisions. It always equals the entry at the read pointer, including the one being written.
  always_comb begin
    head_next = head_job;
    if (pop) begin
      head_next = entries[next_ptr];
      if (push && count == COUNT_W'(1)) begin
        head_next = push_job;
      end
    end else if (push && count == '0) begin
      head_next = push_job;
    end
  end

  always_ff @(posedge clk) begin
    head_job <= head_next;
  end

endmodule
