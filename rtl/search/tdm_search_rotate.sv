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
  localparam int unsigned COEF_LOW_W = 9;
  localparam int unsigned Y_LOW_W = 8;
  localparam int unsigned PART_W = COEF_LOW_W + Y_LOW_W + 1;
  localparam int unsigned SUM_W = PART_W + 1 + $clog2(NUM_ANT);
  localparam int unsigned JOIN_W = SUM_W + 3;
  localparam int unsigned STAGES = 10;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [JOIN_W-1:0] join_t;

  // Slot control, one entry per stage
  logic [STAGES:1] valid;
  logic [STAGES:1] compute;
  logic [STAGES:1][GROUP_W-1:0] group;
  logic [STAGES:1] last;
  logic [STAGES:1][TAG_BITS-1:0] tag;
  logic [8:1][LAYER_W-1:0] layers;
  logic [GROUP_ROWS-1:0] row_used_9;
  tdm_cval_t [6:1][GROUP_ROWS-1:0] row_shift;

  // Datapath. The last index but one of the product arrays is the weight class q, with the
  // upper coefficient bits in q[1] and the upper bits of y in q[0].
  tdm_cval_t [1:0][GROUP_ROWS-1:0][NUM_ANT-1:0] coefficient_1;
  tdm_c16_t [1:0][GROUP_ROWS-1:0][NUM_ANT-1:0] y_1;
  part_t [GROUP_ROWS-1:0][NUM_ANT-1:0][3:0][3:0] part_2;
  sum_t [GROUP_ROWS-1:0][NUM_ANT-1:0][3:0][1:0] cprod_3;
  sum_t [GROUP_ROWS-1:0][3:0][3:0][1:0] sum_4;
  sum_t [GROUP_ROWS-1:0][1:0][3:0][1:0] sum_5;
  sum_t [GROUP_ROWS-1:0][3:0][1:0] sum_6;
  join_t [GROUP_ROWS-1:0][1:0] middle_7;
  join_t [GROUP_ROWS-1:0][1:0] upper_7;
  join_t [GROUP_ROWS-1:0][1:0] nine_7;
  join_t [GROUP_ROWS-1:0][1:0] middle_8;
  join_t [GROUP_ROWS-1:0][1:0] upper_8;
  join_t [GROUP_ROWS-1:0][1:0] scaled_9;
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

  // Stage 1: select the rows of the group into two copies of the operands, one for each half
  // of the other operand. Copy 1 loads only for REs that compute, which is all that it is read
  // for. Its different enable keeps synthesis from merging it into copy 0, which would double
  // the fan-out of every operand bit again.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        logic [ROW_W-1:0] index;
        index = {in_group, (ROW_W - GROUP_W)'(row)};
        coefficient_1[0][row] <= bank_qh[in_bank][index];
        y_1[0][row] <= in_y;
        row_shift[1][row] <= bank_shift[in_bank][index];
      end
      row_shift[6:2] <= row_shift[5:1];
    end
  end

  always_ff @(posedge clk) begin
    if (advance && in_compute) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        coefficient_1[1][row] <= bank_qh[in_bank][{in_group, (ROW_W - GROUP_W)'(row)}];
        y_1[1][row] <= in_y;
      end
    end
  end

  // Stage 2: partial products. The 18 by 16 products do not fit in one cycle, so each is
  // split into four products of 9 coefficient bits by 8 bits of y, and every weight class is
  // summed in a tree of its own.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
          for (int q = 0; q < 4; q++) begin
            tdm_cval_t coefficient;
            tdm_c16_t y;
            logic signed [COEF_LOW_W:0] coef_re;
            logic signed [COEF_LOW_W:0] coef_im;
            logic signed [Y_LOW_W:0] y_re;
            logic signed [Y_LOW_W:0] y_im;
            coefficient = coefficient_1[q & 1][row][antenna];
            y = y_1[q >> 1][row][antenna];
            if ((q >> 1) == 0) begin
              coef_re = {1'b0, coefficient.re[COEF_LOW_W-1:0]};
              coef_im = {1'b0, coefficient.im[COEF_LOW_W-1:0]};
            end else begin
              coef_re = (COEF_LOW_W + 1)'(coefficient.re >>> COEF_LOW_W);
              coef_im = (COEF_LOW_W + 1)'(coefficient.im >>> COEF_LOW_W);
            end
            if ((q & 1) == 0) begin
              y_re = {1'b0, y.re[Y_LOW_W-1:0]};
              y_im = {1'b0, y.im[Y_LOW_W-1:0]};
            end else begin
              y_re = (Y_LOW_W + 1)'(y.re >>> Y_LOW_W);
              y_im = (Y_LOW_W + 1)'(y.im >>> Y_LOW_W);
            end
            part_2[row][antenna][q][0] <= part_t'(coef_re) * part_t'(y_re);
            part_2[row][antenna][q][1] <= part_t'(coef_im) * part_t'(y_im);
            part_2[row][antenna][q][2] <= part_t'(coef_re) * part_t'(y_im);
            part_2[row][antenna][q][3] <= part_t'(coef_im) * part_t'(y_re);
          end
        end
      end
    end
  end

  // Stage 3: complex products within each weight class
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
          for (int q = 0; q < 4; q++) begin
            cprod_3[row][antenna][q][0] <= sum_t'(part_2[row][antenna][q][0])
                                         - sum_t'(part_2[row][antenna][q][1]);
            cprod_3[row][antenna][q][1] <= sum_t'(part_2[row][antenna][q][2])
                                         + sum_t'(part_2[row][antenna][q][3]);
          end
        end
      end
    end
  end

  // Stages 4 to 6: sum over the antennas
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int q = 0; q < 4; q++) begin
          for (int part = 0; part < 2; part++) begin
            for (int index = 0; index < 4; index++) begin
              sum_4[row][index][q][part] <= cprod_3[row][2*index][q][part]
                                          + cprod_3[row][2*index+1][q][part];
            end
            for (int index = 0; index < 2; index++) begin
              sum_5[row][index][q][part] <= sum_4[row][2*index][q][part]
                                          + sum_4[row][2*index+1][q][part];
            end
            sum_6[row][q][part] <= sum_5[row][0][q][part] + sum_5[row][1][q][part];
          end
        end
      end
    end
  end

  // Stages 7 to 9: join the classes, remove the shift vector and round away 17 bits. With
  // P = T0 + T1 * 2^8 + T2 * 2^9 + T3 * 2^17, fl((P - s * 2^16 + 2^16) / 2^17) equals
  // fl((W + fl(X / 2^8)) / 2) for W = 2 * T3 - s + 1 and X = T1 + 2 * T2 + fl(T0 / 2^8),
  // because the bits below each floor never carry into the bits kept.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [VAL_W-1:0] shift;
          shift = (part == 1) ? row_shift[6][row].im : row_shift[6][row].re;
          middle_7[row][part] <= join_t'(sum_6[row][1][part]) + (join_t'(sum_6[row][0][part]) >>> Y_LOW_W);
          nine_7[row][part] <= join_t'(sum_6[row][2][part]);
          upper_7[row][part] <= (join_t'(sum_6[row][3][part]) <<< 1) - join_t'(shift) + join_t'(1);
          middle_8[row][part] <= middle_7[row][part] + (nine_7[row][part] <<< 1);
          upper_8[row][part] <= upper_7[row][part];
          scaled_9[row][part] <= (upper_8[row][part] + (middle_8[row][part] >>> Y_LOW_W)) >>> 1;
        end
      end
    end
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

  // Stage 10: saturate, zero above the layer count
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int part = 0; part < 2; part++) begin
          if (!row_used_9[row]) begin
            result_10[row][part] <= '0;
          end else if (scaled_9[row][part] > JOIN_W'(2 ** (VAL_W - 1) - 1)) begin
            result_10[row][part] <= VAL_W'(2 ** (VAL_W - 1) - 1);
          end else if (scaled_9[row][part] < -JOIN_W'(2 ** (VAL_W - 1))) begin
            result_10[row][part] <= VAL_W'(-(2 ** (VAL_W - 1)));
          end else begin
            result_10[row][part] <= VAL_W'(scaled_9[row][part]);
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
