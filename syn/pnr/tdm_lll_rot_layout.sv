// LLL rotation at a reduced lane count, for layout

module tdm_lll_rot_layout
  import tdm_pkg::*;
#(
  parameter  int unsigned LANES  = 2,
  localparam int unsigned WORK_W = 24,
  localparam int unsigned EXP_W  = 5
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
  input  logic [LANES-1:0][WORK_W-1:0]      sel_x_re,
  input  logic [LANES-1:0][WORK_W-1:0]      sel_x_im,
  input  logic [LANES-1:0][WORK_W-1:0]      sel_y_re,
  input  logic [LANES-1:0][WORK_W-1:0]      sel_y_im,
  output logic signed [WORK_W-1:0]          n_val,
  output tdm_rcp_t                          rcp_top,
  output tdm_rcp_t                          rcp_bottom,
  output logic [LANES-1:0][WORK_W-1:0]      top_re,
  output logic [LANES-1:0][WORK_W-1:0]      top_im,
  output logic [LANES-1:0][WORK_W-1:0]      bottom_re,
  output logic [LANES-1:0][WORK_W-1:0]      bottom_im
);

  logic signed [WORK_W-1:0] lane_x_re [LANES];
  logic signed [WORK_W-1:0] lane_x_im [LANES];
  logic signed [WORK_W-1:0] lane_y_re [LANES];
  logic signed [WORK_W-1:0] lane_y_im [LANES];
  logic signed [WORK_W-1:0] lane_top_re [LANES];
  logic signed [WORK_W-1:0] lane_top_im [LANES];
  logic signed [WORK_W-1:0] lane_bottom_re [LANES];
  logic signed [WORK_W-1:0] lane_bottom_im [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_x_re[lane] = sel_x_re[lane];
    assign lane_x_im[lane] = sel_x_im[lane];
    assign lane_y_re[lane] = sel_y_re[lane];
    assign lane_y_im[lane] = sel_y_im[lane];
    assign top_re[lane] = lane_top_re[lane];
    assign top_im[lane] = lane_top_im[lane];
    assign bottom_re[lane] = lane_bottom_re[lane];
    assign bottom_im[lane] = lane_bottom_im[lane];
  end

  tdm_lll_rot #(
    .WORK_W (WORK_W),
    .EXP_W  (EXP_W),
    .LANES  (LANES)
  ) u_rot (
    .clk            (clk),
    .exchange       (exchange),
    .take_root      (take_root),
    .coef_multiply  (coef_multiply),
    .coef_round     (coef_round),
    .load_rows      (load_rows),
    .rotate         (rotate),
    .recip_multiply (recip_multiply),
    .lead_find      (lead_find),
    .a_re           (a_re),
    .a_im           (a_im),
    .c_val          (c_val),
    .rcp_b          (rcp_b),
    .rcp_c          (rcp_c),
    .root_mant      (root_mant),
    .root_exp       (root_exp),
    .root_norm      (root_norm),
    .sel_x_re       (lane_x_re),
    .sel_x_im       (lane_x_im),
    .sel_y_re       (lane_y_re),
    .sel_y_im       (lane_y_im),
    .n_val          (n_val),
    .rcp_top        (rcp_top),
    .rcp_bottom     (rcp_bottom),
    .top_re         (lane_top_re),
    .top_im         (lane_top_im),
    .bottom_re      (lane_bottom_re),
    .bottom_im      (lane_bottom_im)
  );

endmodule
