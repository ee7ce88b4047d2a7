// LLL size reduction at a reduced lane count, for layout

module tdm_lll_sr_layout
  import tdm_pkg::*;
#(
  parameter  int unsigned LANES  = 2,
  localparam int unsigned WORK_W = 24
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
  input  logic [LANES-1:0][WORK_W-1:0]      sel_col_w_re,
  input  logic [LANES-1:0][WORK_W-1:0]      sel_col_w_im,
  input  logic [LANES-1:0][TENT_W-1:0]      sel_col_t_re,
  input  logic [LANES-1:0][TENT_W-1:0]      sel_col_t_im,
  input  logic [LANES-1:0][TENT_W-1:0]      sel_row_ti_re,
  input  logic [LANES-1:0][TENT_W-1:0]      sel_row_ti_im,
  input  logic [LANES-1:0][WORK_W-1:0]      sel_tgt_w_re,
  input  logic [LANES-1:0][WORK_W-1:0]      sel_tgt_w_im,
  input  logic [LANES-1:0][TENT_W-1:0]      sel_tgt_t_re,
  input  logic [LANES-1:0][TENT_W-1:0]      sel_tgt_t_im,
  input  logic [LANES-1:0][TENT_W-1:0]      sel_tgt_ti_re,
  input  logic [LANES-1:0][TENT_W-1:0]      sel_tgt_ti_im,
  output logic                              mu_zero,
  output logic                              mu_applied,
  output logic                              overflow,
  output logic                              needs_correction,
  output logic [LANES-1:0][WORK_W-1:0]      new_w_re,
  output logic [LANES-1:0][WORK_W-1:0]      new_w_im,
  output logic [LANES-1:0][TENT_W-1:0]      new_t_re,
  output logic [LANES-1:0][TENT_W-1:0]      new_t_im,
  output logic [LANES-1:0][TENT_W-1:0]      new_ti_re,
  output logic [LANES-1:0][TENT_W-1:0]      new_ti_im
);

  logic signed [WORK_W-1:0] lane_col_w_re [LANES];
  logic signed [WORK_W-1:0] lane_col_w_im [LANES];
  logic signed [TENT_W-1:0] lane_col_t_re [LANES];
  logic signed [TENT_W-1:0] lane_col_t_im [LANES];
  logic signed [TENT_W-1:0] lane_row_ti_re [LANES];
  logic signed [TENT_W-1:0] lane_row_ti_im [LANES];
  logic signed [WORK_W-1:0] lane_tgt_w_re [LANES];
  logic signed [WORK_W-1:0] lane_tgt_w_im [LANES];
  logic signed [TENT_W-1:0] lane_tgt_t_re [LANES];
  logic signed [TENT_W-1:0] lane_tgt_t_im [LANES];
  logic signed [TENT_W-1:0] lane_tgt_ti_re [LANES];
  logic signed [TENT_W-1:0] lane_tgt_ti_im [LANES];
  logic signed [WORK_W-1:0] lane_new_w_re [LANES];
  logic signed [WORK_W-1:0] lane_new_w_im [LANES];
  logic signed [TENT_W-1:0] lane_new_t_re [LANES];
  logic signed [TENT_W-1:0] lane_new_t_im [LANES];
  logic signed [TENT_W-1:0] lane_new_ti_re [LANES];
  logic signed [TENT_W-1:0] lane_new_ti_im [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_col_w_re[lane] = sel_col_w_re[lane];
    assign lane_col_w_im[lane] = sel_col_w_im[lane];
    assign lane_col_t_re[lane] = sel_col_t_re[lane];
    assign lane_col_t_im[lane] = sel_col_t_im[lane];
    assign lane_row_ti_re[lane] = sel_row_ti_re[lane];
    assign lane_row_ti_im[lane] = sel_row_ti_im[lane];
    assign lane_tgt_w_re[lane] = sel_tgt_w_re[lane];
    assign lane_tgt_w_im[lane] = sel_tgt_w_im[lane];
    assign lane_tgt_t_re[lane] = sel_tgt_t_re[lane];
    assign lane_tgt_t_im[lane] = sel_tgt_t_im[lane];
    assign lane_tgt_ti_re[lane] = sel_tgt_ti_re[lane];
    assign lane_tgt_ti_im[lane] = sel_tgt_ti_im[lane];
    assign new_w_re[lane] = lane_new_w_re[lane];
    assign new_w_im[lane] = lane_new_w_im[lane];
    assign new_t_re[lane] = lane_new_t_re[lane];
    assign new_t_im[lane] = lane_new_t_im[lane];
    assign new_ti_re[lane] = lane_new_ti_re[lane];
    assign new_ti_im[lane] = lane_new_ti_im[lane];
  end

  tdm_lll_sr #(
    .WORK_W (WORK_W),
    .LANES  (LANES)
  ) u_sr (
    .clk              (clk),
    .load_operand     (load_operand),
    .multiply         (multiply),
    .round            (round),
    .product          (product),
    .sum              (sum),
    .correct          (correct),
    .row              (row),
    .sel_x_re         (sel_x_re),
    .sel_x_im         (sel_x_im),
    .sel_diag         (sel_diag),
    .sel_rcp          (sel_rcp),
    .sel_col_w_re     (lane_col_w_re),
    .sel_col_w_im     (lane_col_w_im),
    .sel_col_t_re     (lane_col_t_re),
    .sel_col_t_im     (lane_col_t_im),
    .sel_row_ti_re    (lane_row_ti_re),
    .sel_row_ti_im    (lane_row_ti_im),
    .sel_tgt_w_re     (lane_tgt_w_re),
    .sel_tgt_w_im     (lane_tgt_w_im),
    .sel_tgt_t_re     (lane_tgt_t_re),
    .sel_tgt_t_im     (lane_tgt_t_im),
    .sel_tgt_ti_re    (lane_tgt_ti_re),
    .sel_tgt_ti_im    (lane_tgt_ti_im),
    .mu_zero          (mu_zero),
    .mu_applied       (mu_applied),
    .overflow         (overflow),
    .needs_correction (needs_correction),
    .new_w_re         (lane_new_w_re),
    .new_w_im         (lane_new_w_im),
    .new_t_re         (lane_new_t_re),
    .new_t_im         (lane_new_t_im),
    .new_ti_re        (lane_new_ti_re),
    .new_ti_im        (lane_new_ti_im)
  );

endmodule
