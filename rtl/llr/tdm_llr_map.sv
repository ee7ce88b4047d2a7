// LLR unit back-mapping row

module tdm_llr_map
  import tdm_pkg::*;
#(
  parameter int unsigned ROW = 0,
  localparam int unsigned U_W = TENT_W + SYM_W + 4
) (
  input  logic                                     clk,
  input  logic                                     advance,

  input  logic                                     in_bank,
  input  logic [LAYER_W-1:0]                       in_layers,
  input  logic                                     in_lane_ok,
  input  logic signed [NUM_LEVELS-1:0][SYM_W-1:0]  in_sym,
  input  tdm_cint_t [1:0][MAX_LAYERS-1:0]          t_row,

  output logic [1:0][U_W-1:0]                      u
);

  localparam int unsigned P_W = TENT_W + SYM_W;
  localparam int unsigned CP_W = P_W + 1;

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [TENT_W-1:0] tent_t;
  typedef logic signed [P_W-1:0] p_t;
  typedef logic signed [CP_W-1:0] c_t;
  typedef logic signed [U_W-1:0] u_t;

  // Signed values stay in unpacked arrays, and both operands of a signed product are cast to the
  // product width, for the reasons given in tdm_llr_lane.

  // Two copies of the row of T and of every symbol
  sym_t v_1[MAX_LAYERS][2][2];
  tent_t t_re_1[MAX_LAYERS][2];
  tent_t t_im_1[MAX_LAYERS][2];
  p_t tv_2[MAX_LAYERS][4];
  c_t tv_3[MAX_LAYERS][2];
  u_t u_4[4][2];
  u_t u_5[2][2];
  u_t u_6[2];

  // Stage 1: symbols and T, so that every register drives one product. Each copy is zeroed under
  // its own condition for an unused row or a lane without a candidate, which keeps synthesis from
  // merging the copies.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int k = 0; k < MAX_LAYERS; k++) begin
        for (int part = 0; part < 2; part++) begin
          v_1[k][0][part] <= (ROW < int'(in_layers) && k < int'(in_layers))
                           ? sym_t'(in_sym[2*k+part]) : '0;
          v_1[k][1][part] <= (ROW < int'(in_layers) && k < int'(in_layers) && in_lane_ok)
                           ? sym_t'(in_sym[2*k+part]) : '0;
        end
        t_re_1[k][0] <= in_lane_ok ? t_row[in_bank][k].re : '0;
        t_im_1[k][0] <= in_lane_ok ? t_row[in_bank][k].im : '0;
        t_re_1[k][1] <= (in_lane_ok && ROW < int'(in_layers)) ? t_row[in_bank][k].re : '0;
        t_im_1[k][1] <= (in_lane_ok && ROW < int'(in_layers)) ? t_row[in_bank][k].im : '0;
      end
    end
  end

  // Stage 2: real products of T and v
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int k = 0; k < MAX_LAYERS; k++) begin
        tv_2[k][0] <= p_t'(t_re_1[k][0]) * p_t'(v_1[k][0][0]);
        tv_2[k][1] <= p_t'(t_im_1[k][0]) * p_t'(v_1[k][0][1]);
        tv_2[k][2] <= p_t'(t_re_1[k][1]) * p_t'(v_1[k][1][1]);
        tv_2[k][3] <= p_t'(t_im_1[k][1]) * p_t'(v_1[k][1][0]);
      end
    end
  end

  // Stage 3: complex products
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int k = 0; k < MAX_LAYERS; k++) begin
        tv_3[k][0] <= CP_W'(tv_2[k][0]) - CP_W'(tv_2[k][1]);
        tv_3[k][1] <= CP_W'(tv_2[k][2]) + CP_W'(tv_2[k][3]);
      end
    end
  end

  // Stages 4 to 6: u = T v, one pair of columns a stage
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int part = 0; part < 2; part++) begin
        for (int group = 0; group < 4; group++) begin
          u_4[group][part] <= U_W'(tv_3[2*group][part]) + U_W'(tv_3[2*group+1][part]);
        end
        for (int group = 0; group < 2; group++) begin
          u_5[group][part] <= u_4[2*group][part] + u_4[2*group+1][part];
        end
        u_6[part] <= u_5[0][part] + u_5[1][part];
      end
    end
  end

  assign u[0] = u_6[0];
  assign u[1] = u_6[1];

endmodule
