// Front end rotation lane

module tdm_search_rotate_lane
  import tdm_pkg::*;
(
  input  logic                         clk,
  input  logic                         advance,
  input  logic                         compute,
  input  tdm_cval_t [NUM_ANT-1:0]      coefficient,
  input  tdm_c16_t  [NUM_ANT-1:0]      y,
  input  tdm_cval_t                    shift,
  input  logic                         used,
  output logic signed [1:0][VAL_W-1:0] result
);

  localparam int unsigned COEF_LOW_W = 9;
  localparam int unsigned Y_LOW_W = 8;
  localparam int unsigned PART_W = COEF_LOW_W + Y_LOW_W + 1;
  localparam int unsigned SUM_W = PART_W + 1 + $clog2(NUM_ANT);
  localparam int unsigned JOIN_W = SUM_W + 3;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [JOIN_W-1:0] join_t;

  // Datapath. The last index but one of the product arrays is the weight class q, with the
  // upper coefficient bits in q[1] and the upper bits of y in q[0].
  tdm_cval_t [6:1] row_shift;
  tdm_cval_t [1:0][NUM_ANT-1:0] coefficient_1;
  tdm_c16_t [1:0][NUM_ANT-1:0] y_1;
  part_t [NUM_ANT-1:0][3:0][3:0] part_2;
  sum_t [NUM_ANT-1:0][3:0][1:0] cprod_3;
  sum_t [3:0][3:0][1:0] sum_4;
  sum_t [1:0][3:0][1:0] sum_5;
  sum_t [3:0][1:0] sum_6;
  join_t [1:0] middle_7;
  join_t [1:0] upper_7;
  join_t [1:0] nine_7;
  join_t [1:0] middle_8;
  join_t [1:0] upper_8;
  join_t [1:0] scaled_9;

  // Stage 1: two copies of the operands, one for each half of the other operand. Copy 1 loads
  // only for REs that compute, which is all that it is read for. Its different enable keeps
  // synthesis from merging it into copy 0, which would double the fan-out of every operand bit
  // again.
  always_ff @(posedge clk) begin
    if (advance) begin
      coefficient_1[0] <= coefficient;
      y_1[0] <= y;
      row_shift[1] <= shift;
      row_shift[6:2] <= row_shift[5:1];
    end
  end

  always_ff @(posedge clk) begin
    if (advance && compute) begin
      coefficient_1[1] <= coefficient;
      y_1[1] <= y;
    end
  end

  // Stage 2: partial products. The 18 by 16 products do not fit in one cycle, so each is
  // split into four products of 9 coefficient bits by 8 bits of y, and every weight class is
  // summed in a tree of its own.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
        for (int q = 0; q < 4; q++) begin
          tdm_cval_t coefficient_q;
          tdm_c16_t y_q;
          logic signed [COEF_LOW_W:0] coef_re;
          logic signed [COEF_LOW_W:0] coef_im;
          logic signed [Y_LOW_W:0] y_re;
          logic signed [Y_LOW_W:0] y_im;
          coefficient_q = coefficient_1[q & 1][antenna];
          y_q = y_1[q >> 1][antenna];
          if ((q >> 1) == 0) begin
            coef_re = {1'b0, coefficient_q.re[COEF_LOW_W-1:0]};
            coef_im = {1'b0, coefficient_q.im[COEF_LOW_W-1:0]};
          end else begin
            coef_re = (COEF_LOW_W + 1)'(coefficient_q.re >>> COEF_LOW_W);
            coef_im = (COEF_LOW_W + 1)'(coefficient_q.im >>> COEF_LOW_W);
          end
          if ((q & 1) == 0) begin
            y_re = {1'b0, y_q.re[Y_LOW_W-1:0]};
            y_im = {1'b0, y_q.im[Y_LOW_W-1:0]};
          end else begin
            y_re = (Y_LOW_W + 1)'(y_q.re >>> Y_LOW_W);
            y_im = (Y_LOW_W + 1)'(y_q.im >>> Y_LOW_W);
          end
          part_2[antenna][q][0] <= part_t'(coef_re) * part_t'(y_re);
          part_2[antenna][q][1] <= part_t'(coef_im) * part_t'(y_im);
          part_2[antenna][q][2] <= part_t'(coef_re) * part_t'(y_im);
          part_2[antenna][q][3] <= part_t'(coef_im) * part_t'(y_re);
        end
      end
    end
  end

  // Stage 3: complex products within each weight class
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
        for (int q = 0; q < 4; q++) begin
          cprod_3[antenna][q][0] <= sum_t'(part_2[antenna][q][0]) - sum_t'(part_2[antenna][q][1]);
          cprod_3[antenna][q][1] <= sum_t'(part_2[antenna][q][2]) + sum_t'(part_2[antenna][q][3]);
        end
      end
    end
  end

  // Stages 4 to 6: sum over the antennas
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int q = 0; q < 4; q++) begin
        for (int part = 0; part < 2; part++) begin
          for (int index = 0; index < 4; index++) begin
            sum_4[index][q][part] <= cprod_3[2*index][q][part] + cprod_3[2*index+1][q][part];
          end
          for (int index = 0; index < 2; index++) begin
            sum_5[index][q][part] <= sum_4[2*index][q][part] + sum_4[2*index+1][q][part];
          end
          sum_6[q][part] <= sum_5[0][q][part] + sum_5[1][q][part];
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
      for (int part = 0; part < 2; part++) begin
        logic signed [VAL_W-1:0] shift_part;
        shift_part = (part == 1) ? row_shift[6].im : row_shift[6].re;
        middle_7[part] <= join_t'(sum_6[1][part]) + (join_t'(sum_6[0][part]) >>> Y_LOW_W);
        nine_7[part] <= join_t'(sum_6[2][part]);
        upper_7[part] <= (join_t'(sum_6[3][part]) <<< 1) - join_t'(shift_part) + join_t'(1);
        middle_8[part] <= middle_7[part] + (nine_7[part] <<< 1);
        upper_8[part] <= upper_7[part];
        scaled_9[part] <= (upper_8[part] + (middle_8[part] >>> Y_LOW_W)) >>> 1;
      end
    end
  end

  // Stage 10: saturate, zero above the layer count
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int part = 0; part < 2; part++) begin
        if (!used) begin
          result[part] <= '0;
        end else if (scaled_9[part] > JOIN_W'(2 ** (VAL_W - 1) - 1)) begin
          result[part] <= VAL_W'(2 ** (VAL_W - 1) - 1);
        end else if (scaled_9[part] < -JOIN_W'(2 ** (VAL_W - 1))) begin
          result[part] <= VAL_W'(-(2 ** (VAL_W - 1)));
        end else begin
          result[part] <= VAL_W'(scaled_9[part]);
        end
      end
    end
  end

endmodule
