// LLL Lovasz test datapath

module tdm_lll_lovasz
  import tdm_pkg::*;
#(
  parameter  int unsigned WORK_W = 24,
  localparam int unsigned N2_W   = 2 * WORK_W
) (
  input  logic                      clk,

  input  logic                      load_operand,
  input  logic                      square,
  input  logic                      sum,
  input  logic                      scale,
  input  logic [DELTA_W-1:0]        delta,

  input  logic signed [WORK_W-1:0]  sel_a_re,
  input  logic signed [WORK_W-1:0]  sel_a_im,
  input  logic signed [WORK_W-1:0]  sel_b,
  input  logic signed [WORK_W-1:0]  sel_c,
  input  tdm_rcp_t                  sel_rcp_b,
  input  tdm_rcp_t                  sel_rcp_c,

  output logic                      passes,
  output logic [N2_W-1:0]           n2,
  output logic signed [WORK_W-1:0]  a_re,
  output logic signed [WORK_W-1:0]  a_im,
  output logic signed [WORK_W-1:0]  c_val,
  output tdm_rcp_t                  rcp_b,
  output tdm_rcp_t                  rcp_c
);

  localparam int unsigned SPLIT = 12;
  localparam int unsigned CMP_W = N2_W + 8;
  localparam int unsigned PART_W = 2 * SPLIT + 2;

  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [PART_W-1:0] part_t;

  // Operands in the order a.re, a.im, c, b
  work_t operand [4];
  part_t sq_high [4];
  part_t sq_middle [4];
  part_t sq_low [4];
  logic [N2_W-1:0] b2;
  logic [CMP_W-1:0] lhs;
  logic [CMP_W-1:0] rhs;

  function automatic logic [N2_W-1:0] square_sum(input part_t high, input part_t middle, input part_t low);
    return (N2_W'(high) << (2 * SPLIT)) + (N2_W'(middle) << (SPLIT + 1)) + N2_W'(low);
  endfunction

  assign a_re = operand[0];
  assign a_im = operand[1];
  assign c_val = operand[2];

  // Register the pair
  always_ff @(posedge clk) begin
    if (load_operand) begin
      operand[0] <= sel_a_re;
      operand[1] <= sel_a_im;
      operand[2] <= sel_c;
      operand[3] <= sel_b;
      rcp_b <= sel_rcp_b;
      rcp_c <= sel_rcp_c;
    end
  end

  // Square each operand from its two halves
  always_ff @(posedge clk) begin
    if (square) begin
      for (int index = 0; index < 4; index++) begin
        sq_high[index] <= $signed(operand[index][WORK_W-1:SPLIT]) * $signed(operand[index][WORK_W-1:SPLIT]);
        sq_middle[index] <= $signed(operand[index][WORK_W-1:SPLIT]) * $signed({1'b0, operand[index][SPLIT-1:0]});
        sq_low[index] <= $signed({1'b0, operand[index][SPLIT-1:0]}) * $signed({1'b0, operand[index][SPLIT-1:0]});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum) begin
      n2 <= square_sum(sq_high[0], sq_middle[0], sq_low[0]) + square_sum(sq_high[1], sq_middle[1], sq_low[1])
            + square_sum(sq_high[2], sq_middle[2], sq_low[2]);
      b2 <= square_sum(sq_high[3], sq_middle[3], sq_low[3]);
    end
  end

  // Scale both sides, 100 n2 against delta b^2
  always_ff @(posedge clk) begin
    if (scale) begin
      lhs <= (CMP_W'(n2) << 6) + (CMP_W'(n2) << 5) + (CMP_W'(n2) << 2);
      rhs <= CMP_W'(b2) * CMP_W'(delta);
    end
  end

  assign passes = lhs >= rhs;

endmodule
