// Front end rotation of the received vector

module tdm_search_rotate
  import tdm_pkg::*;
#(
  parameter int unsigned TAG_BITS = 4,
  localparam int unsigned ROWS = 2 * MAX_LAYERS,
  localparam int unsigned GROUP_ROWS = 4,
  localparam int unsigned GROUPS = ROWS / GROUP_ROWS
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   advance,

  input  logic                                   in_valid,
  input  logic                                   in_compute,
  input  logic [$clog2(GROUPS)-1:0]              in_group,
  input  logic                                   in_last,
  input  logic [TAG_BITS-1:0]                    in_tag,
  input  logic                                   in_bank,
  input  logic [LAYER_W-1:0]                     in_layers,
  input  tdm_c16_t [NUM_ANT-1:0]                 in_y,

  input  tdm_cval_t [1:0][ROWS-1:0][NUM_ANT-1:0] bank_qh,
  input  tdm_cval_t [1:0][ROWS-1:0]              bank_shift,

  output logic                                   out_valid,
  output logic [TAG_BITS-1:0]                    out_tag,
  output tdm_cval_t [MAX_LAYERS-1:0]             out_y0,
  output logic [NUM_LEVELS-1:0][VAL_W-1:0]       out_yred,
  output logic                                   busy
);

  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned LAYER_INDEX_W = $clog2(MAX_LAYERS);
  localparam int unsigned STAGES = 10;

  // Slot control, one entry per stage
  logic [STAGES:1] valid;
  logic [STAGES:1] compute;
  logic [STAGES:1][GROUP_W-1:0] group;
  logic [STAGES:1] last;
  logic [STAGES:1][TAG_BITS-1:0] tag;
  logic [8:1][LAYER_W-1:0] layers;
  logic [GROUP_ROWS-1:0] row_used_9;

  // Lane results
  logic signed [GROUP_ROWS-1:0][1:0][VAL_W-1:0] result_10;

  // Slot control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (advance) begin
      valid <= {valid[STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      compute <= {compute[STAGES-1:1], in_compute};
      group <= {group[STAGES-1:1], in_group};
      last <= {last[STAGES-1:1], in_last};
      tag <= {tag[STAGES-1:1], in_tag};
      layers <= {layers[7:1], in_layers};
    end
  end

  // Rows of the group, each in a lane of its own
  for (genvar row = 0; row < GROUP_ROWS; row++) begin : g_lane
    localparam logic [ROW_W-GROUP_W-1:0] ROW_LOW = (ROW_W - GROUP_W)'(row);

    tdm_search_rotate_lane u_lane (
      .clk        (clk),
      .advance    (advance),
      .compute    (in_compute),
      .coefficient(bank_qh[in_bank][{in_group, ROW_LOW}]),
      .y          (in_y),
      .shift      (bank_shift[in_bank][{in_group, ROW_LOW}]),
      .used       (row_used_9[row]),
      .result     (result_10[row])
    );
  end

  // Mark the rows below the layer count
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        logic [LAYER_INDEX_W-1:0] layer;
        layer = {group[8][GROUP_W-2:0], (LAYER_INDEX_W - GROUP_W + 1)'(row)};
        row_used_9[row] <= compute[8] && ({1'b0, layer} < layers[8]);
      end
    end
  end

  // Collect the four groups of one RE
  logic done;

  always_ff @(posedge clk) begin
    if (advance && valid[STAGES] && !compute[STAGES]) begin
      out_y0 <= '0;
      out_yred <= '0;
      out_tag <= tag[STAGES];
    end else if (advance && valid[STAGES]) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        logic [ROW_W-1:0] index;
        logic [LAYER_INDEX_W-1:0] layer;
        index = {group[STAGES], (ROW_W - GROUP_W)'(row)};
        layer = index[LAYER_INDEX_W-1:0];
        if (!index[ROW_W-1]) begin
          out_y0[layer].re <= result_10[row][0];
          out_y0[layer].im <= result_10[row][1];
        end else begin
          out_yred[{layer, 1'b0}] <= result_10[row][0];
          out_yred[{layer, 1'b1}] <= result_10[row][1];
        end
      end
      out_tag <= tag[STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (advance) begin
      done <= valid[STAGES] && last[STAGES];
    end
  end

  assign out_valid = done;
  assign busy = (|valid) || done;

endmodule
