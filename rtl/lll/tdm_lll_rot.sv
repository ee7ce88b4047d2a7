// LLL Givens rotation datapath

module tdm_lll_rot
  import tdm_pkg::*;
#(
  parameter  int unsigned WORK_W = 24,
  parameter  int unsigned EXP_W  = 5,
  parameter  int unsigned LANES  = MAX_LAYERS
) (
  input  logic                              clk,

  input  logic                              exchange,
  input  logic                              take_root,
  input  logic                              coef_multiply,
  input  logic                              coef_round,
  input  logic                              load_rows,
  input  logic                              rotate,
  input  logic                              recip_multiply,
  input  logic                              lead_find,

  input  logic signed [WORK_W-1:0]          a_re,
  input  logic signed [WORK_W-1:0]          a_im,
  input  logic signed [WORK_W-1:0]          c_val,
  input  tdm_rcp_t                          rcp_b,
  input  tdm_rcp_t                          rcp_c,
  input  logic [RCP_MANT_W-1:0]             root_mant,
  input  logic [EXP_W-1:0]                  root_exp,
  input  logic [RCP_MANT_W-1:0]             root_norm,

  input  logic signed [WORK_W-1:0]          sel_x_re [LANES],
  input  logic signed [WORK_W-1:0]          sel_x_im [LANES],
  input  logic signed [WORK_W-1:0]          sel_y_re [LANES],
  input  logic signed [WORK_W-1:0]          sel_y_im [LANES],

  output logic signed [WORK_W-1:0]          n_val,
  output tdm_rcp_t                          rcp_top,
  output tdm_rcp_t                          rcp_bottom,
  output logic signed [WORK_W-1:0]          top_re [LANES],
  output logic signed [WORK_W-1:0]          top_im [LANES],
  output logic signed [WORK_W-1:0]          bottom_re [LANES],
  output logic signed [WORK_W-1:0]          bottom_im [LANES]
);

  localparam int unsigned SPLIT = 12;
  localparam int unsigned HIGH_W = WORK_W - SPLIT;
  localparam int unsigned MANT_S_W = RCP_MANT_W + 1;
  localparam int unsigned COEF_PROD_W = WORK_W + MANT_S_W;
  localparam int unsigned G_W = 18;
  localparam int unsigned U_W = 17;
  localparam int unsigned V_W = WORK_W + U_W;
  localparam int unsigned LEAD_W = 6;

  typedef logic signed [G_W-1:0] coef_t;

  // Root of n2 and the product of the two old reciprocals
  logic [2*RCP_MANT_W-1:0] u_prod;
  logic [U_W-1:0] u_val;
  (* keep *) logic [RCP_MANT_W-1:0] mant_n;
  (* keep *) logic [RCP_MANT_W-1:0] mant_a;
  (* keep *) logic [RCP_MANT_W-1:0] mant_c;
  logic [RCP_MANT_W-1:0] root_norm_q;
  logic [EXP_W-1:0] rot_exp;

  // Coefficient products, split at bit 12 of a and c
  logic [2*RCP_MANT_W-1:0] pn;
  logic signed [HIGH_W+MANT_S_W-1:0] pa_re_high;
  logic signed [HIGH_W+MANT_S_W-1:0] pa_im_high;
  logic signed [HIGH_W+MANT_S_W-1:0] pc_high;
  logic signed [SPLIT+MANT_S_W:0] pa_re_low;
  logic signed [SPLIT+MANT_S_W:0] pa_im_low;
  logic signed [SPLIT+MANT_S_W:0] pc_low;
  logic signed [COEF_PROD_W-1:0] coef_bias;
  logic signed [COEF_PROD_W-1:0] pa_re;
  logic signed [COEF_PROD_W-1:0] pa_im;
  logic signed [COEF_PROD_W-1:0] pc;

  // Rotation coefficients of the lanes
  coef_t ga_re_next;
  coef_t ga_im_next;
  coef_t gc_next;

  // Reciprocal of the lower diagonal
  logic [V_W-1:0] v_high;
  logic [V_W-1:0] v_low;
  logic [V_W-1:0] v_prod;
  logic [V_W-1:0] v_sum;
  logic [LEAD_W-1:0] v_lead;
  logic [LEAD_W-1:0] v_lead_next;

  // Old reciprocals, multiplied during the exchange
  always_ff @(posedge clk) begin
    if (exchange) begin
      u_prod <= (2 * RCP_MANT_W)'(rcp_b.mant) * (2 * RCP_MANT_W)'(rcp_c.mant);
    end
  end

  // Take the root, one copy of the mantissa per product. Synthesis keeps the copies.
  always_ff @(posedge clk) begin
    if (take_root) begin
      u_val <= U_W'((u_prod + (2 * RCP_MANT_W)'(1 << 13)) >> 14);
      mant_n <= root_mant;
      mant_a <= root_mant;
      mant_c <= root_mant;
      root_norm_q <= root_norm;
      rot_exp <= root_exp;
    end
  end

  always_ff @(posedge clk) begin
    if (coef_multiply) begin
      pn <= (2 * RCP_MANT_W)'(root_norm_q) * (2 * RCP_MANT_W)'(mant_n);
      pa_re_high <= $signed(a_re[WORK_W-1:SPLIT]) * $signed({1'b0, mant_a});
      pa_im_high <= $signed(a_im[WORK_W-1:SPLIT]) * $signed({1'b0, mant_a});
      pc_high <= $signed(c_val[WORK_W-1:SPLIT]) * $signed({1'b0, mant_c});
      pa_re_low <= $signed({1'b0, a_re[SPLIT-1:0]}) * $signed({1'b0, mant_a});
      pa_im_low <= $signed({1'b0, a_im[SPLIT-1:0]}) * $signed({1'b0, mant_a});
      pc_low <= $signed({1'b0, c_val[SPLIT-1:0]}) * $signed({1'b0, mant_c});
      coef_bias <= COEF_PROD_W'(1) <<< (rot_exp - 2);
    end
  end

  // Sum the halves of the coefficient products
  always_comb begin
    pa_re = (COEF_PROD_W'(pa_re_high) <<< SPLIT) + COEF_PROD_W'(pa_re_low);
    pa_im = (COEF_PROD_W'(pa_im_high) <<< SPLIT) + COEF_PROD_W'(pa_im_low);
    pc = (COEF_PROD_W'(pc_high) <<< SPLIT) + COEF_PROD_W'(pc_low);
  end

  // Round the new diagonal and the coefficients. ga and gc need no saturation, because
  // |a| and c are at most the root of n2 and the root is accurate to 1e-4.
  always_ff @(posedge clk) begin
    if (coef_round) begin
      n_val <= WORK_W'((pn + (2 * RCP_MANT_W)'(1 << (28 - rot_exp))) >> (29 - rot_exp));
    end
  end

  assign ga_re_next = G_W'((pa_re + coef_bias) >>> (rot_exp - 1));
  assign ga_im_next = G_W'((pa_im + coef_bias) >>> (rot_exp - 1));
  assign gc_next = G_W'((pc + coef_bias) >>> (rot_exp - 1));

  // Reciprocals of the new diagonal
  always_ff @(posedge clk) begin
    if (recip_multiply) begin
      v_high <= V_W'(unsigned'(n_val[WORK_W-1:SPLIT])) * V_W'(u_val);
      v_low <= V_W'(unsigned'(n_val[SPLIT-1:0])) * V_W'(u_val);
    end
  end

  assign v_sum = (v_high << SPLIT) + v_low;

  always_comb begin
    v_lead_next = '0;
    for (int bit_index = 0; bit_index < V_W; bit_index++) begin
      if (v_sum[bit_index]) begin
        v_lead_next = LEAD_W'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lead_find) begin
      v_prod <= v_sum;
      v_lead <= v_lead_next;
    end
  end

  always_comb begin
    rcp_top.mant = mant_n;
    rcp_top.shift = RCP_SHIFT_W'(rot_exp) - RCP_SHIFT_W'(16);
    rcp_bottom.mant = RCP_MANT_W'((v_prod + (V_W'(1) << (v_lead - LEAD_W'(15)))) >> (v_lead - LEAD_W'(14)));
    rcp_bottom.shift = RCP_SHIFT_W'(31) + rcp_b.shift + rcp_c.shift - RCP_SHIFT_W'(v_lead);
  end

  // Rotation lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tdm_lll_rot_lane #(
      .WORK_W (WORK_W)
    ) u_lane (
      .clk        (clk),
      .coef_round (coef_round),
      .load_rows  (load_rows),
      .rotate     (rotate),
      .ga_re_next (ga_re_next),
      .ga_im_next (ga_im_next),
      .gc_next    (gc_next),
      .sel_x_re   (sel_x_re[lane]),
      .sel_x_im   (sel_x_im[lane]),
      .sel_y_re   (sel_y_re[lane]),
      .sel_y_im   (sel_y_im[lane]),
      .top_re     (top_re[lane]),
      .top_im     (top_im[lane]),
      .bottom_re  (bottom_re[lane]),
      .bottom_im  (bottom_im[lane])
    );
  end

endmodule
