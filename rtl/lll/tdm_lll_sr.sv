// LLL size-reduction datapath

module tdm_lll_sr
  import tdm_pkg::*;
#(
  parameter  int unsigned WORK_W = 24,
  parameter  int unsigned LANES  = MAX_LAYERS,
  localparam int unsigned MU_W   = 16
) (
  input  logic                              clk,

  input  logic                              load_operand,
  input  logic                              multiply,
  input  logic                              round,
  input  logic                              product,
  input  logic                              sum,
  input  logic                              correct,
  input  logic [2:0]                        row,

  input  logic signed [WORK_W-1:0]          sel_x_re,
  input  logic signed [WORK_W-1:0]          sel_x_im,
  input  logic signed [WORK_W-1:0]          sel_diag,
  input  tdm_rcp_t                          sel_rcp,
  input  logic signed [WORK_W-1:0]          sel_col_w_re [LANES],
  input  logic signed [WORK_W-1:0]          sel_col_w_im [LANES],
  input  logic signed [TENT_W-1:0]          sel_col_t_re [LANES],
  input  logic signed [TENT_W-1:0]          sel_col_t_im [LANES],
  input  logic signed [TENT_W-1:0]          sel_row_ti_re [LANES],
  input  logic signed [TENT_W-1:0]          sel_row_ti_im [LANES],
  input  logic signed [WORK_W-1:0]          sel_tgt_w_re [LANES],
  input  logic signed [WORK_W-1:0]          sel_tgt_w_im [LANES],
  input  logic signed [TENT_W-1:0]          sel_tgt_t_re [LANES],
  input  logic signed [TENT_W-1:0]          sel_tgt_t_im [LANES],
  input  logic signed [TENT_W-1:0]          sel_tgt_ti_re [LANES],
  input  logic signed [TENT_W-1:0]          sel_tgt_ti_im [LANES],

  output logic                              mu_zero,
  output logic                              mu_applied,
  output logic                              overflow,
  output logic                              needs_correction,
  output logic signed [WORK_W-1:0]          new_w_re [LANES],
  output logic signed [WORK_W-1:0]          new_w_im [LANES],
  output logic signed [TENT_W-1:0]          new_t_re [LANES],
  output logic signed [TENT_W-1:0]          new_t_im [LANES],
  output logic signed [TENT_W-1:0]          new_ti_re [LANES],
  output logic signed [TENT_W-1:0]          new_ti_im [LANES]
);

  localparam int unsigned SPLIT = 12;
  localparam int unsigned HIGH_W = WORK_W - SPLIT;
  localparam int unsigned MANT_S_W = RCP_MANT_W + 1;
  localparam int unsigned AMOUNT_W = 6;
  localparam int unsigned COEF_W = WORK_W + MANT_S_W;
  localparam int unsigned BIASED_W = COEF_W + 1;
  localparam int unsigned LIMIT_W = BIASED_W + 1;
  localparam longint MU_MAX = (longint'(1) <<< (MU_W - 1)) - 1;

  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [MU_W-1:0] mu_t;

  // Operand of the coefficient
  work_t x_re;
  work_t x_im;
  work_t diag;
  logic [RCP_MANT_W-1:0] mant;
  logic [AMOUNT_W-1:0] shift;

  // Coefficient products, split at bit 12 of the operand
  logic signed [HIGH_W+MANT_S_W-1:0] coef_high_re;
  logic signed [HIGH_W+MANT_S_W-1:0] coef_high_im;
  logic signed [SPLIT+MANT_S_W:0] coef_low_re;
  logic signed [SPLIT+MANT_S_W:0] coef_low_im;
  logic [AMOUNT_W-1:0] coef_shift;
  logic signed [BIASED_W-1:0] coef_bias;
  logic [LIMIT_W-1:0] coef_limit;
  logic signed [BIASED_W-1:0] biased_re;
  logic signed [BIASED_W-1:0] biased_im;
  mu_t mu_next_re;
  mu_t mu_next_im;

  // Coefficient, and the entry that the correction looks at
  mu_t mu_re;
  mu_t mu_im;
  mu_t mu_corr_re;
  mu_t mu_corr_im;
  mu_t mu_load_re;
  mu_t mu_load_im;
  work_t check_re;
  work_t check_im;

  function automatic mu_t sat_mu(input logic signed [COEF_W-1:0] value);
    if (value > COEF_W'(MU_MAX)) begin
      return MU_W'(MU_MAX);
    end else if (value < -COEF_W'(MU_MAX) - COEF_W'(1)) begin
      return MU_W'(-MU_MAX - 1);
    end
    return value[MU_W-1:0];
  endfunction

  // Correction part: the sign of x when 2|x| is above the diagonal
  function automatic mu_t correction(input work_t value, input work_t limit);
    logic signed [WORK_W:0] twice;
    twice = {value, 1'b0};
    if (twice > (WORK_W + 1)'(limit)) begin
      return MU_W'(1);
    end else if (twice < -(WORK_W + 1)'(limit)) begin
      return -MU_W'(1);
    end
    return '0;
  endfunction

  // Register the operand
  always_ff @(posedge clk) begin
    if (load_operand) begin
      x_re <= sel_x_re;
      x_im <= sel_x_im;
      diag <= sel_diag;
      mant <= sel_rcp.mant;
      shift <= AMOUNT_W'(7'sd31 + sel_rcp.shift);
    end
  end

  // Multiply the operand by the reciprocal in two halves
  always_ff @(posedge clk) begin
    if (multiply) begin
      coef_high_re <= $signed(x_re[WORK_W-1:SPLIT]) * $signed({1'b0, mant});
      coef_high_im <= $signed(x_im[WORK_W-1:SPLIT]) * $signed({1'b0, mant});
      coef_low_re <= $signed({1'b0, x_re[SPLIT-1:0]}) * $signed({1'b0, mant});
      coef_low_im <= $signed({1'b0, x_im[SPLIT-1:0]}) * $signed({1'b0, mant});
      coef_shift <= shift;
      coef_bias <= BIASED_W'(1) <<< (shift - AMOUNT_W'(1));
      coef_limit <= (shift >= AMOUNT_W'(BIASED_W)) ? '1 : LIMIT_W'(1) << shift;
    end
  end

  // Round at the reciprocal's shift, ties up. The zero test compares the biased sum with
  // the registered limit instead of shifting it, to keep the barrel shift off the state
  // decision.
  always_comb begin
    biased_re = (BIASED_W'(coef_high_re) <<< SPLIT) + BIASED_W'(coef_low_re) + coef_bias;
    biased_im = (BIASED_W'(coef_high_im) <<< SPLIT) + BIASED_W'(coef_low_im) + coef_bias;
    mu_next_re = sat_mu(COEF_W'(biased_re >>> coef_shift));
    mu_next_im = sat_mu(COEF_W'(biased_im >>> coef_shift));
    mu_zero = !biased_re[BIASED_W-1] && LIMIT_W'(biased_re) < coef_limit
              && !biased_im[BIASED_W-1] && LIMIT_W'(biased_im) < coef_limit;
  end

  assign mu_corr_re = correction(check_re, diag);
  assign mu_corr_im = correction(check_im, diag);
  assign needs_correction = mu_corr_re != '0 || mu_corr_im != '0;
  assign mu_applied = mu_re != '0 || mu_im != '0;

  // Register the coefficient
  assign mu_load_re = round ? mu_next_re : mu_corr_re;
  assign mu_load_im = round ? mu_next_im : mu_corr_im;

  always_ff @(posedge clk) begin
    if (round || correct) begin
      mu_re <= mu_load_re;
      mu_im <= mu_load_im;
    end
  end

  // Lanes of the update
  work_t sum_w_re [LANES];
  work_t sum_w_im [LANES];
  work_t row_sum_re;
  work_t row_sum_im;
  logic [LANES-1:0] outside;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tdm_lll_sr_lane #(
      .WORK_W (WORK_W)
    ) u_lane (
      .clk           (clk),
      .load_mu       (round || correct),
      .round         (round),
      .apply         (correct && mu_applied),
      .reduce_w      (lane <= int'(row)),
      .product       (product),
      .sum           (sum),
      .mu_re         (mu_load_re),
      .mu_im         (mu_load_im),
      .sel_col_w_re  (sel_col_w_re[lane]),
      .sel_col_w_im  (sel_col_w_im[lane]),
      .sel_col_t_re  (sel_col_t_re[lane]),
      .sel_col_t_im  (sel_col_t_im[lane]),
      .sel_row_ti_re (sel_row_ti_re[lane]),
      .sel_row_ti_im (sel_row_ti_im[lane]),
      .sel_tgt_w_re  (sel_tgt_w_re[lane]),
      .sel_tgt_w_im  (sel_tgt_w_im[lane]),
      .sel_tgt_t_re  (sel_tgt_t_re[lane]),
      .sel_tgt_t_im  (sel_tgt_t_im[lane]),
      .sel_tgt_ti_re (sel_tgt_ti_re[lane]),
      .sel_tgt_ti_im (sel_tgt_ti_im[lane]),
      .sum_w_re      (sum_w_re[lane]),
      .sum_w_im      (sum_w_im[lane]),
      .outside       (outside[lane]),
      .new_w_re      (new_w_re[lane]),
      .new_w_im      (new_w_im[lane]),
      .new_t_re      (new_t_re[lane]),
      .new_t_im      (new_t_im[lane]),
      .new_ti_re     (new_ti_re[lane]),
      .new_ti_im     (new_ti_im[lane])
    );
  end

  // Select the new entry of the row. A reduced lane count keeps lane 0 for the rows above it.
  always_comb begin
    row_sum_re = sum_w_re[0];
    row_sum_im = sum_w_im[0];
    for (int lane = 1; lane < LANES; lane++) begin
      if (int'(row) == lane) begin
        row_sum_re = sum_w_re[lane];
        row_sum_im = sum_w_im[lane];
      end
    end
  end

  // Register the entry that the correction looks at
  always_ff @(posedge clk) begin
    if (sum) begin
      check_re <= row_sum_re;
      check_im <= row_sum_im;
    end else if (round) begin
      check_re <= x_re;
      check_im <= x_im;
    end
  end

  assign overflow = |outside;

endmodule
