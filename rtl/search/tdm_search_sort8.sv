// Batch sorter

module tdm_search_sort8 #(
  parameter int unsigned ELEM_W = 45
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic                                    in_valid,
  input  logic                                    in_last,
  input  logic [tdm_pkg::BATCH-1:0][ELEM_W-1:0]   in_elems,
  output logic                                    out_valid,
  output logic                                    out_last,
  output logic [tdm_pkg::BATCH-1:0][ELEM_W-1:0]   out_elems
);

  localparam int unsigned WIDTH = tdm_pkg::BATCH;
  localparam int unsigned LOG_WIDTH = $clog2(WIDTH);
  localparam int unsigned LAYERS = LOG_WIDTH * (LOG_WIDTH + 1) / 2;

  typedef logic [WIDTH-1:0][ELEM_W-1:0] elems_t;

  // Bitonic block size of a layer
  function automatic int unsigned block_of(int unsigned layer);
    int unsigned index;
    index = 0;
    for (int unsigned block = 2; block <= WIDTH; block = block * 2) begin
      for (int unsigned distance = block / 2; distance > 0; distance = distance / 2) begin
        if (index == layer) begin
          return block;
        end
        index++;
      end
    end
    return WIDTH;
  endfunction

  // Compare distance of a layer
  function automatic int unsigned distance_of(int unsigned layer);
    int unsigned index;
    index = 0;
    for (int unsigned block = 2; block <= WIDTH; block = block * 2) begin
      for (int unsigned distance = block / 2; distance > 0; distance = distance / 2) begin
        if (index == layer) begin
          return distance;
        end
        index++;
      end
    end
    return 1;
  endfunction

  // One layer of compare-and-exchange
  function automatic elems_t exchange(elems_t elems, int unsigned block, int unsigned distance);
    elems_t result;
    result = elems;
    for (int unsigned lane = 0; lane < WIDTH; lane++) begin
      if ((lane ^ distance) > lane) begin
        if (((lane & block) == 0) ? (elems[lane] > elems[lane ^ distance])
                                  : (elems[lane] < elems[lane ^ distance])) begin
          result[lane] = elems[lane ^ distance];
          result[lane ^ distance] = elems[lane];
        end
      end
    end
    return result;
  endfunction

  elems_t data[LAYERS+1];
  logic [LAYERS:0] valid;
  logic [LAYERS:0] last;

  assign data[0] = in_elems;
  assign valid[0] = in_valid;
  assign last[0] = in_last;

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
    localparam int unsigned BLOCK = block_of(layer);
    localparam int unsigned DISTANCE = distance_of(layer);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[layer+1] <= 1'b0;
      end else begin
        valid[layer+1] <= valid[layer];
      end
    end

    always_ff @(posedge clk) begin
      data[layer+1] <= exchange(data[layer], BLOCK, DISTANCE);
      last[layer+1] <= last[layer];
    end
  end

  assign out_valid = valid[LAYERS];
  assign out_last = last[LAYERS];
  assign out_elems = data[LAYERS];

endmodule
