// Pairwise list merge

module tdm_search_merge #(
  parameter int unsigned ELEM_W = 45,
  parameter int unsigned SIZE = 8
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        in_valid,
  input  logic                        in_last,
  input  logic [SIZE-1:0][ELEM_W-1:0] in_elems,
  output logic                        out_valid,
  output logic                        out_last,
  output logic [SIZE-1:0][ELEM_W-1:0] out_elems
);

  localparam int unsigned LAYERS = $clog2(SIZE);

  typedef logic [SIZE-1:0][ELEM_W-1:0] elems_t;

  // Ascending half-cleaner at one distance
  function automatic elems_t exchange(elems_t elems, int unsigned distance);
    elems_t result;
    result = elems;
    for (int unsigned lane = 0; lane < SIZE; lane++) begin
      if ((lane ^ distance) > lane && elems[lane] > elems[lane ^ distance]) begin
        result[lane] = elems[lane ^ distance];
        result[lane ^ distance] = elems[lane];
      end
    end
    return result;
  endfunction

  logic pending_valid;
  elems_t pending;
  elems_t first;
  elems_t second;
  elems_t lower;
  logic launch;
  logic store;

  elems_t data[LAYERS+1];
  logic [LAYERS:0] valid;
  logic [LAYERS:0] last;

  // Hold the first list of a pair, pass a lone last list against an empty one
  assign launch = in_valid && (pending_valid || in_last);
  assign store = in_valid && !pending_valid && !in_last;
  assign first = pending_valid ? pending : in_elems;
  assign second = pending_valid ? in_elems : '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else if (store) begin
      pending_valid <= 1'b1;
    end else if (launch) begin
      pending_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      pending <= in_elems;
    end
  end

  // Keep the smaller of each mirrored pair, which leaves a bitonic list of the best
  always_comb begin
    for (int unsigned lane = 0; lane < SIZE; lane++) begin
      lower[lane] = (first[lane] < second[SIZE-1-lane]) ? first[lane] : second[SIZE-1-lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid[0] <= 1'b0;
    end else begin
      valid[0] <= launch;
    end
  end

  always_ff @(posedge clk) begin
    data[0] <= lower;
    last[0] <= in_last;
  end

  // Sort the bitonic list
  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
    localparam int unsigned DISTANCE = SIZE >> (layer + 1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[layer+1] <= 1'b0;
      end else begin
        valid[layer+1] <= valid[layer];
      end
    end

    always_ff @(posedge clk) begin
      data[layer+1] <= exchange(data[layer], DISTANCE);
      last[layer+1] <= last[layer];
    end
  end

  assign out_valid = valid[LAYERS];
  assign out_last = last[LAYERS];
  assign out_elems = data[LAYERS];

endmodule
