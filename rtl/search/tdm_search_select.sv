// Best-M selection network

module tdm_search_select #(
  parameter int unsigned ELEM_W = 45,
  parameter int unsigned M_MAX = tdm_pkg::MAX_M
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic                                  in_valid,
  input  logic                                  in_last,
  input  logic [tdm_pkg::BATCH-1:0][ELEM_W-1:0] in_elems,
  output logic                                  out_valid,
  output logic                                  out_last,
  output logic [M_MAX-1:0][ELEM_W-1:0]          out_elems
);

  // Batches of one RE never exceed M_MAX, so log2(M_MAX) merge levels reduce them to one
  localparam int unsigned LEVELS = $clog2(M_MAX);

  typedef logic [M_MAX-1:0][ELEM_W-1:0] list_t;

  logic sorted_valid;
  logic sorted_last;
  // Entries past M_MAX of a sorted batch can never be kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [tdm_pkg::BATCH-1:0][ELEM_W-1:0] sorted;
  /* verilator lint_on UNUSEDSIGNAL */

  list_t lists[LEVELS+1];
  logic [LEVELS:0] valid;
  logic [LEVELS:0] last;

  if (M_MAX > tdm_pkg::BATCH || (1 << LEVELS) != M_MAX) begin : g_bad_size
    $error("M_MAX must be a power of two no larger than the batch");
  end

  // Sort each batch
  tdm_search_sort8 #(
    .ELEM_W(ELEM_W)
  ) u_sort (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_last(in_last),
    .in_elems(in_elems),
    .out_valid(sorted_valid),
    .out_last(sorted_last),
    .out_elems(sorted)
  );

  // Keep the best M_MAX of the batch
  assign lists[0] = sorted[M_MAX-1:0];
  assign valid[0] = sorted_valid;
  assign last[0] = sorted_last;

  // Merge tree
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    tdm_search_merge #(
      .ELEM_W(ELEM_W),
      .SIZE(M_MAX)
    ) u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[level]),
      .in_last(last[level]),
      .in_elems(lists[level]),
      .out_valid(valid[level+1]),
      .out_last(last[level+1]),
      .out_elems(lists[level+1])
    );
  end

  assign out_valid = valid[LEVELS];
  assign out_last = last[LEVELS];
  assign out_elems = lists[LEVELS];

endmodule
