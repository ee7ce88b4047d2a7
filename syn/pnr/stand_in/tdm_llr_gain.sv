// LLR gain lane stand-in for layout

module tdm_llr_gain
  import tdm_pkg::*;
#(
  localparam int unsigned D_W = 40
) (
  input  logic                    clk,
  input  logic                    advance,

  input  logic [D_W-1:0]          best,
  input  logic [D_W-1:0]          other,
  input  logic [GAIN_MANT_W-1:0]  mant,
  input  logic                    missing,
  input  logic                    beta,
  input  logic [GAIN_SHIFT_W-1:0] shift,
  input  logic [LLR_MAG_W-1:0]    llr_clip,

  output logic [LLR_W-1:0]        llr
);

  localparam int unsigned DATA_W = 2 * D_W + GAIN_MANT_W + 2 + GAIN_SHIFT_W + LLR_MAG_W;

  logic [DATA_W-1:0] data;
  logic [LLR_W-1:0] folded;

  // Fold every input onto the output width
  assign data = {best, other, mant, missing, beta, shift, llr_clip};

  always_comb begin
    folded = '0;
    for (int index = 0; index < DATA_W; index++) begin
      folded[index%LLR_W] = folded[index%LLR_W] ^ data[index];
    end
  end

  // Drive the output from a register, as the lane does
  always_ff @(posedge clk) begin
    if (advance) begin
      llr <= folded;
    end
  end

endmodule
