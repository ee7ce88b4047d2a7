// LLR unit candidate metrics

module tdm_llr_metric
  import tdm_pkg::*;
#(
  parameter int unsigned LANES = 2,
  parameter int unsigned TAG_BITS = 4,
  parameter int unsigned PHASE_BITS = 2,
  localparam int unsigned D_W = 40,
  localparam int unsigned SLOT_BITS = 8 * MAX_LAYERS
) (
  input  logic                                                   clk,
  input  logic                                                   rst_n,
  input  logic                                                   advance,

  input  logic                                                   in_valid,
  input  logic                                                   in_last,
  input  logic [PHASE_BITS-1:0]                                  in_phase,
  input  logic [TAG_BITS-1:0]                                    in_tag,
  input  logic                                                   in_bank,
  input  logic [LAYER_W-1:0]                                     in_layers,
  input  logic [MAX_LAYERS-1:0][2:0]                             in_half_bits,
  input  logic [LANES-1:0]                                       in_lane_ok,
  input  logic signed [LANES-1:0][NUM_LEVELS-1:0][SYM_W-1:0]     in_sym,

  input  tdm_cint_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0]        bank_t,
  input  tdm_cval_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0]        bank_r,
  input  logic [1:0][MAX_LAYERS-1:0][REG_W-1:0]                  bank_reg,
  output logic [TAG_BITS-1:0]                                    y0_tag,
  input  tdm_cval_t [MAX_LAYERS-1:0]                             y0,

  output logic                                                   out_valid,
  output logic                                                   out_last,
  output logic [PHASE_BITS-1:0]                                  out_phase,
  output logic [TAG_BITS-1:0]                                    out_tag,
  output logic [LANES-1:0]                                       out_lane_ok,
  output logic [LANES-1:0][D_W-1:0]                              out_d,
  output logic [LANES-1:0][SLOT_BITS-1:0]                        out_bits,
  output logic [LANES-1:0][4:0]                                  out_clips,
  output logic                                                   busy
);

  localparam int unsigned STAGES = 15;
  localparam int unsigned P_W = TENT_W + SYM_W;
  localparam int unsigned TV_W = P_W + 1;
  localparam int unsigned U_W = TV_W + 3;
  localparam int unsigned UC_W = 5;
  localparam int unsigned RU_W = VAL_W + UC_W + 1;
  localparam int unsigned RS_W = RU_W + 3;
  localparam int unsigned E_W = 20;
  localparam int unsigned E_HALF_W = E_W / 2;
  localparam int unsigned PP_W = E_W;
  localparam int unsigned SQ_W = 2 * E_W - 4;
  localparam int unsigned ENERGY_W = 9;
  localparam int unsigned REGT_W = REG_W + ENERGY_W;
  localparam int unsigned Q_W = SQ_W + 1;
  localparam int unsigned TERM_W = Q_W + 1;

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [P_W-1:0] p_t;
  typedef logic signed [TV_W-1:0] tv_t;
  typedef logic signed [U_W-1:0] u_t;
  typedef logic signed [UC_W-1:0] uc_t;
  typedef logic signed [RU_W-1:0] ru_t;
  typedef logic signed [RS_W-1:0] rs_t;
  typedef logic signed [E_W-1:0] e_t;
  typedef logic signed [PP_W-1:0] pp_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [D_W-1:0] d_t;

  // Slot control, one entry per stage
  logic [STAGES:1] valid;
  logic [STAGES:1] last;
  logic [STAGES:1][PHASE_BITS-1:0] phase;
  logic [STAGES:1][TAG_BITS-1:0] tag;
  logic [6:1] bank;
  logic [7:1][LAYER_W-1:0] layers;
  logic [4:1][MAX_LAYERS-1:0][2:0] half_bits;
  logic [STAGES:1][LANES-1:0] lane_ok;

  // Per-lane data
  sym_t [LANES-1:0][MAX_LAYERS-1:0][1:0] v_1;
  tdm_cint_t [LANES-1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0] t_1;
  p_t [LANES-1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0][3:0] tv_2;
  tv_t [LANES-1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0][1:0] tv_3;
  u_t [LANES-1:0][MAX_LAYERS-1:0][1:0] u_4;
  uc_t [LANES-1:0][MAX_LAYERS-1:0][1:0] uc_5;
  logic [LANES-1:0][4:0] clips_5;
  ru_t [LANES-1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0][1:0] ru_6;
  uc_t [LANES-1:0][MAX_LAYERS-1:0][1:0] uc_6;
  rs_t [LANES-1:0][MAX_LAYERS-1:0][1:0] rs_7;
  logic [LANES-1:0][MAX_LAYERS-1:0][ENERGY_W-1:0] energy_7;
  logic [LANES-1:0][MAX_LAYERS-1:0][REG_W-1:0] reg_7;
  e_t [LANES-1:0][MAX_LAYERS-1:0][1:0] e_8;
  logic [LANES-1:0][MAX_LAYERS-1:0][REGT_W-1:0] regt_8;
  pp_t [LANES-1:0][MAX_LAYERS-1:0][1:0] high_9;
  pp_t [LANES-1:0][MAX_LAYERS-1:0][1:0] cross_9;
  logic [LANES-1:0][MAX_LAYERS-1:0][1:0][PP_W-1:0] low_9;
  logic [LANES-1:0][MAX_LAYERS-1:0][REGT_W-1:0] regt_9;
  logic [LANES-1:0][MAX_LAYERS-1:0][1:0][SQ_W-1:0] sq_10;
  logic [LANES-1:0][MAX_LAYERS-1:0][REGT_W-1:0] regt_10;
  logic [LANES-1:0][MAX_LAYERS-1:0][Q_W-1:0] q_11;
  logic [LANES-1:0][MAX_LAYERS-1:0][REGT_W-1:0] regt_11;
  term_t [LANES-1:0][MAX_LAYERS-1:0] term_12;
  d_t [LANES-1:0][3:0] sum_13;
  d_t [LANES-1:0][1:0] sum_14;
  d_t [LANES-1:0] sum_15;

  // Bits and clip counts ride along from stage 5
  logic [LANES-1:0][SLOT_BITS-1:0] bits_5;
  logic [STAGES:6][LANES-1:0][SLOT_BITS-1:0] bits;
  logic [STAGES:6][LANES-1:0][4:0] clips;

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

  // Slot control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (advance) begin
      valid <= {valid[STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      last      <= {last[STAGES-1:1], in_last};
      phase     <= {phase[STAGES-1:1], in_phase};
      tag       <= {tag[STAGES-1:1], in_tag};
      bank      <= {bank[5:1], in_bank};
      layers    <= {layers[6:1], in_layers};
      half_bits <= {half_bits[3:1], in_half_bits};
      lane_ok   <= {lane_ok[STAGES-1:1], in_lane_ok};
      bits      <= {bits[STAGES-1:6], bits_5};
      clips     <= {clips[STAGES-1:6], clips_5};
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    // Stage 1: symbols of the slot and this lane's copy of T
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int k = 0; k < MAX_LAYERS; k++) begin
          for (int part = 0; part < 2; part++) begin
            v_1[lane][k][part] <= (k < int'(in_layers)) ? sym_t'(in_sym[lane][2*k+part]) : '0;
          end
        end
        t_1[lane] <= bank_t[in_bank];
      end
    end

    // Stage 2: products of T and v
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int k = 0; k < MAX_LAYERS; k++) begin
            tv_2[lane][j][k][0] <= P_W'(t_1[lane][j][k].re) * P_W'(v_1[lane][k][0]);
            tv_2[lane][j][k][1] <= P_W'(t_1[lane][j][k].im) * P_W'(v_1[lane][k][1]);
            tv_2[lane][j][k][2] <= P_W'(t_1[lane][j][k].re) * P_W'(v_1[lane][k][1]);
            tv_2[lane][j][k][3] <= P_W'(t_1[lane][j][k].im) * P_W'(v_1[lane][k][0]);
          end
        end
      end
    end

    // Stage 3: complex products
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int k = 0; k < MAX_LAYERS; k++) begin
            tv_3[lane][j][k][0] <= TV_W'(tv_2[lane][j][k][0]) - TV_W'(tv_2[lane][j][k][1]);
            tv_3[lane][j][k][1] <= TV_W'(tv_2[lane][j][k][2]) + TV_W'(tv_2[lane][j][k][3]);
          end
        end
      end
    end

    // Stage 4: u = T v
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int part = 0; part < 2; part++) begin
            u_t sum;
            sum = '0;
            for (int k = 0; k < MAX_LAYERS; k++) begin
              sum = sum + U_W'(tv_3[lane][j][k][part]);
            end
            u_4[lane][j][part] <= sum;
          end
        end
      end
    end

    // Stage 5: clip to the layer range, count, map to bits
    always_ff @(posedge clk) begin
      if (advance) begin
        logic [4:0] count;
        count = '0;
        for (int j = 0; j < MAX_LAYERS; j++) begin
          logic [3:0] part_bits[2];
          for (int part = 0; part < 2; part++) begin
            u_t high;
            u_t low;
            uc_t clipped;
            high = (U_W'(1) <<< (half_bits[4][j] - 3'd1)) - U_W'(1);
            low = -(U_W'(1) <<< (half_bits[4][j] - 3'd1));
            if (u_4[lane][j][part] > high) begin
              clipped = UC_W'(high);
            end else if (u_4[lane][j][part] < low) begin
              clipped = UC_W'(low);
            end else begin
              clipped = UC_W'(u_4[lane][j][part]);
            end
            if (j >= int'(layers[4])) begin
              clipped = '0;
            end
            if ((j < int'(layers[4])) && lane_ok[4][lane]
                && ((u_4[lane][j][part] > high) || (u_4[lane][j][part] < low))) begin
              count = count + 5'd1;
            end
            uc_5[lane][j][part] <= clipped;
            part_bits[part] = gray_bits(clipped, half_bits[4][j]);
          end
          for (int bit_index = 0; bit_index < 8; bit_index++) begin
            bits_5[lane][8*j+bit_index] <= part_bits[bit_index%2][bit_index/2];
          end
        end
        clips_5[lane] <= count;
      end
    end

    // Stage 6: products of R and u
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int k = 0; k < MAX_LAYERS; k++) begin
            tdm_cval_t entry;
            entry = bank_r[bank[5]][j][k];
            if (k >= j) begin
              ru_6[lane][j][k][0] <= RU_W'(entry.re) * RU_W'(uc_5[lane][k][0])
                                   - RU_W'(entry.im) * RU_W'(uc_5[lane][k][1]);
              ru_6[lane][j][k][1] <= RU_W'(entry.re) * RU_W'(uc_5[lane][k][1])
                                   + RU_W'(entry.im) * RU_W'(uc_5[lane][k][0]);
            end else begin
              ru_6[lane][j][k] <= '0;
            end
          end
        end
        uc_6[lane] <= uc_5[lane];
      end
    end

    // Stage 7: R u, symbol energy and the regularization of the bank
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int part = 0; part < 2; part++) begin
            rs_t sum;
            sum = '0;
            for (int k = 0; k < MAX_LAYERS; k++) begin
              sum = sum + RS_W'(ru_6[lane][j][k][part]);
            end
            rs_7[lane][j][part] <= sum;
          end
          energy_7[lane][j] <= ENERGY_W'(((2 * int'(uc_6[lane][j][0]) + 1) * (2 * int'(uc_6[lane][j][0]) + 1))
                                         + ((2 * int'(uc_6[lane][j][1]) + 1) * (2 * int'(uc_6[lane][j][1]) + 1)));
          reg_7[lane][j] <= (j < int'(layers[6])) ? bank_reg[bank[6]][j] : '0;
        end
      end
    end

    // Stage 8: error vector and regularization term
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [RS_W:0] error;
            logic signed [VAL_W-1:0] y0_part;
            y0_part = (part == 0) ? y0[j].re : y0[j].im;
            error = (RS_W + 1)'(y0_part) - (RS_W + 1)'(rs_7[lane][j][part]);
            if (j >= int'(layers[7])) begin
              e_8[lane][j][part] <= '0;
            end else if (error > (RS_W + 1)'(2 ** (E_W - 1) - 1)) begin
              e_8[lane][j][part] <= E_W'(2 ** (E_W - 1) - 1);
            end else if (error < -(RS_W + 1)'(2 ** (E_W - 1))) begin
              e_8[lane][j][part] <= E_W'(-(2 ** (E_W - 1)));
            end else begin
              e_8[lane][j][part] <= E_W'(error);
            end
          end
          regt_8[lane][j] <= REGT_W'(reg_7[lane][j]) * REGT_W'(energy_7[lane][j]);
        end
      end
    end

    // Stage 9: partial products of the squares
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [E_HALF_W-1:0] upper;
            logic [E_HALF_W-1:0] lower;
            upper = e_8[lane][j][part][E_W-1:E_HALF_W];
            lower = e_8[lane][j][part][E_HALF_W-1:0];
            high_9[lane][j][part] <= PP_W'(upper) * PP_W'(upper);
            cross_9[lane][j][part] <= PP_W'(upper) * PP_W'(signed'({1'b0, lower}));
            low_9[lane][j][part] <= PP_W'(lower) * PP_W'(lower);
          end
        end
        regt_9[lane] <= regt_8[lane];
      end
    end

    // Stage 10: squares
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [2*E_W-1:0] square;
            square = ((2 * E_W)'(high_9[lane][j][part]) <<< (2 * E_HALF_W))
                   + ((2 * E_W)'(cross_9[lane][j][part]) <<< (E_HALF_W + 1))
                   + (2 * E_W)'(low_9[lane][j][part]);
            sq_10[lane][j][part] <= SQ_W'(square >>> 4);
          end
        end
        regt_10[lane] <= regt_9[lane];
      end
    end

    // Stage 11: energy per component
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          q_11[lane][j] <= Q_W'(sq_10[lane][j][0]) + Q_W'(sq_10[lane][j][1]);
        end
        regt_11[lane] <= regt_10[lane];
      end
    end

    // Stage 12: remove the regularization
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          term_12[lane][j] <= TERM_W'(q_11[lane][j]) - TERM_W'(regt_11[lane][j]);
        end
      end
    end

    // Stages 13 to 15: adder tree
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int index = 0; index < 4; index++) begin
          sum_13[lane][index] <= D_W'(term_12[lane][2*index]) + D_W'(term_12[lane][2*index+1]);
        end
        for (int index = 0; index < 2; index++) begin
          sum_14[lane][index] <= sum_13[lane][2*index] + sum_13[lane][2*index+1];
        end
        sum_15[lane] <= sum_14[lane][0] + sum_14[lane][1];
      end
    end

  end

  // y0 is read where stage 8 needs it
  assign y0_tag = tag[7];

  assign out_valid   = valid[STAGES];
  assign out_last    = last[STAGES];
  assign out_phase   = phase[STAGES];
  assign out_tag     = tag[STAGES];
  assign out_lane_ok = lane_ok[STAGES];
  assign out_d       = sum_15;
  assign out_bits    = bits[STAGES];
  assign out_clips   = clips[STAGES];
  assign busy        = |valid;

endmodule
