// QR pivot scaling

module tdm_qr_scale
  import tdm_pkg::*;
#(
  parameter  int unsigned EXP_W = 5,
  localparam int unsigned ROWS = NUM_ANT + MAX_LAYERS,
  localparam int unsigned ROOT_NORM_W = 16
) (
  input  logic                     clk,
  input  logic                     pivot_load,
  input  tdm_cval_t [    ROWS-1:0] pivot_data,
  input  logic                     root_load,
  input  logic [ RCP_MANT_W-1:0]   root_mant,
  input  logic [      EXP_W-1:0]   root_exp,
  input  logic [ROOT_NORM_W-1:0]   root_norm,
  input  logic                     round,
  output tdm_cval_t [    ROWS-1:0] unit,
  output logic [      VAL_W-1:0]   diag,
  output tdm_rcp_t                 rcp
);

  localparam int unsigned UNIT_PROD_W = VAL_W + RCP_MANT_W + 1;
  localparam int unsigned DIAG_PROD_W = ROOT_NORM_W + RCP_MANT_W;
  localparam int unsigned RCP_BIAS = 14;
  localparam int unsigned DIAG_BASE = 30;
  localparam int unsigned MANT_COPIES = 4;

  typedef logic signed [UNIT_PROD_W-1:0] unit_product_t;

  // Products kept as a sum and a carry word, added in the next stage
  typedef struct packed {
    logic [UNIT_PROD_W-1:0] sum;
    logic [UNIT_PROD_W-1:0] carry;
  } unit_save_t;

  typedef struct packed {
    logic [DIAG_PROD_W-1:0] sum;
    logic [DIAG_PROD_W-1:0] carry;
  } diag_save_t;

  function automatic logic signed [VAL_W-1:0] round_unit(input unit_product_t product,
                                                         input logic [EXP_W-1:0] exp);
    unit_product_t shifted;
    shifted = (product >>> (exp - EXP_W'(2))) + unit_product_t'(1);
    shifted = shifted >>> 1;
    return VAL_W'(shifted);
  endfunction

  tdm_cval_t [ROWS-1:0] pivot_column;
  logic [MANT_COPIES-1:0][RCP_MANT_W-1:0] mant_copy;
  logic [EXP_W-1:0] exp_reg;
  logic [ROOT_NORM_W-1:0] norm_reg;
  logic [ROWS-1:0][1:0][VAL_W-1:0] pivot_part;
  unit_save_t [ROWS-1:0][1:0] unit_word;
  unit_save_t [ROWS-1:0][1:0] unit_part;
  diag_save_t diag_word;
  diag_save_t diag_part;
  unit_product_t [ROWS-1:0][1:0] unit_product;
  logic [DIAG_PROD_W-1:0] diag_product;

  // Pivot column and its root
  always_ff @(posedge clk) begin
    if (pivot_load) begin
      pivot_column <= pivot_data;
    end
    if (root_load) begin
      mant_copy <= {MANT_COPIES{root_mant}};
      exp_reg <= root_exp;
      norm_reg <= root_norm;
    end
  end

  // Scale the pivot column, each root copy serving a group of rows. The unsigned operands are taken as
  // signed ones one bit wider.
  assign pivot_part = pivot_column;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar part = 0; part < 2; part++) begin : g_part
      tdm_qr_product #(
        .FIRST_W (VAL_W),
        .SECOND_W(RCP_MANT_W + 1),
        .SUM_W   (UNIT_PROD_W)
      ) u_product (
        .first (pivot_part[row][part]),
        .second({1'b0, mant_copy[row/(ROWS/MANT_COPIES)]}),
        .sum   (unit_word[row][part].sum),
        .carry (unit_word[row][part].carry)
      );
    end
  end

  tdm_qr_product #(
    .FIRST_W (ROOT_NORM_W + 1),
    .SECOND_W(RCP_MANT_W + 1),
    .SUM_W   (DIAG_PROD_W)
  ) u_diag (
    .first ({1'b0, norm_reg}),
    .second({1'b0, mant_copy[0]}),
    .sum   (diag_word.sum),
    .carry (diag_word.carry)
  );

  always_ff @(posedge clk) begin
    unit_part <= unit_word;
    diag_part <= diag_word;
  end

  // Add the words in every cycle. The sums are read only when the root and the pivot have
  // been steady for two cycles, and an enable here would put a multiplexer on the path of the adders.
  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      for (int part = 0; part < 2; part++) begin
        unit_product[row][part] <= unit_part[row][part].sum + unit_part[row][part].carry;
      end
    end
    diag_product <= diag_part.sum + diag_part.carry;
  end

  // Round the unit column, the diagonal and its reciprocal. Neither saturates: an entry of q stays below
  // 65,542 and the diagonal below 92,800 in magnitude.
  assign diag = VAL_W'(((diag_product >> (DIAG_BASE - int'(exp_reg))) + 1'b1) >> 1);
  assign rcp.mant = mant_copy[0];
  assign rcp.shift = RCP_SHIFT_W'(int'(exp_reg) - RCP_BIAS);

  always_ff @(posedge clk) begin
    if (round) begin
      for (int row = 0; row < ROWS; row++) begin
        unit[row].re <= round_unit(unit_product[row][0], exp_reg);
        unit[row].im <= round_unit(unit_product[row][1], exp_reg);
      end
    end
  end

endmodule
