// Status ring of completion records

module tdm_ctl_ring
  import tdm_pkg::*;
#(
  localparam int unsigned COUNT_W = $clog2(RING_DEPTH + 1),
  localparam int unsigned INDEX_W = $clog2(RING_DEPTH)
) (
  input  logic                                    clk,
  input  logic                                    rst_n,

  input  logic                                    write,
  input  tdm_record_t                             write_record,
  input  logic [COUNT_W-1:0]                      flush_count,
  input  logic [JOB_QUEUE_DEPTH-1:0][TAG_W-1:0]   flush_tag,
  input  logic                                    pop,

  output tdm_record_t                             head_record,
  output logic [COUNT_W-1:0]                      count,
  output logic                                    written
);

  tdm_record_t slot_record[RING_DEPTH];
  logic [INDEX_W-1:0] slot_offset[RING_DEPTH];
  logic [INDEX_W-1:0] read_ptr;
  logic [COUNT_W-1:0] write_count;
  logic pop_taken;

  assign write_count = COUNT_W'(write) + flush_count;
  assign written = (write_count != '0);
  assign pop_taken = pop && (count != '0);
  assign head_record = (count != '0) ? slot_record[read_ptr] : '0;

  // Arriving record first, then the flushed jobs in queue order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < RING_DEPTH; k++) begin
        slot_record[k] <= '0;
      end
    end else begin
      for (int k = 0; k < RING_DEPTH; k++) begin
        logic [INDEX_W-1:0] flush_index;
        tdm_record_t aborted;
        flush_index = slot_offset[k] - INDEX_W'(write);
        aborted = '0;
        aborted.tag = flush_tag[flush_index];
        aborted.status = STATUS_ABORTED;
        if (write && slot_offset[k] == '0) begin
          slot_record[k] <= write_record;
        end else if (COUNT_W'(slot_offset[k]) < write_count) begin
          slot_record[k] <= aborted;
        end
      end
    end
  end

  // Distance of every slot from the write position, kept per slot because a write select
  // computed from a pointer misses the clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < RING_DEPTH; k++) begin
        slot_offset[k] <= INDEX_W'(k);
      end
    end else begin
      for (int k = 0; k < RING_DEPTH; k++) begin
        slot_offset[k] <= slot_offset[k] - INDEX_W'(write_count);
      end
    end
  end

  // Read pointer and fill level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (pop_taken) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + write_count - COUNT_W'(pop_taken);
    end
  end

endmodule
