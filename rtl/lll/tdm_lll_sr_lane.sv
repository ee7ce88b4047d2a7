// LLL size-reduction lane

module tdm_lll_sr_lane
  import tdm_pkg::*;
#(
  parameter  int unsigned WORK_W = 24,
  localparam int unsigned MU_W   = 16
) (
  input  logic                     clk,

  input  logic                     load_mu,
  input  logic                     round,
  input  logic                     apply,
  input  logic                     reduce_w,
  input  logic                     product,
  input  logic                     sum,

  input  logic signed [  MU_W-1:0] mu_re,
  input  logic signed [  MU_W-1:0] mu_im,
  input  logic signed [WORK_W-1:0] sel_col_w_re,
  input  logic signed [WORK_W-1:0] sel_col_w_im,
  input  logic signed [TENT_W-1:0] sel_col_t_re,
  input  logic signed [TENT_W-1:0] sel_col_t_im,
  input  logic signed [TENT_W-1:0] sel_row_ti_re,
  input  logic signed [TENT_W-1:0] sel_row_ti_im,
  input  logic signed [WORK_W-1:0] sel_tgt_w_re,
  input  logic signed [WORK_W-1:0] sel_tgt_w_im,
  input  logic signed [TENT_W-1:0] sel_tgt_t_re,
  input  logic signed [TENT_W-1:0] sel_tgt_t_im,
  input  logic signed [TENT_W-1:0] sel_tgt_ti_re,
  input  logic signed [TENT_W-1:0] sel_tgt_ti_im,

  output logic signed [WORK_W-1:0] sum_w_re,
  output logic signed [WORK_W-1:0] sum_w_im,
  output logic                     outside,
  output logic signed [WORK_W-1:0] new_w_re,
  output logic signed [WORK_W-1:0] new_w_im,
  output logic signed [TENT_W-1:0] new_t_re,
  output logic signed [TENT_W-1:0] new_t_im,
  output logic signed [TENT_W-1:0] new_ti_re,
  output logic signed [TENT_W-1:0] new_ti_im
);

  localparam int unsigned SPLIT = 12;
  localparam int unsigned HIGH_W = WORK_W - SPLIT;
  localparam int unsigned MU_HIGH_W = MU_W + HIGH_W;
  localparam int unsigned MU_LOW_W = MU_W + SPLIT + 1;
  localparam int unsigned MU_SUM_W = MU_W + WORK_W + 1;
  localparam int unsigned MU_HALF = MU_W / 2;
  localparam int unsigned T_HALF_W = MU_HALF + 1 + TENT_W;
  localparam int unsigned T_SUM_W = MU_W + TENT_W + 2;
  localparam longint WORK_MAX = (longint'(1) <<< (WORK_W - 1)) - 1;

  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [MU_W-1:0] mu_t;
  typedef logic signed [TENT_W-1:0] tent_t;
  typedef logic signed [T_HALF_W-1:0] t_half_t;

  // Coefficient, one copy for each pair of products of W, T and T^-1 (index 0 for the real part of
  // the column or row, 1 for the imaginary part). The copies are kept, because synthesis would
  // otherwise merge them back into registers of 32 to 50 loads.
  (* keep *) mu_t mu_w_re [2];
  (* keep *) mu_t mu_w_im [2];
  (* keep *) mu_t mu_t_re [2];
  (* keep *) mu_t mu_t_im [2];
  (* keep *) mu_t mu_ti_re [2];
  (* keep *) mu_t mu_ti_im [2];

  // Column and row operands, one copy for each part of the coefficient (index 0 real, 1 imaginary)
  (* keep *) work_t col_w_re [2];
  (* keep *) work_t col_w_im [2];
  (* keep *) tent_t col_t_re [2];
  (* keep *) tent_t col_t_im [2];
  (* keep *) tent_t row_ti_re [2];
  (* keep *) tent_t row_ti_im [2];
  work_t tgt_w_re;
  work_t tgt_w_im;
  tent_t tgt_t_re;
  tent_t tgt_t_im;
  tent_t tgt_ti_re;
  tent_t tgt_ti_im;

  // Lane products
  logic signed [MU_HIGH_W-1:0] mp_rr_high;
  logic signed [MU_HIGH_W-1:0] mp_ii_high;
  logic signed [MU_HIGH_W-1:0] mp_ri_high;
  logic signed [MU_HIGH_W-1:0] mp_ir_high;
  logic signed [MU_LOW_W-1:0] mp_rr_low;
  logic signed [MU_LOW_W-1:0] mp_ii_low;
  logic signed [MU_LOW_W-1:0] mp_ri_low;
  logic signed [MU_LOW_W-1:0] mp_ir_low;
  t_half_t tp_rr [2];
  t_half_t tp_ii [2];
  t_half_t tp_ri [2];
  t_half_t tp_ir [2];
  t_half_t ip_rr [2];
  t_half_t ip_ii [2];
  t_half_t ip_ri [2];
  t_half_t ip_ir [2];

  // Updated column and row
  logic signed [MU_SUM_W-1:0] ms_re;
  logic signed [MU_SUM_W-1:0] ms_im;
  logic signed [T_SUM_W-1:0] tn_re;
  logic signed [T_SUM_W-1:0] tn_im;
  logic signed [T_SUM_W-1:0] in_re;
  logic signed [T_SUM_W-1:0] in_im;

  function automatic work_t sat_work(input logic signed [MU_SUM_W-1:0] value);
    if (value > MU_SUM_W'(WORK_MAX)) begin
      return WORK_W'(WORK_MAX);
    end else if (value < -MU_SUM_W'(WORK_MAX) - MU_SUM_W'(1)) begin
      return WORK_W'(-WORK_MAX - 1);
    end
    return value[WORK_W-1:0];
  endfunction

  // Product of the coefficient with a T entry from its two halves
  function automatic logic signed [T_SUM_W-1:0] t_term(input t_half_t halves [2]);
    return (T_SUM_W'(halves[1]) <<< MU_HALF) + T_SUM_W'(halves[0]);
  endfunction

  function automatic logic entry_outside(input logic signed [T_SUM_W-1:0] value);
    return value > T_SUM_W'(127) || value < -T_SUM_W'(128);
  endfunction

  // Register the coefficient and the operands of the update
  always_ff @(posedge clk) begin
    if (load_mu) begin
      for (int part = 0; part < 2; part++) begin
        mu_w_re[part] <= mu_re;
        mu_w_im[part] <= mu_im;
        mu_t_re[part] <= mu_re;
        mu_t_im[part] <= mu_im;
        mu_ti_re[part] <= mu_re;
        mu_ti_im[part] <= mu_im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (round) begin
      for (int part = 0; part < 2; part++) begin
        col_w_re[part] <= sel_col_w_re;
        col_w_im[part] <= sel_col_w_im;
        col_t_re[part] <= sel_col_t_re;
        col_t_im[part] <= sel_col_t_im;
        row_ti_re[part] <= sel_row_ti_re;
        row_ti_im[part] <= sel_row_ti_im;
      end
    end
  end

  // Keep the target column current, so that a correction starts from the updated values
  always_ff @(posedge clk) begin
    if (round) begin
      tgt_w_re <= sel_tgt_w_re;
      tgt_w_im <= sel_tgt_w_im;
      tgt_t_re <= sel_tgt_t_re;
      tgt_t_im <= sel_tgt_t_im;
      tgt_ti_re <= sel_tgt_ti_re;
      tgt_ti_im <= sel_tgt_ti_im;
    end else if (apply) begin
      if (reduce_w) begin
        tgt_w_re <= new_w_re;
        tgt_w_im <= new_w_im;
      end
      tgt_t_re <= new_t_re;
      tgt_t_im <= new_t_im;
      tgt_ti_re <= new_ti_re;
      tgt_ti_im <= new_ti_im;
    end
  end

  // Lane products
  always_ff @(posedge clk) begin
    if (product) begin
      mp_rr_high <= mu_w_re[0] * $signed(col_w_re[0][WORK_W-1:SPLIT]);
      mp_ii_high <= mu_w_im[1] * $signed(col_w_im[1][WORK_W-1:SPLIT]);
      mp_ri_high <= mu_w_re[1] * $signed(col_w_im[0][WORK_W-1:SPLIT]);
      mp_ir_high <= mu_w_im[0] * $signed(col_w_re[1][WORK_W-1:SPLIT]);
      mp_rr_low <= mu_w_re[0] * $signed({1'b0, col_w_re[0][SPLIT-1:0]});
      mp_ii_low <= mu_w_im[1] * $signed({1'b0, col_w_im[1][SPLIT-1:0]});
      mp_ri_low <= mu_w_re[1] * $signed({1'b0, col_w_im[0][SPLIT-1:0]});
      mp_ir_low <= mu_w_im[0] * $signed({1'b0, col_w_re[1][SPLIT-1:0]});
      tp_rr[0] <= $signed({1'b0, mu_t_re[0][MU_HALF-1:0]}) * col_t_re[0];
      tp_ii[0] <= $signed({1'b0, mu_t_im[1][MU_HALF-1:0]}) * col_t_im[1];
      tp_ri[0] <= $signed({1'b0, mu_t_re[1][MU_HALF-1:0]}) * col_t_im[0];
      tp_ir[0] <= $signed({1'b0, mu_t_im[0][MU_HALF-1:0]}) * col_t_re[1];
      ip_rr[0] <= $signed({1'b0, mu_ti_re[0][MU_HALF-1:0]}) * row_ti_re[0];
      ip_ii[0] <= $signed({1'b0, mu_ti_im[1][MU_HALF-1:0]}) * row_ti_im[1];
      ip_ri[0] <= $signed({1'b0, mu_ti_re[1][MU_HALF-1:0]}) * row_ti_im[0];
      ip_ir[0] <= $signed({1'b0, mu_ti_im[0][MU_HALF-1:0]}) * row_ti_re[1];
      tp_rr[1] <= $signed(mu_t_re[0][MU_W-1:MU_HALF]) * col_t_re[0];
      tp_ii[1] <= $signed(mu_t_im[1][MU_W-1:MU_HALF]) * col_t_im[1];
      tp_ri[1] <= $signed(mu_t_re[1][MU_W-1:MU_HALF]) * col_t_im[0];
      tp_ir[1] <= $signed(mu_t_im[0][MU_W-1:MU_HALF]) * col_t_re[1];
      ip_rr[1] <= $signed(mu_ti_re[0][MU_W-1:MU_HALF]) * row_ti_re[0];
      ip_ii[1] <= $signed(mu_ti_im[1][MU_W-1:MU_HALF]) * row_ti_im[1];
      ip_ri[1] <= $signed(mu_ti_re[1][MU_W-1:MU_HALF]) * row_ti_im[0];
      ip_ir[1] <= $signed(mu_ti_im[0][MU_W-1:MU_HALF]) * row_ti_re[1];
    end
  end

  // Sum the halves into the new entry of W
  always_comb begin
    ms_re = MU_SUM_W'(tgt_w_re)
            - ((MU_SUM_W'(mp_rr_high) <<< SPLIT) + MU_SUM_W'(mp_rr_low))
            + ((MU_SUM_W'(mp_ii_high) <<< SPLIT) + MU_SUM_W'(mp_ii_low));
    ms_im = MU_SUM_W'(tgt_w_im)
            - ((MU_SUM_W'(mp_ri_high) <<< SPLIT) + MU_SUM_W'(mp_ri_low))
            - ((MU_SUM_W'(mp_ir_high) <<< SPLIT) + MU_SUM_W'(mp_ir_low));
  end

  assign sum_w_re = sat_work(ms_re);
  assign sum_w_im = sat_work(ms_im);

  // Register the new values
  always_ff @(posedge clk) begin
    if (sum) begin
      new_w_re <= sum_w_re;
      new_w_im <= sum_w_im;
      tn_re <= T_SUM_W'(tgt_t_re) - t_term(tp_rr) + t_term(tp_ii);
      tn_im <= T_SUM_W'(tgt_t_im) - t_term(tp_ri) - t_term(tp_ir);
      in_re <= T_SUM_W'(tgt_ti_re) + t_term(ip_rr) - t_term(ip_ii);
      in_im <= T_SUM_W'(tgt_ti_im) + t_term(ip_ri) + t_term(ip_ir);
    end
  end

  // Overflow of T or T^-1
  assign outside = entry_outside(tn_re) || entry_outside(tn_im) || entry_outside(in_re) || entry_outside(in_im);

  assign new_t_re = TENT_W'(tn_re);
  assign new_t_im = TENT_W'(tn_im);
  assign new_ti_re = TENT_W'(in_re);
  assign new_ti_im = TENT_W'(in_im);

endmodule
