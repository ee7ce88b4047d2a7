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
  logic [PTR_W-1:0] write_ptr;
  tdm_job_t head_next;

  assign full = (count == COUNT_W'(STARTED_JOBS));
  assign head_valid = (count != '0);

  // Tag of any job behind the head
  always_comb begin
    later_match = 1'b0;
    for (int unsigned position = 1; position < STARTED_JOBS; position++) begin
      if (COUNT_W'(position) < count
          && entries[PTR_W'(read_ptr + PTR_W'(position))].tag == match_tag) begin
        later_match = 1'b1;
      end
    end
  end

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + PTR_W'(1);
      end
      if (pop) begin
        read_ptr <= read_ptr + PTR_W'(1);
      end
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
      head_next = entries[PTR_W'(read_ptr + PTR_W'(1))];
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
