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
  localparam int unsigned PROD_W = QH_W + IN_W;
  localparam int unsigned CPROD_W = PROD_W + 1;
  localparam int unsigned SUM_W = CPROD_W + 3;
  localparam int unsigned ACC_W = SUM_W + 1;
  localparam int unsigned STAGES = 7;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [CPROD_W-1:0] cprod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Slot control, one entry per stage
  logic [STAGES:1] valid;
  logic [STAGES:1] compute;
  logic [STAGES:1][GROUP_W-1:0] group;
  logic [STAGES:1] last;
  logic [STAGES:1][TAG_BITS-1:0] tag;
  logic [6:1][LAYER_W-1:0] layers;
  tdm_cval_t [5:1][GROUP_ROWS-1:0] row_shift;

  prod_t [GROUP_ROWS-1:0][NUM_ANT-1:0][3:0] prod_1;
  cprod_t [GROUP_ROWS-1:0][NUM_ANT-1:0][1:0] cprod_2;
  sum_t [GROUP_ROWS-1:0][3:0][1:0] sum_3;
  sum_t [GROUP_ROWS-1:0][1:0][1:0] sum_4;
  sum_t [GROUP_ROWS-1:0][1:0] sum_5;
  acc_t [GROUP_ROWS-1:0][1:0] acc_6;
  logic signed [GROUP_ROWS-1:0][1:0][VAL_W-1:0] result_7;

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

  // Stage 1: real products of four rows with every antenna
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
          tdm_cval_t coefficient;
          coefficient = bank_qh[in_bank][GROUP_ROWS*int'(in_group)+row][antenna];
          prod_1[row][antenna][0] <= PROD_W'(coefficient.re) * PROD_W'(in_y[antenna].re);
          prod_1[row][antenna][1] <= PROD_W'(coefficient.im) * PROD_W'(in_y[antenna].im);
          prod_1[row][antenna][2] <= PROD_W'(coefficient.re) * PROD_W'(in_y[antenna].im);
          prod_1[row][antenna][3] <= PROD_W'(coefficient.im) * PROD_W'(in_y[antenna].re);
        end
        row_shift[1][row] <= bank_shift[in_bank][GROUP_ROWS*int'(in_group)+row];
      end
      row_shift[5:2] <= row_shift[4:1];
    end
  end

  // Stage 2: complex products
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
          cprod_2[row][antenna][0] <= CPROD_W'(prod_1[row][antenna][0]) - CPROD_W'(prod_1[row][antenna][1]);
          cprod_2[row][antenna][1] <= CPROD_W'(prod_1[row][antenna][2]) + CPROD_W'(prod_1[row][antenna][3]);
        end
      end
    end
  end

  // Stages 3 to 5: sum over the antennas
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int part = 0; part < 2; part++) begin
          for (int index = 0; index < 4; index++) begin
            sum_3[row][index][part] <= SUM_W'(cprod_2[row][2*index][part])
                                     + SUM_W'(cprod_2[row][2*index+1][part]);
          end
          for (int index = 0; index < 2; index++) begin
            sum_4[row][index][part] <= sum_3[row][2*index][part] + sum_3[row][2*index+1][part];
          end
          sum_5[row][part] <= sum_4[row][0][part] + sum_4[row][1][part];
        end
      end
    end
  end

  // Stage 6: remove the shift vector and add half of the rounding step
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        acc_6[row][0] <= ACC_W'(sum_5[row][0]) - (ACC_W'(row_shift[5][row].re) <<< 16)
                       + ACC_W'(1 << 16);
        acc_6[row][1] <= ACC_W'(sum_5[row][1]) - (ACC_W'(row_shift[5][row].im) <<< 16)
                       + ACC_W'(1 << 16);
      end
    end
  end

  // Stage 7: drop 17 bits and saturate, zero above the layer count
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        for (int part = 0; part < 2; part++) begin
          acc_t scaled;
          scaled = acc_6[row][part] >>> 17;
          if (!compute[6]
              || ((GROUP_ROWS * int'(group[6]) + row) % MAX_LAYERS) >= int'(layers[6])) begin
            result_7[row][part] <= '0;
          end else if (scaled > ACC_W'(2 ** (VAL_W - 1) - 1)) begin
            result_7[row][part] <= VAL_W'(2 ** (VAL_W - 1) - 1);
          end else if (scaled < -ACC_W'(2 ** (VAL_W - 1))) begin
            result_7[row][part] <= VAL_W'(-(2 ** (VAL_W - 1)));
          end else begin
            result_7[row][part] <= VAL_W'(scaled);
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
        int index;
        index = GROUP_ROWS * int'(group[STAGES]) + row;
        if (index < MAX_LAYERS) begin
          out_y0[index].re <= result_7[row][0];
          out_y0[index].im <= result_7[row][1];
        end else begin
          out_yred[2*(index-MAX_LAYERS)] <= result_7[row][0];
          out_yred[2*(index-MAX_LAYERS)+1] <= result_7[row][1];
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
