// QR noise rows, regularization and gain

module tdm_qr_noise
  import tdm_pkg::*;
#(
  parameter  int unsigned EXP_W = 5,
  localparam int unsigned LAYER_INDEX_W = $clog2(MAX_LAYERS)
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic                                  clear,
  input  logic                                  start,
  input  logic [                   RCP_MANT_W-1:0] mant,
  input  logic [                        EXP_W-1:0] exp,
  input  logic [                       NVAR_W-1:0] nvar,
  input  logic [                      LAYER_W-1:0] layers,
  input  tdm_mod_e [MAX_LAYERS-1:0]                mods,
  input  logic [                      SCALE_W-1:0] llr_scale,
  output logic                                  row_valid,
  output logic [                LAYER_INDEX_W-1:0] row_index,
  output logic signed [                    VAL_W-1:0] row_value,
  output logic [MAX_LAYERS-1:0][REG_W-1:0]         reg_c,
  output tdm_gain_t                             gain,
  output logic                                  done
);

  localparam int unsigned SIG_PROD_W = NVAR_W + RCP_MANT_W;
  localparam int unsigned SIG_W = 16;
  localparam int unsigned SCALED_W = SIG_W + 16;
  localparam int unsigned SCALE_SHIFT = 16;
  localparam int unsigned GAIN_BASE = 19;
  localparam logic [SCALED_W-1:0] SCALED_ROUND = 1 << (SCALE_SHIFT - 1);
  localparam int unsigned SQUARE_W = 2 * RCP_MANT_W;
  localparam logic [SQUARE_W-1:0] SQUARE_ROUND = 1 << 14;
  localparam int unsigned OPERAND_W = 16;
  localparam int unsigned PRODUCTS = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PRODUCT,
    ST_SIGMA,
    ST_ROWS,
    ST_DONE
  } state_e;

  // Products kept as a sum and a carry word, added at SCALED_W bits in the next stage
  typedef struct packed {
    logic [SCALED_W-1:0] sum;
    logic [SCALED_W-1:0] carry;
  } save_t;

  function automatic logic [SCALED_W-1:0] join_parts(input save_t parts);
    return parts.sum + parts.carry;
  endfunction

  state_e state;
  save_t sig_part;
  save_t square_part;
  logic [RCP_MANT_W-1:0] square;
  logic [RCP_MANT_W-1:0] mant_reg;
  logic [EXP_W-1:0] exp_reg;
  logic [SIG_W-1:0] sig;
  logic [LAYER_INDEX_W-1:0] index;
  logic select_valid;
  logic select_last;
  logic [LAYER_INDEX_W-1:0] select_index;
  logic [OPERAND_W-1:0] scale;
  logic [OPERAND_W-1:0] scale_sq;
  logic scaled_valid;
  logic scaled_last;
  logic [LAYER_INDEX_W-1:0] scaled_index;
  save_t sig_scaled_part;
  save_t reg_scaled_part;
  logic [PRODUCTS-1:0][OPERAND_W-1:0] product_first;
  logic [PRODUCTS-1:0][OPERAND_W-1:0] product_second;
  save_t [PRODUCTS-1:0] product;
  logic [SCALED_W-1:0] sig_scaled;
  logic [SCALED_W-1:0] reg_scaled;

  // Multiply the unsigned operands as signed ones one bit wider
  assign product_first = {nvar, sig, mant_reg, nvar};
  assign product_second = {scale_sq, scale, mant_reg, mant_reg};

  for (genvar term = 0; term < PRODUCTS; term++) begin : g_product
    tdm_qr_product #(
      .FIRST_W (OPERAND_W + 1),
      .SECOND_W(OPERAND_W + 1),
      .SUM_W   (SCALED_W)
    ) u_product (
      .first ({1'b0, product_first[term]}),
      .second({1'b0, product_second[term]}),
      .sum   (product[term].sum),
      .carry (product[term].carry)
    );
  end

  // Sequence: the root products, sigma, then one layer a cycle
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= ST_IDLE;
      index <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_PRODUCT;
          end
        end
        ST_PRODUCT: begin
          state <= ST_SIGMA;
        end
        ST_SIGMA: begin
          state <= ST_ROWS;
          index <= '0;
        end
        ST_ROWS: begin
          index <= index + 1'b1;
          if (index == LAYER_INDEX_W'(MAX_LAYERS - 1)) begin
            state <= ST_DONE;
          end
        end
        default: begin
          if (start) begin
            state <= ST_PRODUCT;
          end
        end
      endcase
    end
  end

  // Products of the root
  always_ff @(posedge clk) begin
    if (start) begin
      mant_reg <= mant;
      exp_reg <= exp;
    end
  end

  always_ff @(posedge clk) begin
    sig_part <= product[0];
    square_part <= product[1];
  end

  // Round sigma and the squared root
  always_ff @(posedge clk) begin
    if (state == ST_SIGMA) begin
      if (nvar == '0) begin
        sig <= '0;
      end else begin
        sig <= SIG_W'(((SIG_PROD_W'(join_parts(sig_part)) >> (9 + exp_reg)) + 1'b1) >> 1);
      end
      square <= RCP_MANT_W'((SQUARE_W'(join_parts(square_part)) + SQUARE_ROUND) >> 15);
    end
  end

  // Form the gain, the product in the first row cycle and its add in the second
  logic [GAIN_MANT_W-1:0] gain_sum;
  logic [GAIN_MANT_W-1:0] gain_carry;
  logic [GAIN_MANT_W-1:0] gain_sum_reg;
  logic [GAIN_MANT_W-1:0] gain_carry_reg;

  tdm_qr_product #(
    .FIRST_W (RCP_MANT_W + 1),
    .SECOND_W(SCALE_W + 1),
    .SUM_W   (GAIN_MANT_W)
  ) u_gain (
    .first ({1'b0, square}),
    .second({1'b0, llr_scale}),
    .sum   (gain_sum),
    .carry (gain_carry)
  );

  always_ff @(posedge clk) begin
    if (state == ST_ROWS && index == '0) begin
      gain_sum_reg <= gain_sum;
      gain_carry_reg <= gain_carry;
      gain.shift <= GAIN_SHIFT_W'(GAIN_BASE + 2 * int'(exp_reg));
    end
    if (state == ST_ROWS && index == LAYER_INDEX_W'(1)) begin
      gain.mant <= gain_sum_reg + gain_carry_reg;
    end
  end

  // Select the scales of each layer
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      select_valid <= 1'b0;
      select_last <= 1'b0;
      scaled_valid <= 1'b0;
      scaled_last <= 1'b0;
    end else begin
      select_valid <= (state == ST_ROWS);
      select_last <= (state == ST_ROWS) && (index == LAYER_INDEX_W'(MAX_LAYERS - 1));
      scaled_valid <= select_valid;
      scaled_last <= select_last;
    end
  end

  always_ff @(posedge clk) begin
    scale <= mod_scale(mods[index]);
    scale_sq <= mod_scale_sq(mods[index]);
    select_index <= index;
  end

  // Scale sigma and the variance per layer
  always_ff @(posedge clk) begin
    sig_scaled_part <= product[2];
    reg_scaled_part <= product[3];
    scaled_index <= select_index;
  end

  assign sig_scaled = join_parts(sig_scaled_part) + SCALED_ROUND;
  assign reg_scaled = join_parts(reg_scaled_part) + SCALED_ROUND;

  // Write one noise row and one constant
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row_valid <= 1'b0;
      done <= 1'b0;
    end else begin
      row_valid <= scaled_valid && ({1'b0, scaled_index} < layers);
      if (start) begin
        done <= 1'b0;
      end else if (scaled_last) begin
        done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    row_index <= scaled_index;
    row_value <= VAL_W'(sig_scaled >> SCALE_SHIFT);
    if (scaled_valid) begin
      if ({1'b0, scaled_index} < layers) begin
        reg_c[scaled_index] <= REG_W'(reg_scaled >> SCALE_SHIFT);
      end else begin
        reg_c[scaled_index] <= '0;
      end
    end
  end

endmodule
