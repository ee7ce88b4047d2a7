// Size-reduction coefficient cone of the LLL core

module tdm_lll_round_shift_cone
  import tdm_pkg::*;
(
  input  logic signed [23:0]           x,
  input  logic        [RCP_MANT_W-1:0] mant,
  input  logic        [5:0]            shift,
  output logic signed [40:0]           rounded,
  output logic signed [15:0]           mu
);

  // Working formats of tdm_lll_core
  localparam int unsigned WORK_W = 24;
  localparam int unsigned MU_W = 16;
  localparam int unsigned MANT_S_W = RCP_MANT_W + 1;
  localparam int unsigned SR_PROD_W = WORK_W + MANT_S_W;
  localparam longint MU_MAX = (longint'(1) <<< (MU_W - 1)) - 1;

  logic signed [SR_PROD_W-1:0] product;

  // Round at a variable position, ties up
  function automatic logic signed [SR_PROD_W-1:0] round_shift(input logic signed [SR_PROD_W-1:0] value,
                                                              input logic [5:0] shift);
    logic signed [SR_PROD_W:0] biased;
`ifdef MUTATED
    biased = (SR_PROD_W - 1)'(value) + ((SR_PROD_W + 1)'(1) <<< (shift - 6'd1));
`else
    biased = (SR_PROD_W + 1)'(value) + ((SR_PROD_W + 1)'(1) <<< (shift - 6'd1));
`endif
    return SR_PROD_W'(biased >>> shift);
  endfunction

  function automatic logic signed [MU_W-1:0] sat_mu(input logic signed [SR_PROD_W-1:0] value);
    if (value > SR_PROD_W'(MU_MAX)) begin
      return MU_W'(MU_MAX);
    end else if (value < -SR_PROD_W'(MU_MAX) - SR_PROD_W'(1)) begin
      return MU_W'(-MU_MAX - 1);
    end
    return value[MU_W-1:0];
  endfunction

  // The only value that the product register is ever given
  assign product = SR_PROD_W'(x) * SR_PROD_W'(signed'({1'b0, mant}));

  assign rounded = round_shift(product, shift);
  assign mu = sat_mu(rounded);

endmodule
