// LLR regularization term stand-in for layout

module tdm_llr_energy
  import tdm_pkg::*;
#(
  localparam int unsigned UC_W = 5,
  localparam int unsigned REGT_W = REG_W + 9
) (
  input  logic                                   clk,
  input  logic                                   advance,

  input  logic [MAX_LAYERS-1:0][1:0][UC_W-1:0]   uc,
  input  logic                                   bank_8,
  input  logic [LAYER_W-1:0]                     layers_8,
  input  logic [1:0][MAX_LAYERS-1:0][REG_W-1:0]  bank_reg,

  output logic [MAX_LAYERS-1:0][REGT_W-1:0]      regt
);

  localparam int unsigned OUT_W = MAX_LAYERS * REGT_W;
  localparam int unsigned DATA_W = MAX_LAYERS * 2 * UC_W + 1 + LAYER_W + 2 * MAX_LAYERS * REG_W;

  logic [DATA_W-1:0] data;
  logic [OUT_W-1:0] folded;

  // Fold every input onto the output width
  assign data = {uc, bank_8, layers_8, bank_reg};

  always_comb begin
    folded = '0;
    for (int index = 0; index < DATA_W; index++) begin
      folded[index%OUT_W] = folded[index%OUT_W] ^ data[index];
    end
  end

  // Drive the output from a register, as the row does
  always_ff @(posedge clk) begin
    if (advance) begin
      regt <= folded;
    end
  end

endmodule
