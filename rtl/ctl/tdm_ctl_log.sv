// Error log and event counters

module tdm_ctl_log
  import tdm_pkg::*;
#(
  parameter int unsigned SOURCES = 8,
  parameter int unsigned COUNTER_W = 16,
  localparam int unsigned SOURCE_W = $clog2(SOURCES),
  localparam int unsigned INFO_W = TAG_W + PRB_W,
  localparam int unsigned COUNT_W = $clog2(ERRLOG_DEPTH + 1),
  localparam int unsigned INDEX_W = $clog2(ERRLOG_DEPTH),
  localparam int unsigned REASON_W = 4
) (
  input  logic                                   clk,
  input  logic                                   rst_n,

  input  tdm_event_t [SOURCES-1:0]               hit,
  input  logic [SOURCES-1:0][INFO_W-1:0]         info,
  input  logic [REASON_W-1:0]                    control_reason,
  input  logic                                   pop,
  input  logic                                   overflow_clear,
  input  logic [NUM_EVENTS-1:0]                  counter_clear,

  output tdm_event_t                             head_events,
  output logic [SOURCE_W-1:0]                    head_source,
  output logic [REASON_W-1:0]                    head_reason,
  output logic [INFO_W-1:0]                      head_info,
  output logic [COUNT_W-1:0]                     count,
  output logic                                   overflow,
  output logic [NUM_EVENTS-1:0][COUNTER_W-1:0]   counter,
  output logic                                   reported
);

  localparam int unsigned INC_W = $clog2(SOURCES + 1);

  typedef struct packed {
    tdm_event_t events;
    logic [SOURCE_W-1:0] source;
    logic [REASON_W-1:0] reason;
    logic [INFO_W-1:0] info;
  } entry_t;

  entry_t entry[ERRLOG_DEPTH];
  tdm_event_t [SOURCES-1:0] held_hit;
  logic [SOURCES-1:0][INFO_W-1:0] held_info;
  logic [REASON_W-1:0] held_reason;
  logic [SOURCES-1:0] offered;
  logic [SOURCES-1:0][INC_W-1:0] position;
  logic [INC_W-1:0] offered_count;
  logic [COUNT_W-1:0] room;
  logic [COUNT_W-1:0] accepted_count;
  logic [INDEX_W-1:0] write_ptr;
  logic [INDEX_W-1:0] read_ptr;
  logic pop_taken;
  logic [NUM_EVENTS-1:0][INC_W-1:0] increment;

  // Capture the reports of every source
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_hit <= '0;
      held_info <= '0;
      held_reason <= '0;
    end else begin
      held_hit <= hit;
      held_info <= info;
      held_reason <= control_reason;
    end
  end

  // Rank the sources that report
  always_comb begin
    logic [INC_W-1:0] running_count;
    running_count = '0;
    for (int s = 0; s < SOURCES; s++) begin
      offered[s] = (held_hit[s] != '0);
      position[s] = running_count;
      running_count = running_count + INC_W'(offered[s]);
    end
    offered_count = running_count;
  end

  assign room = COUNT_W'(ERRLOG_DEPTH) - count;
  assign accepted_count = (COUNT_W'(offered_count) < room) ? COUNT_W'(offered_count) : room;
  assign reported = (offered_count != '0);
  assign pop_taken = pop && (count != '0);

  // Write the entries that find room
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < ERRLOG_DEPTH; k++) begin
        entry[k] <= '0;
      end
    end else begin
      for (int k = 0; k < ERRLOG_DEPTH; k++) begin
        logic [INDEX_W-1:0] offset;
        offset = INDEX_W'(k) - write_ptr;
        for (int s = 0; s < SOURCES; s++) begin
          if (offered[s] && COUNT_W'(position[s]) == COUNT_W'(offset)
              && COUNT_W'(offset) < accepted_count) begin
            entry[k] <= '{
              events: held_hit[s],
              source: SOURCE_W'(s),
              reason: (s == 0) ? held_reason : '0,
              info: held_info[s]
            };
          end
        end
      end
    end
  end

  // Pointers, fill level and overflow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
      overflow <= 1'b0;
    end else begin
      write_ptr <= write_ptr + INDEX_W'(accepted_count);
      if (pop_taken) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + accepted_count - COUNT_W'(pop_taken);
      if (COUNT_W'(offered_count) > room) begin
        overflow <= 1'b1;
      end else if (overflow_clear) begin
        overflow <= 1'b0;
      end
    end
  end

  // Oldest entry
  always_comb begin
    entry_t head;
    head = (count != '0) ? entry[read_ptr] : '0;
    head_events = head.events;
    head_source = head.source;
    head_reason = head.reason;
    head_info = head.info;
  end

  // Per-class counters, saturating
  always_comb begin
    for (int e = 0; e < NUM_EVENTS; e++) begin
      increment[e] = '0;
      for (int s = 0; s < SOURCES; s++) begin
        increment[e] = increment[e] + INC_W'(held_hit[s][e]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        logic [COUNTER_W:0] sum;
        sum = {1'b0, counter[e]} + (COUNTER_W + 1)'(increment[e]);
        if (counter_clear[e]) begin
          counter[e] <= COUNTER_W'(increment[e]);
        end else if (sum[COUNTER_W]) begin
          counter[e] <= '1;
        end else begin
          counter[e] <= sum[COUNTER_W-1:0];
        end
      end
    end
  end

endmodule
