// LLL size-reduction datapath

module tdm_lll_sr
  import tdm_pkg::*;
#(
  parameter  int unsigned WORK_W = 24,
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
  input  logic signed [WORK_W-1:0]          sel_col_w_re [MAX_LAYERS],
  input  logic signed [WORK_W-1:0]          sel_col_w_im [MAX_LAYERS],
  input  logic signed [TENT_W-1:0]          sel_col_t_re [MAX_LAYERS],
  input  logic signed [TENT_W-1:0]          sel_col_t_im [MAX_LAYERS],
  input  logic signed [TENT_W-1:0]          sel_row_ti_re [MAX_LAYERS],
  input  logic signed [TENT_W-1:0]          sel_row_ti_im [MAX_LAYERS],
  input  logic signed [WORK_W-1:0]          sel_tgt_w_re [MAX_LAYERS],
  input  logic signed [WORK_W-1:0]          sel_tgt_w_im [MAX_LAYERS],
  input  logic signed [TENT_W-1:0]          sel_tgt_t_re [MAX_LAYERS],
  input  logic signed [TENT_W-1:0]          sel_tgt_t_im [MAX_LAYERS],
  input  logic signed [TENT_W-1:0]          sel_tgt_ti_re [MAX_LAYERS],
  input  logic signed [TENT_W-1:0]          sel_tgt_ti_im [MAX_LAYERS],

  output logic                              mu_zero,
  output logic                              mu_applied,
  output logic                              overflow,
  output logic                              needs_correction,
  output logic signed [WORK_W-1:0]          new_w_re [MAX_LAYERS],
  output logic signed [WORK_W-1:0]          new_w_im [MAX_LAYERS],
  output logic signed [TENT_W-1:0]          new_t_re [MAX_LAYERS],
  output logic signed [TENT_W-1:0]          new_t_im [MAX_LAYERS],
  output logic signed [TENT_W-1:0]          new_ti_re [MAX_LAYERS],
  output logic signed [TENT_W-1:0]          new_ti_im [MAX_LAYERS]
);

  localparam int unsigned SPLIT = 12;
  localparam int unsigned HIGH_W = WORK_W - SPLIT;
  localparam int unsigned MANT_S_W = RCP_MANT_W + 1;
  localparam int unsigned AMOUNT_W = 6;
  localparam int unsigned COEF_W = WORK_W + MANT_S_W;
  localparam int unsigned BIASED_W = COEF_W + 1;
  localparam int unsigned LIMIT_W = BIASED_W + 1;
  localparam int unsigned MU_HIGH_W = MU_W + HIGH_W;
  localparam int unsigned MU_LOW_W = MU_W + SPLIT + 1;
  localparam int unsigned MU_SUM_W = MU_W + WORK_W + 1;
  localparam int unsigned MU_HALF = MU_W / 2;
  localparam int unsigned T_HALF_W = MU_HALF + 1 + TENT_W;
  localparam int unsigned T_SUM_W = MU_W + TENT_W + 2;
  localparam longint WORK_MAX = (longint'(1) <<< (WORK_W - 1)) - 1;
  localparam longint MU_MAX = (longint'(1) <<< (MU_W - 1)) - 1;

  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [MU_W-1:0] mu_t;
  typedef logic signed [TENT_W-1:0] tent_t;
  typedef logic signed [T_HALF_W-1:0] t_half_t;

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

  // Coefficient, one copy per lane for the W products and one for the T products. The
  // copies are kept, because synthesis would otherwise merge them back into one register.
  mu_t mu_re;
  mu_t mu_im;
  (* keep *) mu_t mu_w_re [MAX_LAYERS];
  (* keep *) mu_t mu_w_im [MAX_LAYERS];
  (* keep *) mu_t mu_t_re [MAX_LAYERS];
  (* keep *) mu_t mu_t_im [MAX_LAYERS];
  mu_t mu_corr_re;
  mu_t mu_corr_im;

  // Column operands
  work_t col_w_re [MAX_LAYERS];
  work_t col_w_im [MAX_LAYERS];
  tent_t col_t_re [MAX_LAYERS];
  tent_t col_t_im [MAX_LAYERS];
  tent_t row_ti_re [MAX_LAYERS];
  tent_t row_ti_im [MAX_LAYERS];
  work_t tgt_w_re [MAX_LAYERS];
  work_t tgt_w_im [MAX_LAYERS];
  tent_t tgt_t_re [MAX_LAYERS];
  tent_t tgt_t_im [MAX_LAYERS];
  tent_t tgt_ti_re [MAX_LAYERS];
  tent_t tgt_ti_im [MAX_LAYERS];

  // Lane products
  logic signed [MU_HIGH_W-1:0] mp_rr_high [MAX_LAYERS];
  logic signed [MU_HIGH_W-1:0] mp_ii_high [MAX_LAYERS];
  logic signed [MU_HIGH_W-1:0] mp_ri_high [MAX_LAYERS];
  logic signed [MU_HIGH_W-1:0] mp_ir_high [MAX_LAYERS];
  logic signed [MU_LOW_W-1:0] mp_rr_low [MAX_LAYERS];
  logic signed [MU_LOW_W-1:0] mp_ii_low [MAX_LAYERS];
  logic signed [MU_LOW_W-1:0] mp_ri_low [MAX_LAYERS];
  logic signed [MU_LOW_W-1:0] mp_ir_low [MAX_LAYERS];
  t_half_t tp_rr [MAX_LAYERS][2];
  t_half_t tp_ii [MAX_LAYERS][2];
  t_half_t tp_ri [MAX_LAYERS][2];
  t_half_t tp_ir [MAX_LAYERS][2];
  t_half_t ip_rr [MAX_LAYERS][2];
  t_half_t ip_ii [MAX_LAYERS][2];
  t_half_t ip_ri [MAX_LAYERS][2];
  t_half_t ip_ir [MAX_LAYERS][2];

  // Updated column and row
  logic signed [MU_SUM_W-1:0] ms_re [MAX_LAYERS];
  logic signed [MU_SUM_W-1:0] ms_im [MAX_LAYERS];
  work_t upd_w_re [MAX_LAYERS];
  work_t upd_w_im [MAX_LAYERS];
  logic signed [T_SUM_W-1:0] tn_re [MAX_LAYERS];
  logic signed [T_SUM_W-1:0] tn_im [MAX_LAYERS];
  logic signed [T_SUM_W-1:0] in_re [MAX_LAYERS];
  logic signed [T_SUM_W-1:0] in_im [MAX_LAYERS];
  work_t check_re;
  work_t check_im;

  function automatic work_t sat_work(input logic signed [MU_SUM_W-1:0] value);
    if (value > MU_SUM_W'(WORK_MAX)) begin
      return WORK_W'(WORK_MAX);
    end else if (value < -MU_SUM_W'(WORK_MAX) - MU_SUM_W'(1)) begin
      return WORK_W'(-WORK_MAX - 1);
    end
    return value[WORK_W-1:0];
  endfunction

  function automatic mu_t sat_mu(input logic signed [COEF_W-1:0] value);
    if (value > COEF_W'(MU_MAX)) begin
      return MU_W'(MU_MAX);
    end else if (value < -COEF_W'(MU_MAX) - COEF_W'(1)) begin
      return MU_W'(-MU_MAX - 1);
    end
    return value[MU_W-1:0];
  endfunction

  // Product of the coefficient with a T entry from its two halves
  function automatic logic signed [T_SUM_W-1:0] t_term(input t_half_t halves [2]);
    return (T_SUM_W'(halves[1]) <<< MU_HALF) + T_SUM_W'(halves[0]);
  endfunction

  function automatic logic entry_outside(input logic signed [T_SUM_W-1:0] value);
    return value > T_SUM_W'(127) || value < -T_SUM_W'(128);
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

  // Register the coefficient and the operands of the update
  always_ff @(posedge clk) begin
    if (round || correct) begin
      mu_re <= round ? mu_next_re : mu_corr_re;
      mu_im <= round ? mu_next_im : mu_corr_im;
      for (int lane = 0; lane < MAX_LAYERS; lane++) begin
        mu_w_re[lane] <= round ? mu_next_re : mu_corr_re;
        mu_w_im[lane] <= round ? mu_next_im : mu_corr_im;
        mu_t_re[lane] <= round ? mu_next_re : mu_corr_re;
        mu_t_im[lane] <= round ? mu_next_im : mu_corr_im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (round) begin
      for (int lane = 0; lane < MAX_LAYERS; lane++) begin
        col_w_re[lane] <= sel_col_w_re[lane];
        col_w_im[lane] <= sel_col_w_im[lane];
        col_t_re[lane] <= sel_col_t_re[lane];
        col_t_im[lane] <= sel_col_t_im[lane];
        row_ti_re[lane] <= sel_row_ti_re[lane];
        row_ti_im[lane] <= sel_row_ti_im[lane];
      end
    end
  end

  // Keep the target column current, so that a correction starts from the updated values
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < MAX_LAYERS; lane++) begin
      if (round) begin
        tgt_w_re[lane] <= sel_tgt_w_re[lane];
        tgt_w_im[lane] <= sel_tgt_w_im[lane];
        tgt_t_re[lane] <= sel_tgt_t_re[lane];
        tgt_t_im[lane] <= sel_tgt_t_im[lane];
        tgt_ti_re[lane] <= sel_tgt_ti_re[lane];
        tgt_ti_im[lane] <= sel_tgt_ti_im[lane];
      end else if (correct && mu_applied) begin
        if (lane <= int'(row)) begin
          tgt_w_re[lane] <= upd_w_re[lane];
          tgt_w_im[lane] <= upd_w_im[lane];
        end
        tgt_t_re[lane] <= new_t_re[lane];
        tgt_t_im[lane] <= new_t_im[lane];
        tgt_ti_re[lane] <= new_ti_re[lane];
        tgt_ti_im[lane] <= new_ti_im[lane];
      end
    end
  end

  // Lane products
  always_ff @(posedge clk) begin
    if (product) begin
      for (int lane = 0; lane < MAX_LAYERS; lane++) begin
        mp_rr_high[lane] <= mu_w_re[lane] * $signed(col_w_re[lane][WORK_W-1:SPLIT]);
        mp_ii_high[lane] <= mu_w_im[lane] * $signed(col_w_im[lane][WORK_W-1:SPLIT]);
        mp_ri_high[lane] <= mu_w_re[lane] * $signed(col_w_im[lane][WORK_W-1:SPLIT]);
        mp_ir_high[lane] <= mu_w_im[lane] * $signed(col_w_re[lane][WORK_W-1:SPLIT]);
        mp_rr_low[lane] <= mu_w_re[lane] * $signed({1'b0, col_w_re[lane][SPLIT-1:0]});
        mp_ii_low[lane] <= mu_w_im[lane] * $signed({1'b0, col_w_im[lane][SPLIT-1:0]});
        mp_ri_low[lane] <= mu_w_re[lane] * $signed({1'b0, col_w_im[lane][SPLIT-1:0]});
        mp_ir_low[lane] <= mu_w_im[lane] * $signed({1'b0, col_w_re[lane][SPLIT-1:0]});
        tp_rr[lane][0] <= $signed({1'b0, mu_t_re[lane][MU_HALF-1:0]}) * col_t_re[lane];
        tp_ii[lane][0] <= $signed({1'b0, mu_t_im[lane][MU_HALF-1:0]}) * col_t_im[lane];
        tp_ri[lane][0] <= $signed({1'b0, mu_t_re[lane][MU_HALF-1:0]}) * col_t_im[lane];
        tp_ir[lane][0] <= $signed({1'b0, mu_t_im[lane][MU_HALF-1:0]}) * col_t_re[lane];
        ip_rr[lane][0] <= $signed({1'b0, mu_t_re[lane][MU_HALF-1:0]}) * row_ti_re[lane];
        ip_ii[lane][0] <= $signed({1'b0, mu_t_im[lane][MU_HALF-1:0]}) * row_ti_im[lane];
        ip_ri[lane][0] <= $signed({1'b0, mu_t_re[lane][MU_HALF-1:0]}) * row_ti_im[lane];
        ip_ir[lane][0] <= $signed({1'b0, mu_t_im[lane][MU_HALF-1:0]}) * row_ti_re[lane];
        tp_rr[lane][1] <= $signed(mu_t_re[lane][MU_W-1:MU_HALF]) * col_t_re[lane];
        tp_ii[lane][1] <= $signed(mu_t_im[lane][MU_W-1:MU_HALF]) * col_t_im[lane];
        tp_ri[lane][1] <= $signed(mu_t_re[lane][MU_W-1:MU_HALF]) * col_t_im[lane];
        tp_ir[lane][1] <= $signed(mu_t_im[lane][MU_W-1:MU_HALF]) * col_t_re[lane];
        ip_rr[lane][1] <= $signed(mu_t_re[lane][MU_W-1:MU_HALF]) * row_ti_re[lane];
        ip_ii[lane][1] <= $signed(mu_t_im[lane][MU_W-1:MU_HALF]) * row_ti_im[lane];
        ip_ri[lane][1] <= $signed(mu_t_re[lane][MU_W-1:MU_HALF]) * row_ti_im[lane];
        ip_ir[lane][1] <= $signed(mu_t_im[lane][MU_W-1:MU_HALF]) * row_ti_re[lane];
      end
    end
  end

  // Sum the halves into the new column of W
  always_comb begin
    for (int lane = 0; lane < MAX_LAYERS; lane++) begin
      ms_re[lane] = MU_SUM_W'(tgt_w_re[lane])
                    - ((MU_SUM_W'(mp_rr_high[lane]) <<< SPLIT) + MU_SUM_W'(mp_rr_low[lane]))
                    + ((MU_SUM_W'(mp_ii_high[lane]) <<< SPLIT) + MU_SUM_W'(mp_ii_low[lane]));
      ms_im[lane] = MU_SUM_W'(tgt_w_im[lane])
                    - ((MU_SUM_W'(mp_ri_high[lane]) <<< SPLIT) + MU_SUM_W'(mp_ri_low[lane]))
                    - ((MU_SUM_W'(mp_ir_high[lane]) <<< SPLIT) + MU_SUM_W'(mp_ir_low[lane]));
    end
  end

  // Register the new values and the entry that the correction looks at
  always_ff @(posedge clk) begin
    if (sum) begin
      for (int lane = 0; lane < MAX_LAYERS; lane++) begin
        upd_w_re[lane] <= sat_work(ms_re[lane]);
        upd_w_im[lane] <= sat_work(ms_im[lane]);
        tn_re[lane] <= T_SUM_W'(tgt_t_re[lane]) - t_term(tp_rr[lane]) + t_term(tp_ii[lane]);
        tn_im[lane] <= T_SUM_W'(tgt_t_im[lane]) - t_term(tp_ri[lane]) - t_term(tp_ir[lane]);
        in_re[lane] <= T_SUM_W'(tgt_ti_re[lane]) + t_term(ip_rr[lane]) - t_term(ip_ii[lane]);
        in_im[lane] <= T_SUM_W'(tgt_ti_im[lane]) + t_term(ip_ri[lane]) + t_term(ip_ir[lane]);
      end
      check_re <= sat_work(ms_re[row]);
      check_im <= sat_work(ms_im[row]);
    end else if (round) begin
      check_re <= x_re;
      check_im <= x_im;
    end
  end

  // Overflow of T or T^-1
  always_comb begin
    overflow = 1'b0;
    for (int lane = 0; lane < MAX_LAYERS; lane++) begin
      if (entry_outside(tn_re[lane]) || entry_outside(tn_im[lane]) || entry_outside(in_re[lane])
          || entry_outside(in_im[lane])) begin
        overflow = 1'b1;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < MAX_LAYERS; lane++) begin
      new_w_re[lane] = upd_w_re[lane];
      new_w_im[lane] = upd_w_im[lane];
      new_t_re[lane] = TENT_W'(tn_re[lane]);
      new_t_im[lane] = TENT_W'(tn_im[lane]);
      new_ti_re[lane] = TENT_W'(in_re[lane]);
      new_ti_im[lane] = TENT_W'(in_im[lane]);
    end
  end

endmodule
