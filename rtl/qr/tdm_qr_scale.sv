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
  localparam int unsigned SPLIT_W = RCP_MANT_W / 2;
  localparam int unsigned UNIT_PART_W = VAL_W + SPLIT_W + 1;
  localparam int unsigned DIAG_PART_W = ROOT_NORM_W + SPLIT_W;
  localparam int unsigned MANT_COPIES = 4;

  typedef logic signed [UNIT_PROD_W-1:0] unit_product_t;
  typedef logic signed [UNIT_PART_W-1:0] unit_part_t;
  typedef unit_part_t [1:0] unit_pair_t;
  typedef logic [DIAG_PART_W-1:0] diag_part_t;
  typedef diag_part_t [1:0] diag_pair_t;

  function automatic logic signed [VAL_W-1:0] round_unit(input unit_product_t product,
                                                         input logic [EXP_W-1:0] exp);
    unit_product_t shifted;
    shifted = (product >>> (exp - EXP_W'(2))) + unit_product_t'(1);
    shifted = shifted >>> 1;
    return VAL_W'(shifted);
  endfunction

  // Split the root, so that each product is two narrow ones summed in the next stage
  function automatic unit_pair_t split_unit(input logic signed [VAL_W-1:0] value,
                                            input logic [RCP_MANT_W-1:0] mant);
    split_unit[0] = unit_part_t'(value) * unit_part_t'({1'b0, mant[SPLIT_W-1:0]});
    split_unit[1] = unit_part_t'(value) * unit_part_t'({1'b0, mant[RCP_MANT_W-1:SPLIT_W]});
  endfunction

  tdm_cval_t [ROWS-1:0] pivot_column;
  logic [MANT_COPIES-1:0][RCP_MANT_W-1:0] mant_copy;
  logic [EXP_W-1:0] exp_reg;
  logic [ROOT_NORM_W-1:0] norm_reg;
  unit_pair_t [ROWS-1:0][1:0] unit_part;
  diag_pair_t diag_part;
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

  // Scale the pivot column, each root copy serving a group of rows
  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      unit_part[row][0] <= split_unit(pivot_column[row].re, mant_copy[row/(ROWS/MANT_COPIES)]);
      unit_part[row][1] <= split_unit(pivot_column[row].im, mant_copy[row/(ROWS/MANT_COPIES)]);
    end
    diag_part[0] <= DIAG_PART_W'(norm_reg) * DIAG_PART_W'(mant_copy[0][SPLIT_W-1:0]);
    diag_part[1] <= DIAG_PART_W'(norm_reg) * DIAG_PART_W'(mant_copy[0][RCP_MANT_W-1:SPLIT_W]);
  end

  // Sum the partial products in every cycle. The sums are read only when the root and the pivot have
  // been steady for two cycles, and an enable here would put a multiplexer on the path of the adders.
  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      for (int part = 0; part < 2; part++) begin
        unit_product[row][part] <= (unit_product_t'(unit_part[row][part][1]) <<< SPLIT_W)
                                   + unit_product_t'(unit_part[row][part][0]);
      end
    end
    diag_product <= (DIAG_PROD_W'(diag_part[1]) << SPLIT_W) + DIAG_PROD_W'(diag_part[0]);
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
