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

  localparam int unsigned RP_W = VAL_W + UC_W;
  localparam int unsigned RC_W = RP_W + 1;
  localparam int unsigned RS_W = RC_W + 3;

  typedef logic signed [VAL_W-1:0] val_t;
  typedef logic signed [UC_W-1:0] uc_t;
  typedef logic signed [RP_W-1:0] rp_t;
  typedef logic signed [RC_W-1:0] rc_t;
  typedef logic signed [RS_W-1:0] rs_t;
  typedef logic signed [E_W-1:0] e_t;

  // Row of R and its own copy of every clipped component
  uc_t ucr_7[MAX_LAYERS][2];
  val_t r_re_7[MAX_LAYERS];
  val_t r_im_7[MAX_LAYERS];
  rp_t rp_8[MAX_LAYERS][4];
  rc_t rc_9[MAX_LAYERS][2];
  rs_t rs_10[4][2];
  rs_t rs_11[2][2];
  rs_t rs_12[2];
  tdm_cval_t y0_12;
  e_t e_13[2];

  // Stage 7: copy the clipped components and R from the bank
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int k = 0; k < MAX_LAYERS; k++) begin
        for (int part = 0; part < 2; part++) begin
          ucr_7[k][part] <= (ROW < int'(layers_6)) ? uc_t'(clipped[k][part]) : '0;
        end
        r_re_7[k] <= (k >= int'(ROW) && lane_ok_6) ? r_row[bank_6][k].re : '0;
        r_im_7[k] <= (k >= int'(ROW) && lane_ok_6) ? r_row[bank_6][k].im : '0;
      end
    end
  end

  // Stage 8: real products of R and u
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int k = 0; k < MAX_LAYERS; k++) begin
        if (k >= int'(ROW)) begin
          rp_8[k][0] <= rp_t'(r_re_7[k]) * rp_t'(ucr_7[k][0]);
          rp_8[k][1] <= rp_t'(r_im_7[k]) * rp_t'(ucr_7[k][1]);
          rp_8[k][2] <= rp_t'(r_re_7[k]) * rp_t'(ucr_7[k][1]);
          rp_8[k][3] <= rp_t'(r_im_7[k]) * rp_t'(ucr_7[k][0]);
        end else begin
          for (int product = 0; product < 4; product++) begin
            rp_8[k][product] <= '0;
          end
        end
      end
    end
  end

  // Stage 9: complex products
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int k = 0; k < MAX_LAYERS; k++) begin
        rc_9[k][0] <= RC_W'(rp_8[k][0]) - RC_W'(rp_8[k][1]);
        rc_9[k][1] <= RC_W'(rp_8[k][2]) + RC_W'(rp_8[k][3]);
      end
    end
  end

  // Stages 10 to 12: R u, one pair of columns a stage
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int part = 0; part < 2; part++) begin
        for (int group = 0; group < 4; group++) begin
          rs_10[group][part] <= RS_W'(rc_9[2*group][part]) + RS_W'(rc_9[2*group+1][part]);
        end
        for (int group = 0; group < 2; group++) begin
          rs_11[group][part] <= rs_10[2*group][part] + rs_10[2*group+1][part];
        end
        rs_12[part] <= rs_11[0][part] + rs_11[1][part];
      end
    end
  end

  // Stage 12: the row of y0
  always_ff @(posedge clk) begin
    if (advance) begin
      y0_12 <= y0;
    end
  end

  // Stage 13: error with its saturation
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [RS_W:0] error;
        logic signed [VAL_W-1:0] y0_part;
        y0_part = (part == 0) ? y0_12.re : y0_12.im;
        error = (RS_W + 1)'(y0_part) - (RS_W + 1)'(rs_12[part]);
        if (ROW >= int'(layers_12)) begin
          e_13[part] <= '0;
        end else if (error > (RS_W + 1)'(2 ** (E_W - 1) - 1)) begin
          e_13[part] <= E_W'(2 ** (E_W - 1) - 1);
        end else if (error < -(RS_W + 1)'(2 ** (E_W - 1))) begin
          e_13[part] <= E_W'(-(2 ** (E_W - 1)));
        end else begin
          e_13[part] <= E_W'(error);
        end
      end
    end
  end

  assign e[0] = e_13[0];
  assign e[1] = e_13[1];

endmodule
