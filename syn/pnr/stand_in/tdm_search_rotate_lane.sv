// Front end rotation lane stand-in for layout

module tdm_search_rotate_lane
  import tdm_pkg::*;
(
  input  logic                         clk,
  input  logic                         advance,
  input  logic                         compute,
  input  tdm_cval_t [NUM_ANT-1:0]      coefficient,
  input  tdm_c16_t  [NUM_ANT-1:0]      y,
  input  tdm_cval_t                    shift,
  input  logic                         used,
  output logic signed [1:0][VAL_W-1:0] result
);

  localparam int unsigned RESULT_W = 2 * VAL_W;
  localparam int unsigned DATA_W = $bits(tdm_cval_t) * (NUM_ANT + 1) + $bits(tdm_c16_t) * NUM_ANT + 2;

  logic [DATA_W-1:0] data;
  logic [RESULT_W-1:0] folded;

  // Fold every input onto the result width
  assign data = {coefficient, y, shift, compute, used};

  always_comb begin
    folded = '0;
    for (int index = 0; index < DATA_W; index++) begin
      folded[index%RESULT_W] = folded[index%RESULT_W] ^ data[index];
    end
  end

  // Drive the result from a register, as the lane does
  always_ff @(posedge clk) begin
    if (advance) begin
      result <= folded;
    end
  end

endmodule
