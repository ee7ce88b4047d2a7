// LLL Givens rotation lane

module tdm_lll_rot_lane
  import tdm_pkg::*;
#(
  parameter  int unsigned WORK_W = 24,
  localparam int unsigned G_W    = 18
) (
  input  logic                     clk,

  input  logic                     coef_round,
  input  logic                     load_rows,
  input  logic                     rotate,

  input  logic signed [   G_W-1:0] ga_re_next,
  input  logic signed [   G_W-1:0] ga_im_next,
  input  logic signed [   G_W-1:0] gc_next,
  input  logic signed [WORK_W-1:0] sel_x_re,
  input  logic signed [WORK_W-1:0] sel_x_im,
  input  logic signed [WORK_W-1:0] sel_y_re,
  input  logic signed [WORK_W-1:0] sel_y_im,

  output logic signed [WORK_W-1:0] top_re,
  output logic signed [WORK_W-1:0] top_im,
  output logic signed [WORK_W-1:0] bottom_re,
  output logic signed [WORK_W-1:0] bottom_im
);

  localparam int unsigned SPLIT = 12;
  localparam int unsigned HIGH_W = WORK_W - SPLIT;
  localparam int unsigned ROT_HIGH_W = G_W + HIGH_W;
  localparam int unsigned ROT_LOW_W = G_W + SPLIT + 1;
  localparam int unsigned ROT_SUM_W = G_W + WORK_W + 2;
  localparam int unsigned TERMS = 12;
  localparam longint WORK_MAX = (longint'(1) <<< (WORK_W - 1)) - 1;

  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [G_W-1:0] coef_t;

  // Rotation coefficients, one copy per row operand (x.re, x.im, y.re and y.im), kept apart from
  // each other and from the copies of the other lanes in synthesis
  (* keep *) coef_t ga_re [4];
  (* keep *) coef_t ga_im [4];
  (* keep *) coef_t gc [4];

  // One copy of each row operand per coefficient (ga.re, ga.im and gc)
  (* keep *) work_t rot_x_re [3];
  (* keep *) work_t rot_x_im [3];
  (* keep *) work_t rot_y_re [3];
  (* keep *) work_t rot_y_im [3];
  logic signed [ROT_HIGH_W-1:0] rp_high [TERMS];
  logic signed [ROT_LOW_W-1:0] rp_low [TERMS];

  function automatic work_t sat_work(input logic signed [ROT_SUM_W+1:0] value);
    if (value > (ROT_SUM_W + 2)'(WORK_MAX)) begin
      return WORK_W'(WORK_MAX);
    end else if (value < -(ROT_SUM_W + 2)'(WORK_MAX) - (ROT_SUM_W + 2)'(1)) begin
      return WORK_W'(-WORK_MAX - 1);
    end
    return value[WORK_W-1:0];
  endfunction

  // Term of a rotated value from its two halves
  function automatic logic signed [ROT_SUM_W+1:0] term(input logic signed [ROT_HIGH_W-1:0] high,
                                                     input logic signed [ROT_LOW_W-1:0] low);
    return ((ROT_SUM_W + 2)'(high) <<< SPLIT) + (ROT_SUM_W + 2)'(low);
  endfunction

  function automatic work_t rounded(input logic signed [ROT_SUM_W+1:0] value);
    return sat_work((value + (ROT_SUM_W + 2)'(1 << 15)) >>> 16);
  endfunction

  // Register the coefficients
  always_ff @(posedge clk) begin
    if (coef_round) begin
      for (int copy = 0; copy < 4; copy++) begin
        ga_re[copy] <= ga_re_next;
        ga_im[copy] <= ga_im_next;
        gc[copy] <= gc_next;
      end
    end
  end

  // Rows to rotate
  always_ff @(posedge clk) begin
    if (load_rows) begin
      for (int copy = 0; copy < 3; copy++) begin
        rot_x_re[copy] <= sel_x_re;
        rot_x_im[copy] <= sel_x_im;
        rot_y_re[copy] <= sel_y_re;
        rot_y_im[copy] <= sel_y_im;
      end
    end
  end

  // Rotation products, each split at bit 12 of the row operand
  always_ff @(posedge clk) begin
    if (rotate) begin
      rp_high[0] <= ga_re[0] * $signed(rot_x_re[0][WORK_W-1:SPLIT]);
      rp_high[1] <= ga_im[1] * $signed(rot_x_im[1][WORK_W-1:SPLIT]);
      rp_high[2] <= ga_re[1] * $signed(rot_x_im[0][WORK_W-1:SPLIT]);
      rp_high[3] <= ga_im[0] * $signed(rot_x_re[1][WORK_W-1:SPLIT]);
      rp_high[4] <= gc[2] * $signed(rot_y_re[2][WORK_W-1:SPLIT]);
      rp_high[5] <= gc[3] * $signed(rot_y_im[2][WORK_W-1:SPLIT]);
      rp_high[6] <= gc[0] * $signed(rot_x_re[2][WORK_W-1:SPLIT]);
      rp_high[7] <= gc[1] * $signed(rot_x_im[2][WORK_W-1:SPLIT]);
      rp_high[8] <= ga_re[2] * $signed(rot_y_re[0][WORK_W-1:SPLIT]);
      rp_high[9] <= ga_im[3] * $signed(rot_y_im[1][WORK_W-1:SPLIT]);
      rp_high[10] <= ga_re[3] * $signed(rot_y_im[0][WORK_W-1:SPLIT]);
      rp_high[11] <= ga_im[2] * $signed(rot_y_re[1][WORK_W-1:SPLIT]);
      rp_low[0] <= ga_re[0] * $signed({1'b0, rot_x_re[0][SPLIT-1:0]});
      rp_low[1] <= ga_im[1] * $signed({1'b0, rot_x_im[1][SPLIT-1:0]});
      rp_low[2] <= ga_re[1] * $signed({1'b0, rot_x_im[0][SPLIT-1:0]});
      rp_low[3] <= ga_im[0] * $signed({1'b0, rot_x_re[1][SPLIT-1:0]});
      rp_low[4] <= gc[2] * $signed({1'b0, rot_y_re[2][SPLIT-1:0]});
      rp_low[5] <= gc[3] * $signed({1'b0, rot_y_im[2][SPLIT-1:0]});
      rp_low[6] <= gc[0] * $signed({1'b0, rot_x_re[2][SPLIT-1:0]});
      rp_low[7] <= gc[1] * $signed({1'b0, rot_x_im[2][SPLIT-1:0]});
      rp_low[8] <= ga_re[2] * $signed({1'b0, rot_y_re[0][SPLIT-1:0]});
      rp_low[9] <= ga_im[3] * $signed({1'b0, rot_y_im[1][SPLIT-1:0]});
      rp_low[10] <= ga_re[3] * $signed({1'b0, rot_y_im[0][SPLIT-1:0]});
      rp_low[11] <= ga_im[2] * $signed({1'b0, rot_y_re[1][SPLIT-1:0]});
    end
  end

  // Rotated entries
  always_comb begin
    top_re = rounded(term(rp_high[0], rp_low[0]) + term(rp_high[1], rp_low[1]) + term(rp_high[4], rp_low[4]));
    top_im = rounded(term(rp_high[2], rp_low[2]) - term(rp_high[3], rp_low[3]) + term(rp_high[5], rp_low[5]));
    bottom_re = rounded(term(rp_high[6], rp_low[6]) - term(rp_high[8], rp_low[8])
                        + term(rp_high[9], rp_low[9]));
    bottom_im = rounded(term(rp_high[7], rp_low[7]) - term(rp_high[10], rp_low[10])
                        - term(rp_high[11], rp_low[11]));
  end

endmodule
