// LLR unit error row

module tdm_llr_error
  import tdm_pkg::*;
#(
  parameter int unsigned ROW = 0,
  localparam int unsigned UC_W = 5,
  localparam int unsigned E_W = 20
) (
  input  logic                                   clk,
  input  logic                                   advance,

  input  logic [MAX_LAYERS-1:0][1:0][UC_W-1:0]   clipped,
  input  logic                                   bank_6,
  input  logic [LAYER_W-1:0]                     layers_6,
  input  logic [LAYER_W-1:0]                     layers_12,
  input  logic                                   lane_ok_6,
  input  tdm_cval_t [1:0][MAX_LAYERS-1:0]        r_row,
  input  tdm_cval_t                              y0,

  output logic [1:0][E_W-1:0]                    e
);

  localparam int unsigned SPLIT = 9;
  localparam int unsigned HIGH_W = VAL_W - SPLIT;
  localparam int unsigned PL_W = SPLIT + 1 + UC_W;
  localparam int unsigned PH_W = HIGH_W + UC_W;
  localparam int unsigned CL_W = PL_W + 1;
  localparam int unsigned CH_W = PH_W + 1;
  localparam int unsigned GL_W = CL_W + 2;
  localparam int unsigned GH_W = CH_W + 2;
  localparam int unsigned SL_W = GL_W + 2;
  localparam int unsigned SH_W = GH_W + 2;
  localparam int unsigned EH_W = SH_W + 1;
  localparam int unsigned EH_MAX = 2 ** (E_W - SPLIT - 1) - 1;
  localparam int unsigned GROUP_TERMS = 4;
  localparam int unsigned GROUPS = MAX_LAYERS / GROUP_TERMS;

  typedef logic signed [UC_W-1:0] uc_t;
  typedef logic signed [SPLIT:0] low_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [PL_W-1:0] pl_t;
  typedef logic signed [PH_W-1:0] ph_t;
  typedef logic signed [CL_W-1:0] cl_t;
  typedef logic signed [CH_W-1:0] ch_t;
  typedef logic signed [GL_W-1:0] gl_t;
  typedef logic signed [GH_W-1:0] gh_t;
  typedef logic signed [SL_W-1:0] sl_t;
  typedef logic signed [SH_W-1:0] sh_t;
  typedef logic signed [EH_W-1:0] eh_t;
  typedef logic signed [E_W-1:0] e_t;

  // Every product and sum below keeps R u as a lower part, weight 1, and an upper part, weight
  // 2^SPLIT, so that no carry chain runs over the whole word. R is split into its lower 9 bits,
  // unsigned, and its upper 9 bits, signed.

  // Complex products of one column, lower and upper parts
  cl_t column_low[MAX_LAYERS][2];
  ch_t column_high[MAX_LAYERS][2];

  // Sums over the row and the error
  gl_t group_low_10[GROUPS][2];
  gh_t group_high_10[GROUPS][2];
  tdm_cval_t y0_10;
  sl_t sum_low_11[2];
  sh_t sum_high_11[2];
  logic [SPLIT-1:0] e_low_12[2];
  eh_t e_high_12[2];
  e_t e_13[2];

  for (genvar k = 0; k < MAX_LAYERS; k++) begin : g_column
    if (k >= ROW) begin : g_used
      // Keep the row's own copy of the clipped components. The copies of all rows are equal,
      // and synthesis would otherwise join them into one register that drives every row.
      (* keep *) uc_t u_re_7;
      (* keep *) uc_t u_im_7;
      low_t r_re_low_7;
      low_t r_im_low_7;
      high_t r_re_high_7;
      high_t r_im_high_7;
      pl_t product_low_8[4];
      ph_t product_high_8[4];
      cl_t complex_low_9[2];
      ch_t complex_high_9[2];

      // Stage 7: copy the clipped components and R from the bank
      always_ff @(posedge clk) begin
        if (advance) begin
          u_re_7 <= (ROW < int'(layers_6)) ? uc_t'(clipped[k][0]) : '0;
          u_im_7 <= (ROW < int'(layers_6)) ? uc_t'(clipped[k][1]) : '0;
          r_re_low_7 <= lane_ok_6 ? low_t'({1'b0, r_row[bank_6][k].re[SPLIT-1:0]}) : '0;
          r_im_low_7 <= lane_ok_6 ? low_t'({1'b0, r_row[bank_6][k].im[SPLIT-1:0]}) : '0;
          r_re_high_7 <= lane_ok_6 ? high_t'(r_row[bank_6][k].re[VAL_W-1:SPLIT]) : '0;
          r_im_high_7 <= lane_ok_6 ? high_t'(r_row[bank_6][k].im[VAL_W-1:SPLIT]) : '0;
        end
      end

      // Stage 8: real products of both parts of R and u
      always_ff @(posedge clk) begin
        if (advance) begin
          product_low_8[0] <= pl_t'(r_re_low_7) * pl_t'(u_re_7);
          product_low_8[1] <= pl_t'(r_im_low_7) * pl_t'(u_im_7);
          product_low_8[2] <= pl_t'(r_re_low_7) * pl_t'(u_im_7);
          product_low_8[3] <= pl_t'(r_im_low_7) * pl_t'(u_re_7);
          product_high_8[0] <= ph_t'(r_re_high_7) * ph_t'(u_re_7);
          product_high_8[1] <= ph_t'(r_im_high_7) * ph_t'(u_im_7);
          product_high_8[2] <= ph_t'(r_re_high_7) * ph_t'(u_im_7);
          product_high_8[3] <= ph_t'(r_im_high_7) * ph_t'(u_re_7);
        end
      end

      // Stage 9: complex products
      always_ff @(posedge clk) begin
        if (advance) begin
          complex_low_9[0] <= cl_t'(product_low_8[0]) - cl_t'(product_low_8[1]);
          complex_low_9[1] <= cl_t'(product_low_8[2]) + cl_t'(product_low_8[3]);
          complex_high_9[0] <= ch_t'(product_high_8[0]) - ch_t'(product_high_8[1]);
          complex_high_9[1] <= ch_t'(product_high_8[2]) + ch_t'(product_high_8[3]);
        end
      end

      for (genvar part = 0; part < 2; part++) begin : g_part
        assign column_low[k][part] = complex_low_9[part];
        assign column_high[k][part] = complex_high_9[part];
      end
    end else begin : g_unused
      logic unused_column;

      // Columns left of the row are never read
      assign unused_column = ^{clipped[k], r_row[0][k], r_row[1][k]};

      for (genvar part = 0; part < 2; part++) begin : g_part
        assign column_low[k][part] = '0;
        assign column_high[k][part] = '0;
      end
    end
  end

  // Stage 10: R u over four columns
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int part = 0; part < 2; part++) begin
        for (int group = 0; group < GROUPS; group++) begin
          gl_t low;
          gh_t high;
          low = '0;
          high = '0;
          for (int term = 0; term < GROUP_TERMS; term++) begin
            low = low + gl_t'(column_low[GROUP_TERMS*group+term][part]);
            high = high + gh_t'(column_high[GROUP_TERMS*group+term][part]);
          end
          group_low_10[group][part] <= low;
          group_high_10[group][part] <= high;
        end
      end
    end
  end

  // Stage 10: the row of y0
  always_ff @(posedge clk) begin
    if (advance) begin
      y0_10 <= y0;
    end
  end

  // Stage 11: the row of y0 less R u
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [VAL_W-1:0] y0_part;
        y0_part = (part == 0) ? y0_10.re : y0_10.im;
        sum_low_11[part] <= sl_t'({1'b0, y0_part[SPLIT-1:0]})
                          - sl_t'(group_low_10[0][part]) - sl_t'(group_low_10[1][part]);
        sum_high_11[part] <= sh_t'(high_t'(y0_part[VAL_W-1:SPLIT]))
                           - sh_t'(group_high_10[0][part]) - sh_t'(group_high_10[1][part]);
      end
    end
  end

  // Stage 12: move the carries of the lower part into the upper part
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int part = 0; part < 2; part++) begin
        e_low_12[part] <= sum_low_11[part][SPLIT-1:0];
        e_high_12[part] <= eh_t'(sum_high_11[part]) + eh_t'(sum_low_11[part] >>> SPLIT);
      end
    end
  end

  // Stage 13: error with its saturation. The lower part is never negative, so the bounds
  // fall on the upper part alone.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int part = 0; part < 2; part++) begin
        if (ROW >= int'(layers_12)) begin
          e_13[part] <= '0;
        end else if (e_high_12[part] > eh_t'(EH_MAX)) begin
          e_13[part] <= E_W'(2 ** (E_W - 1) - 1);
        end else if (e_high_12[part] < -eh_t'(EH_MAX + 1)) begin
          e_13[part] <= E_W'(-(2 ** (E_W - 1)));
        end else begin
          e_13[part] <= {e_high_12[part][E_W-SPLIT-1:0], e_low_12[part]};
        end
      end
    end
  end

  assign e[0] = e_13[0];
  assign e[1] = e_13[1];

endmodule
