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

  localparam int unsigned STAGES = 12;
  localparam int unsigned TV_W = TENT_W + SYM_W + 1;
  localparam int unsigned U_W = TV_W + 3;
  localparam int unsigned UC_W = 5;
  localparam int unsigned RU_W = VAL_W + UC_W + 1;
  localparam int unsigned RS_W = RU_W + 3;
  localparam int unsigned E_W = 20;
  localparam int unsigned SQ_W = 2 * E_W - 4;
  localparam int unsigned REGT_W = REG_W + 9;
  localparam int unsigned Q_W = SQ_W + 1;
  localparam int unsigned TERM_W = Q_W + 1;

  typedef logic signed [TV_W-1:0] tv_t;
  typedef logic signed [U_W-1:0] u_t;
  typedef logic signed [UC_W-1:0] uc_t;
  typedef logic signed [RU_W-1:0] ru_t;
  typedef logic signed [RS_W-1:0] rs_t;
  typedef logic signed [E_W-1:0] e_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [D_W-1:0] d_t;

  // Slot control, one entry per stage
  logic [STAGES:1] valid;
  logic [STAGES:1] last;
  logic [STAGES:1][PHASE_BITS-1:0] phase;
  logic [STAGES:1][TAG_BITS-1:0] tag;
  logic [5:1] bank;
  logic [5:1][LAYER_W-1:0] layers;
  logic [STAGES:1][LANES-1:0] lane_ok;

  // Per-lane data
  tv_t [LANES-1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0][1:0] tv_1;
  u_t [LANES-1:0][MAX_LAYERS-1:0][1:0] u_2;
  logic [MAX_LAYERS-1:0][2:0] half_bits_1;
  logic [MAX_LAYERS-1:0][2:0] half_bits_2;
  uc_t [LANES-1:0][MAX_LAYERS-1:0][1:0] uc_3;
  logic [LANES-1:0][4:0] clips_3;
  ru_t [LANES-1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0][1:0] ru_4;
  uc_t [LANES-1:0][MAX_LAYERS-1:0][1:0] uc_4;
  rs_t [LANES-1:0][MAX_LAYERS-1:0][1:0] rs_5;
  uc_t [LANES-1:0][MAX_LAYERS-1:0][1:0] uc_5;
  e_t [LANES-1:0][MAX_LAYERS-1:0][1:0] e_6;
  logic [LANES-1:0][MAX_LAYERS-1:0][REGT_W-1:0] regt_6;
  logic [LANES-1:0][MAX_LAYERS-1:0][1:0][SQ_W-1:0] sq_7;
  logic [LANES-1:0][MAX_LAYERS-1:0][REGT_W-1:0] regt_7;
  logic [LANES-1:0][MAX_LAYERS-1:0][Q_W-1:0] q_8;
  logic [LANES-1:0][MAX_LAYERS-1:0][REGT_W-1:0] regt_8;
  term_t [LANES-1:0][MAX_LAYERS-1:0] term_9;
  d_t [LANES-1:0][3:0] sum_10;
  d_t [LANES-1:0][1:0] sum_11;
  d_t [LANES-1:0] sum_12;

  // Bits and clip counts ride along from stage 3
  logic [LANES-1:0][SLOT_BITS-1:0] bits_3;
  logic [STAGES:4][LANES-1:0][SLOT_BITS-1:0] bits;
  logic [STAGES:4][LANES-1:0][4:0] clips;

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
      last    <= {last[STAGES-1:1], in_last};
      phase   <= {phase[STAGES-1:1], in_phase};
      tag     <= {tag[STAGES-1:1], in_tag};
      bank    <= {bank[4:1], in_bank};
      layers  <= {layers[4:1], in_layers};
      lane_ok <= {lane_ok[STAGES-1:1], in_lane_ok};
      bits  <= {bits[STAGES-1:4], bits_3};
      clips <= {clips[STAGES-1:4], clips_3};
      half_bits_1 <= in_half_bits;
      half_bits_2 <= half_bits_1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    // Stage 1: products of T and v
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int k = 0; k < MAX_LAYERS; k++) begin
            tdm_cint_t entry;
            logic signed [SYM_W-1:0] v_re;
            logic signed [SYM_W-1:0] v_im;
            entry = bank_t[in_bank][j][k];
            v_re = (k < int'(in_layers)) ? in_sym[lane][2*k] : '0;
            v_im = (k < int'(in_layers)) ? in_sym[lane][2*k+1] : '0;
            tv_1[lane][j][k][0] <= TV_W'(entry.re) * TV_W'(v_re) - TV_W'(entry.im) * TV_W'(v_im);
            tv_1[lane][j][k][1] <= TV_W'(entry.re) * TV_W'(v_im) + TV_W'(entry.im) * TV_W'(v_re);
          end
        end
      end
    end

    // Stage 2: u = T v
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int part = 0; part < 2; part++) begin
            u_t sum;
            sum = '0;
            for (int k = 0; k < MAX_LAYERS; k++) begin
              sum = sum + U_W'(tv_1[lane][j][k][part]);
            end
            u_2[lane][j][part] <= sum;
          end
        end
      end
    end

    // Stage 3: clip to the layer range, count, map to bits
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
            high = (U_W'(1) <<< (half_bits_2[j] - 3'd1)) - U_W'(1);
            low = -(U_W'(1) <<< (half_bits_2[j] - 3'd1));
            if (u_2[lane][j][part] > high) begin
              clipped = UC_W'(high);
            end else if (u_2[lane][j][part] < low) begin
              clipped = UC_W'(low);
            end else begin
              clipped = UC_W'(u_2[lane][j][part]);
            end
            if (j >= int'(layers[2])) begin
              clipped = '0;
            end
            if ((j < int'(layers[2])) && lane_ok[2][lane]
                && ((u_2[lane][j][part] > high) || (u_2[lane][j][part] < low))) begin
              count = count + 5'd1;
            end
            uc_3[lane][j][part] <= clipped;
            part_bits[part] = gray_bits(clipped, half_bits_2[j]);
          end
          for (int bit_index = 0; bit_index < 8; bit_index++) begin
            bits_3[lane][8*j+bit_index] <= part_bits[bit_index%2][bit_index/2];
          end
        end
        clips_3[lane] <= count;
      end
    end

    // Stage 4: products of R and u
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int k = 0; k < MAX_LAYERS; k++) begin
            tdm_cval_t entry;
            entry = bank_r[bank[3]][j][k];
            if (k >= j) begin
              ru_4[lane][j][k][0] <= RU_W'(entry.re) * RU_W'(uc_3[lane][k][0])
                                   - RU_W'(entry.im) * RU_W'(uc_3[lane][k][1]);
              ru_4[lane][j][k][1] <= RU_W'(entry.re) * RU_W'(uc_3[lane][k][1])
                                   + RU_W'(entry.im) * RU_W'(uc_3[lane][k][0]);
            end else begin
              ru_4[lane][j][k] <= '0;
            end
          end
        end
        uc_4[lane] <= uc_3[lane];
      end
    end

    // Stage 5: R u
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int part = 0; part < 2; part++) begin
            rs_t sum;
            sum = '0;
            for (int k = 0; k < MAX_LAYERS; k++) begin
              sum = sum + RS_W'(ru_4[lane][j][k][part]);
            end
            rs_5[lane][j][part] <= sum;
          end
        end
        uc_5[lane] <= uc_4[lane];
      end
    end

    // Stage 6: error vector and regularization term
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          logic [8:0] energy;
          for (int part = 0; part < 2; part++) begin
            logic signed [RS_W:0] error;
            logic signed [VAL_W-1:0] y0_part;
            y0_part = (part == 0) ? y0[j].re : y0[j].im;
            error = (RS_W + 1)'(y0_part) - (RS_W + 1)'(rs_5[lane][j][part]);
            if (j >= int'(layers[5])) begin
              e_6[lane][j][part] <= '0;
            end else if (error > (RS_W + 1)'(2 ** (E_W - 1) - 1)) begin
              e_6[lane][j][part] <= E_W'(2 ** (E_W - 1) - 1);
            end else if (error < -(RS_W + 1)'(2 ** (E_W - 1))) begin
              e_6[lane][j][part] <= E_W'(-(2 ** (E_W - 1)));
            end else begin
              e_6[lane][j][part] <= E_W'(error);
            end
          end
          energy = 9'(((2 * int'(uc_5[lane][j][0]) + 1) * (2 * int'(uc_5[lane][j][0]) + 1))
                    + ((2 * int'(uc_5[lane][j][1]) + 1) * (2 * int'(uc_5[lane][j][1]) + 1)));
          if (j >= int'(layers[5])) begin
            regt_6[lane][j] <= '0;
          end else begin
            regt_6[lane][j] <= REGT_W'(bank_reg[bank[5]][j]) * REGT_W'(energy);
          end
        end
      end
    end

    // Stage 7: squares
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [2*E_W-1:0] square;
            square = (2 * E_W)'(e_6[lane][j][part]) * (2 * E_W)'(e_6[lane][j][part]);
            sq_7[lane][j][part] <= SQ_W'(square >>> 4);
          end
        end
        regt_7[lane] <= regt_6[lane];
      end
    end

    // Stage 8: energy per component
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          q_8[lane][j] <= Q_W'(sq_7[lane][j][0]) + Q_W'(sq_7[lane][j][1]);
        end
        regt_8[lane] <= regt_7[lane];
      end
    end

    // Stage 9: remove the regularization
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int j = 0; j < MAX_LAYERS; j++) begin
          term_9[lane][j] <= TERM_W'(q_8[lane][j]) - TERM_W'(regt_8[lane][j]);
        end
      end
    end

    // Stages 10 to 12: adder tree
    always_ff @(posedge clk) begin
      if (advance) begin
        for (int index = 0; index < 4; index++) begin
          sum_10[lane][index] <= D_W'(term_9[lane][2*index]) + D_W'(term_9[lane][2*index+1]);
        end
        for (int index = 0; index < 2; index++) begin
          sum_11[lane][index] <= sum_10[lane][2*index] + sum_10[lane][2*index+1];
        end
        sum_12[lane] <= sum_11[lane][0] + sum_11[lane][1];
      end
    end

  end

  // y0 is read where stage 6 needs it
  assign y0_tag = tag[5];

  assign out_valid   = valid[STAGES];
  assign out_last    = last[STAGES];
  assign out_phase   = phase[STAGES];
  assign out_tag     = tag[STAGES];
  assign out_lane_ok = lane_ok[STAGES];
  assign out_d       = sum_12;
  assign out_bits    = bits[STAGES];
  assign out_clips   = clips[STAGES];
  assign busy        = |valid;

endmodule
