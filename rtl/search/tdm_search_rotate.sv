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
  localparam int unsigned PROD_W = QH_W + IN_W;
  localparam int unsigned SPLIT = 16;
  localparam int unsigned HIGH_W = PROD_W - SPLIT;
  localparam int unsigned SUM_HIGH_W = HIGH_W + 1 + $clog2(NUM_ANT);
  localparam int unsigned SUM_LOW_W = SPLIT + 2 + $clog2(NUM_ANT);
  localparam int unsigned SCALED_W = SUM_HIGH_W + 2;
  localparam int unsigned STAGES = 8;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_HIGH_W-1:0] high_t;
  typedef logic signed [SUM_LOW_W-1:0] low_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  // Slot control, one entry per stage
  logic [STAGES:1] valid;
  logic [STAGES:1] compute;
  logic [STAGES:1][GROUP_W-1:0] group;
  logic [STAGES:1] last;
  logic [STAGES:1][TAG_BITS-1:0] tag;
  logic [6:1][LAYER_W-1:0] layers;
  logic [GROUP_ROWS-1:0] row_used_7;
  tdm_cval_t [6:1][GROUP_ROWS-1:0] row_shift;

  tdm_cval_t [GROUP_ROWS-1:0][NUM_ANT-1:0] coefficient_1;
  tdm_c16_t [GROUP_ROWS-1:0][NUM_ANT-1:0] y_1;
  prod_t [GROUP_ROWS-1:0][NUM_ANT-1:0][3:0] prod_2;
  high_t [GROUP_ROWS-1:0][NUM_ANT-1:0][1:0] high_3;
  low_t [GROUP_ROWS-1:0][NUM_ANT-1:0][1:0] low_3;
  high_t [GROUP_ROWS-1:0][3:0][1:0] high_4;
  low_t [GROUP_ROWS-1:0][3:0][1:0] low_4;
  high_t [GROUP_ROWS-1:0][1:0][1:0] high_5;
  low_t [GROUP_ROWS-1:0][1:0][1:0] low_5;
  high_t [GROUP_ROWS-1:0][1:0] high_6;
  low_t [GROUP_ROWS-1:0][1:0] low_6;
  scaled_t [GROUP_ROWS-1:0][1:0] scaled_7;
  logic signed [GROUP_ROWS-1:0][1:0][VAL_W-1:0] result_8;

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
      layers <= {layers[5:1], in_layers};
    end
  end

  // Stage 1: select the rows of the group, and copy y once per row
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        logic [ROW_W-1:0] index;
        index = {in_group, (ROW_W - GROUP_W)'(row)};
        coefficient_1[row] <= bank_qh[in_bank][index];
        y_1[row] <= in_y;
        row_shift[1][row] <= bank_shift[in_bank][index];
      end
      row_shift[6:2] <= row_shift[5:1];
    end
  end

  // Stage 2: real products of four rows with every antenna
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
          prod_2[row][antenna][0] <= PROD_W'(coefficient_1[row][antenna].re) * PROD_W'(y_1[row][antenna].re);
          prod_2[row][antenna][1] <= PROD_W'(coefficient_1[row][antenna].im) * PROD_W'(y_1[row][antenna].im);
          prod_2[row][antenna][2] <= PROD_W'(coefficient_1[row][antenna].re) * PROD_W'(y_1[row][antenna].im);
          prod_2[row][antenna][3] <= PROD_W'(coefficient_1[row][antenna].im) * PROD_W'(y_1[row][antenna].re);
        end
      end
    end
  end

  // Stage 3: complex products, with the upper and lower bits of every product in separate sums.
  // The two trees are joined only in stage 7, which keeps every adder far below the full width.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
          high_3[row][antenna][0] <= high_t'($signed(prod_2[row][antenna][0][PROD_W-1:SPLIT]))
                                   - high_t'($signed(prod_2[row][antenna][1][PROD_W-1:SPLIT]));
          high_3[row][antenna][1] <= high_t'($signed(prod_2[row][antenna][2][PROD_W-1:SPLIT]))
                                   + high_t'($signed(prod_2[row][antenna][3][PROD_W-1:SPLIT]));
          low_3[row][antenna][0] <= low_t'({1'b0, prod_2[row][antenna][0][SPLIT-1:0]})
                                  - low_t'({1'b0, prod_2[row][antenna][1][SPLIT-1:0]});
          low_3[row][antenna][1] <= low_t'({1'b0, prod_2[row][antenna][2][SPLIT-1:0]})
                                  + low_t'({1'b0, prod_2[row][antenna][3][SPLIT-1:0]});
        end
      end
    end
  end

  // Stages 4 to 6: sum over the antennas
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int part = 0; part < 2; part++) begin
          for (int index = 0; index < 4; index++) begin
            high_4[row][index][part] <= high_3[row][2*index][part] + high_3[row][2*index+1][part];
            low_4[row][index][part] <= low_3[row][2*index][part] + low_3[row][2*index+1][part];
          end
          for (int index = 0; index < 2; index++) begin
            high_5[row][index][part] <= high_4[row][2*index][part] + high_4[row][2*index+1][part];
            low_5[row][index][part] <= low_4[row][2*index][part] + low_4[row][2*index+1][part];
          end
          high_6[row][part] <= high_5[row][0][part] + high_5[row][1][part];
          low_6[row][part] <= low_5[row][0][part] + low_5[row][1][part];
        end
      end
    end
  end

  // Mark the rows below the layer count
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        logic [LAYER_INDEX_W-1:0] layer;
        layer = {group[6][GROUP_W-2:0], (LAYER_INDEX_W - GROUP_W + 1)'(row)};
        row_used_7[row] <= compute[6] && ({1'b0, layer} < layers[6]);
      end
    end
  end

  // Stage 7: join the trees, remove the shift vector and round away 17 bits. With
  // P = high * 2^16 + low, fl((P - s * 2^16 + 2^16) / 2^17) = fl((high + fl(low / 2^16) - s + 1) / 2).
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [VAL_W-1:0] shift;
          scaled_t joined;
          shift = (part == 1) ? row_shift[6][row].im : row_shift[6][row].re;
          joined = scaled_t'(high_6[row][part]) + (scaled_t'(low_6[row][part]) >>> SPLIT)
                 - scaled_t'(shift) + scaled_t'(1);
          scaled_7[row][part] <= joined >>> 1;
        end
      end
    end
  end

  // Stage 8: saturate, zero above the layer count
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int part = 0; part < 2; part++) begin
          if (!row_used_7[row]) begin
            result_8[row][part] <= '0;
          end else if (scaled_7[row][part] > SCALED_W'(2 ** (VAL_W - 1) - 1)) begin
            result_8[row][part] <= VAL_W'(2 ** (VAL_W - 1) - 1);
          end else if (scaled_7[row][part] < -SCALED_W'(2 ** (VAL_W - 1))) begin
            result_8[row][part] <= VAL_W'(-(2 ** (VAL_W - 1)));
          end else begin
            result_8[row][part] <= VAL_W'(scaled_7[row][part]);
          end
        end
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
          out_y0[layer].re <= result_8[row][0];
          out_y0[layer].im <= result_8[row][1];
        end else begin
          out_yred[{layer, 1'b0}] <= result_8[row][0];
          out_yred[{layer, 1'b1}] <= result_8[row][1];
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
