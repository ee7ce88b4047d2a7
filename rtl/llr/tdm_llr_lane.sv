// LLR unit metric lane

module tdm_llr_lane
  import tdm_pkg::*;
#(
  localparam int unsigned STAGES = 21,
  localparam int unsigned D_W = 40,
  localparam int unsigned SLOT_BITS = 8 * MAX_LAYERS
) (
  input  logic                                              clk,
  input  logic                                              advance,

  input  logic                                              in_bank,
  input  logic [LAYER_W-1:0]                                in_layers,
  input  logic                                              in_lane_ok,
  input  logic signed [NUM_LEVELS-1:0][SYM_W-1:0]           in_sym,
  input  logic                                              bank_6,
  input  logic                                              bank_8,
  input  logic [LAYER_W-1:0]                                layers_6,
  input  logic [LAYER_W-1:0]                                layers_8,
  input  logic [LAYER_W-1:0]                                layers_12,
  input  logic [MAX_LAYERS-1:0][2:0]                        half_bits_6,
  input  logic [MAX_LAYERS-1:0][2:0]                        half_bits_7,
  input  logic                                              lane_ok_6,

  input  tdm_cint_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0]   bank_t,
  input  tdm_cval_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0]   bank_r,
  input  logic [1:0][MAX_LAYERS-1:0][REG_W-1:0]             bank_reg,
  input  tdm_cval_t [MAX_LAYERS-1:0]                        y0,

  output logic [D_W-1:0]                                    d,
  output logic [SLOT_BITS-1:0]                              bits,
  output logic [4:0]                                        clips
);

  localparam int unsigned P_W = TENT_W + SYM_W;
  localparam int unsigned CP_W = P_W + 1;
  localparam int unsigned U_W = CP_W + 3;
  localparam int unsigned UC_W = 5;
  localparam int unsigned RP_W = VAL_W + UC_W;
  localparam int unsigned RC_W = RP_W + 1;
  localparam int unsigned RS_W = RC_W + 3;
  localparam int unsigned E_W = 20;
  localparam int unsigned E_HALF_W = E_W / 2;
  localparam int unsigned ENERGY_W = 9;
  localparam int unsigned ENERGY_SPLIT = 5;
  localparam int unsigned REGT_W = REG_W + ENERGY_W;
  localparam int unsigned TERMS = 2 * MAX_LAYERS;
  localparam int unsigned HIGH_W = E_W;
  localparam int unsigned CROSS_W = E_W;
  localparam int unsigned LOW_W = E_W - 4;
  localparam int unsigned MID_W = 32;
  localparam int unsigned MID_SPLIT = 16;

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [TENT_W-1:0] tent_t;
  typedef logic signed [VAL_W-1:0] val_t;
  typedef logic signed [P_W-1:0] p_t;
  typedef logic signed [CP_W-1:0] c_t;
  typedef logic signed [U_W-1:0] u_t;
  typedef logic signed [UC_W-1:0] uc_t;
  typedef logic signed [RP_W-1:0] rp_t;
  typedef logic signed [RC_W-1:0] rc_t;
  typedef logic signed [RS_W-1:0] rs_t;
  typedef logic signed [E_W-1:0] e_t;
  typedef logic signed [CROSS_W+3:0] cross_t;
  typedef logic signed [MID_W-1:0] mid_t;

  // Keep signed values in unpacked arrays, and the real and imaginary parts of T and R apart. Tools
  // differ on the signedness of an element of a packed array of a signed type or of a packed struct
  // member, and the extensions, products and comparisons below depend on it.
  // Cast both operands of a signed product to the product width as well. Inside the full top, the
  // model that Verilator builds otherwise multiplies operands that the context widens as if they
  // were unsigned.

  // Back-mapping, with two copies of T and of every symbol for each row of T
  sym_t v_1[MAX_LAYERS][MAX_LAYERS][2][2];
  tent_t t_re_1[MAX_LAYERS][MAX_LAYERS][2];
  tent_t t_im_1[MAX_LAYERS][MAX_LAYERS][2];
  p_t tv_2[MAX_LAYERS][MAX_LAYERS][4];
  c_t tv_3[MAX_LAYERS][MAX_LAYERS][2];
  u_t u_4[MAX_LAYERS][4][2];
  u_t u_5[MAX_LAYERS][2][2];
  u_t u_6[MAX_LAYERS][2];

  // Clipping, with a copy of R and of every component for each row of R
  uc_t uc_7[MAX_LAYERS][2];
  uc_t ucr_7[MAX_LAYERS][MAX_LAYERS][2];
  val_t r_re_7[MAX_LAYERS][MAX_LAYERS];
  val_t r_im_7[MAX_LAYERS][MAX_LAYERS];
  logic [4:0] clips_7;
  uc_t uc_8[MAX_LAYERS][2];

  // Exact metric on R
  rp_t rp_8[MAX_LAYERS][MAX_LAYERS][4];
  rc_t rc_9[MAX_LAYERS][MAX_LAYERS][2];
  rs_t rs_10[MAX_LAYERS][4][2];
  rs_t rs_11[MAX_LAYERS][2][2];
  rs_t rs_12[MAX_LAYERS][2];
  logic [MAX_LAYERS-1:0][ENERGY_W-1:0] energy_9;
  logic [MAX_LAYERS-1:0][REG_W-1:0] reg_9;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_low_10;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_high_10;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_11;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_12;
  e_t e_13[TERMS];
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_13;

  // Squares by weight: upper half squared, cross term, lower half squared and floored
  logic [TERMS-1:0][HIGH_W+3:0] high_14;
  cross_t cross_14[TERMS];
  logic [TERMS-1:0][LOW_W+3:0] low_14;
  logic [MAX_LAYERS-1:0][REGT_W+2:0] regt_14;
  logic [TERMS/2-1:0][HIGH_W+3:0] high_15;
  cross_t cross_15[TERMS/2];
  logic [TERMS/2-1:0][LOW_W+3:0] low_15;
  logic [MAX_LAYERS/2-1:0][REGT_W+2:0] regt_15;
  logic [TERMS/4-1:0][HIGH_W+3:0] high_16;
  cross_t cross_16[TERMS/4];
  logic [TERMS/4-1:0][LOW_W+3:0] low_16;
  logic [MAX_LAYERS/4-1:0][REGT_W+2:0] regt_16;
  logic [TERMS/8-1:0][HIGH_W+3:0] high_17;
  cross_t cross_17[TERMS/8];
  logic [TERMS/8-1:0][LOW_W+3:0] low_17;
  logic [REGT_W+2:0] regt_17;
  logic [HIGH_W+3:0] high_18;
  cross_t cross_18;
  logic [LOW_W+3:0] low_18;
  logic [REGT_W+2:0] regt_18;
  logic [HIGH_W+3:0] high_19;
  mid_t mid_19;
  logic [REGT_W+2:0] regt_19;
  logic [HIGH_W+3:0] high_20;
  mid_t mid_20;
  logic [D_W-1:0] d_21;

  // Bits and clip counts ride along
  logic [SLOT_BITS-1:0] bits_8;
  logic [STAGES:9][SLOT_BITS-1:0] bits_pipe;
  logic [STAGES:8][4:0] clips_pipe;

  // Gray bits of one part, b0 first
  function automatic logic [3:0] gray_bits(uc_t u, logic [2:0] half);
    logic [3:0] result;
    logic [4:0] magnitude;
    logic [4:0] threshold;
    logic signed [UC_W:0] s;
    s = {u, 1'b1};
    result = '0;
    result[0] = u[UC_W-1];
    magnitude = s[UC_W] ? 5'(-s) : 5'(s);
    for (int level = 1; level < 4; level++) begin
      if (3'(level) < half) begin
        threshold = 5'(1) << (half - 3'(level));
        result[level] = magnitude > threshold;
        magnitude = (magnitude > threshold) ? magnitude - threshold : threshold - magnitude;
      end
    end
    return result;
  endfunction

  // Square of 2u + 1 for one part of a clipped component
  function automatic logic [7:0] odd_square(uc_t u);
    logic signed [UC_W:0] s;
    logic [UC_W-1:0] magnitude;
    logic [7:0] square;
    s = {u, 1'b1};
    magnitude = s[UC_W] ? UC_W'(-s) : UC_W'(s);
    square = magnitude * magnitude;
    return square;
  endfunction

  // Stage 1: symbols and T, so that every register drives one product. Each copy is zeroed under
  // its own condition for unused rows or a lane without a candidate, which keeps synthesis from
  // merging the copies.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        for (int k = 0; k < MAX_LAYERS; k++) begin
          for (int part = 0; part < 2; part++) begin
            v_1[j][k][0][part] <= (j < int'(in_layers) && k < int'(in_layers))
                                ? sym_t'(in_sym[2*k+part]) : '0;
            v_1[j][k][1][part] <= (j < int'(in_layers) && k < int'(in_layers) && in_lane_ok)
                                ? sym_t'(in_sym[2*k+part]) : '0;
          end
          t_re_1[j][k][0] <= in_lane_ok ? bank_t[in_bank][j][k].re : '0;
          t_im_1[j][k][0] <= in_lane_ok ? bank_t[in_bank][j][k].im : '0;
          t_re_1[j][k][1] <= (in_lane_ok && j < int'(in_layers)) ? bank_t[in_bank][j][k].re : '0;
          t_im_1[j][k][1] <= (in_lane_ok && j < int'(in_layers)) ? bank_t[in_bank][j][k].im : '0;
        end
      end
    end
  end

  // Stage 2: real products of T and v
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        for (int k = 0; k < MAX_LAYERS; k++) begin
          tv_2[j][k][0] <= p_t'(t_re_1[j][k][0]) * p_t'(v_1[j][k][0][0]);
          tv_2[j][k][1] <= p_t'(t_im_1[j][k][0]) * p_t'(v_1[j][k][0][1]);
          tv_2[j][k][2] <= p_t'(t_re_1[j][k][1]) * p_t'(v_1[j][k][1][1]);
          tv_2[j][k][3] <= p_t'(t_im_1[j][k][1]) * p_t'(v_1[j][k][1][0]);
        end
      end
    end
  end

  // Stage 3: complex products
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        for (int k = 0; k < MAX_LAYERS; k++) begin
          tv_3[j][k][0] <= CP_W'(tv_2[j][k][0]) - CP_W'(tv_2[j][k][1]);
          tv_3[j][k][1] <= CP_W'(tv_2[j][k][2]) + CP_W'(tv_2[j][k][3]);
        end
      end
    end
  end

  // Stages 4 to 6: u = T v, one pair of columns a stage
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        for (int part = 0; part < 2; part++) begin
          for (int group = 0; group < 4; group++) begin
            u_4[j][group][part] <= U_W'(tv_3[j][2*group][part]) + U_W'(tv_3[j][2*group+1][part]);
          end
          for (int group = 0; group < 2; group++) begin
            u_5[j][group][part] <= u_4[j][2*group][part] + u_4[j][2*group+1][part];
          end
          u_6[j][part] <= u_5[j][0][part] + u_5[j][1][part];
        end
      end
    end
  end

  // Stage 7: clip to the layer range and count, and copy R from the bank
  always_ff @(posedge clk) begin
    if (advance) begin
      logic [4:0] count;
      count = '0;
      for (int k = 0; k < MAX_LAYERS; k++) begin
        for (int part = 0; part < 2; part++) begin
          u_t high;
          u_t low;
          uc_t clipped;
          high = (U_W'(1) <<< (half_bits_6[k] - 3'd1)) - U_W'(1);
          low = -(U_W'(1) <<< (half_bits_6[k] - 3'd1));
          if (u_6[k][part] > high) begin
            clipped = UC_W'(high);
          end else if (u_6[k][part] < low) begin
            clipped = UC_W'(low);
          end else begin
            clipped = UC_W'(u_6[k][part]);
          end
          if (k >= int'(layers_6)) begin
            clipped = '0;
          end
          if ((k < int'(layers_6)) && lane_ok_6
              && ((u_6[k][part] > high) || (u_6[k][part] < low))) begin
            count = count + 5'd1;
          end
          uc_7[k][part] <= clipped;
          for (int j = 0; j < MAX_LAYERS; j++) begin
            ucr_7[j][k][part] <= (j < int'(layers_6)) ? clipped : '0;
          end
        end
      end
      clips_7 <= count;
      for (int j = 0; j < MAX_LAYERS; j++) begin
        for (int k = 0; k < MAX_LAYERS; k++) begin
          r_re_7[j][k] <= (k >= j && lane_ok_6) ? bank_r[bank_6][j][k].re : '0;
          r_im_7[j][k] <= (k >= j && lane_ok_6) ? bank_r[bank_6][j][k].im : '0;
        end
      end
    end
  end

  // Stage 8: real products of R and u, and the bits
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        logic [3:0] part_bits[2];
        for (int k = 0; k < MAX_LAYERS; k++) begin
          if (k >= j) begin
            rp_8[j][k][0] <= rp_t'(r_re_7[j][k]) * rp_t'(ucr_7[j][k][0]);
            rp_8[j][k][1] <= rp_t'(r_im_7[j][k]) * rp_t'(ucr_7[j][k][1]);
            rp_8[j][k][2] <= rp_t'(r_re_7[j][k]) * rp_t'(ucr_7[j][k][1]);
            rp_8[j][k][3] <= rp_t'(r_im_7[j][k]) * rp_t'(ucr_7[j][k][0]);
          end else begin
            for (int product = 0; product < 4; product++) begin
              rp_8[j][k][product] <= '0;
            end
          end
        end
        for (int part = 0; part < 2; part++) begin
          part_bits[part] = gray_bits(uc_7[j][part], half_bits_7[j]);
        end
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          bits_8[8*j+bit_index] <= part_bits[bit_index%2][bit_index/2];
        end
      end
      uc_8 <= uc_7;
    end
  end

  // Stage 9: complex products of R and u, symbol energy and the regularization constant
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        for (int k = 0; k < MAX_LAYERS; k++) begin
          rc_9[j][k][0] <= RC_W'(rp_8[j][k][0]) - RC_W'(rp_8[j][k][1]);
          rc_9[j][k][1] <= RC_W'(rp_8[j][k][2]) + RC_W'(rp_8[j][k][3]);
        end
        energy_9[j] <= ENERGY_W'(odd_square(uc_8[j][0])) + ENERGY_W'(odd_square(uc_8[j][1]));
        reg_9[j] <= (j < int'(layers_8)) ? bank_reg[bank_8][j] : '0;
      end
    end
  end

  // Stages 10 to 12: R u, one pair of columns a stage, with the regularization term alongside
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        for (int part = 0; part < 2; part++) begin
          for (int group = 0; group < 4; group++) begin
            rs_10[j][group][part] <= RS_W'(rc_9[j][2*group][part])
                                   + RS_W'(rc_9[j][2*group+1][part]);
          end
          for (int group = 0; group < 2; group++) begin
            rs_11[j][group][part] <= rs_10[j][2*group][part] + rs_10[j][2*group+1][part];
          end
          rs_12[j][part] <= rs_11[j][0][part] + rs_11[j][1][part];
        end
        regt_low_10[j] <= reg_9[j] * energy_9[j][ENERGY_SPLIT-1:0];
        regt_high_10[j] <= reg_9[j] * energy_9[j][ENERGY_W-1:ENERGY_SPLIT];
        regt_11[j] <= regt_low_10[j] + (regt_high_10[j] << ENERGY_SPLIT);
      end
      regt_12 <= regt_11;
    end
  end

  // Stage 13: error vector with its saturation
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [RS_W:0] error;
          logic signed [VAL_W-1:0] y0_part;
          y0_part = (part == 0) ? y0[j].re : y0[j].im;
          error = (RS_W + 1)'(y0_part) - (RS_W + 1)'(rs_12[j][part]);
          if (j >= int'(layers_12)) begin
            e_13[2*j+part] <= '0;
          end else if (error > (RS_W + 1)'(2 ** (E_W - 1) - 1)) begin
            e_13[2*j+part] <= E_W'(2 ** (E_W - 1) - 1);
          end else if (error < -(RS_W + 1)'(2 ** (E_W - 1))) begin
            e_13[2*j+part] <= E_W'(-(2 ** (E_W - 1)));
          end else begin
            e_13[2*j+part] <= E_W'(error);
          end
        end
      end
      regt_13 <= regt_12;
    end
  end

  // Stage 14: partial products of the squares
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int term = 0; term < TERMS; term++) begin
        logic signed [E_HALF_W-1:0] upper;
        logic signed [E_HALF_W:0] lower;
        logic [2*E_HALF_W-1:0] lower_square;
        upper = e_13[term][E_W-1:E_HALF_W];
        lower = {1'b0, e_13[term][E_HALF_W-1:0]};
        lower_square = e_13[term][E_HALF_W-1:0] * e_13[term][E_HALF_W-1:0];
        high_14[term] <= cross_t'(upper) * cross_t'(upper);
        cross_14[term] <= cross_t'(upper) * cross_t'(lower);
        low_14[term] <= (LOW_W + 4)'(LOW_W'(lower_square >> 4));
      end
      for (int j = 0; j < MAX_LAYERS; j++) begin
        regt_14[j] <= (REGT_W + 3)'(regt_13[j]);
      end
    end
  end

  // Stages 15 to 18: sums over the RE by weight, pairs a stage
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int index = 0; index < TERMS / 2; index++) begin
        high_15[index] <= high_14[2*index] + high_14[2*index+1];
        cross_15[index] <= cross_14[2*index] + cross_14[2*index+1];
        low_15[index] <= low_14[2*index] + low_14[2*index+1];
      end
      for (int index = 0; index < TERMS / 4; index++) begin
        high_16[index] <= high_15[2*index] + high_15[2*index+1];
        cross_16[index] <= cross_15[2*index] + cross_15[2*index+1];
        low_16[index] <= low_15[2*index] + low_15[2*index+1];
      end
      for (int index = 0; index < TERMS / 8; index++) begin
        high_17[index] <= high_16[2*index] + high_16[2*index+1];
        cross_17[index] <= cross_16[2*index] + cross_16[2*index+1];
        low_17[index] <= low_16[2*index] + low_16[2*index+1];
      end
      high_18 <= high_17[0] + high_17[1];
      cross_18 <= cross_17[0] + cross_17[1];
      low_18 <= low_17[0] + low_17[1];
      for (int index = 0; index < MAX_LAYERS / 2; index++) begin
        regt_15[index] <= regt_14[2*index] + regt_14[2*index+1];
      end
      for (int index = 0; index < MAX_LAYERS / 4; index++) begin
        regt_16[index] <= regt_15[2*index] + regt_15[2*index+1];
      end
      regt_17 <= regt_16[0] + regt_16[1];
      regt_18 <= regt_17;
    end
  end

  // Stages 19 and 20: every term below bit 16 of d
  always_ff @(posedge clk) begin
    if (advance) begin
      mid_19 <= (MID_W'(cross_18) <<< (E_HALF_W - 3)) + MID_W'(low_18);
      high_19 <= high_18;
      regt_19 <= regt_18;
      mid_20 <= mid_19 - MID_W'(regt_19);
      high_20 <= high_19;
    end
  end

  // Stage 21: the upper squares add to bits 16 and up alone
  always_ff @(posedge clk) begin
    if (advance) begin
      d_21[MID_SPLIT-1:0] <= mid_20[MID_SPLIT-1:0];
      d_21[D_W-1:MID_SPLIT] <= (D_W - MID_SPLIT)'(high_20)
                             + (D_W - MID_SPLIT)'(mid_20 >>> MID_SPLIT);
    end
  end

  // Bits and clip counts
  always_ff @(posedge clk) begin
    if (advance) begin
      bits_pipe <= {bits_pipe[STAGES-1:9], bits_8};
      clips_pipe <= {clips_pipe[STAGES-1:8], clips_7};
    end
  end

  assign d = d_21;
  assign bits = bits_pipe[STAGES];
  assign clips = clips_pipe[STAGES];

endmodule
