// LLR unit regularization term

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

  localparam int unsigned ENERGY_W = 9;
  localparam int unsigned ENERGY_SPLIT = 5;

  logic [MAX_LAYERS-1:0][1:0][UC_W-1:0] uc_8;
  logic [MAX_LAYERS-1:0][ENERGY_W-1:0] energy_9;
  logic [MAX_LAYERS-1:0][REG_W-1:0] reg_9;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_low_10;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_high_10;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_11;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_12;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_13;

  // Square of 2u + 1 for one part of a clipped component
  function automatic logic [7:0] odd_square(logic [UC_W-1:0] u);
    logic [UC_W:0] s;
    logic [UC_W-1:0] magnitude;
    logic [7:0] square;
    s = {u, 1'b1};
    magnitude = s[UC_W] ? UC_W'(-s) : UC_W'(s);
    square = magnitude * magnitude;
    return square;
  endfunction

  // Stage 8: the clipped components
  always_ff @(posedge clk) begin
    if (advance) begin
      uc_8 <= uc;
    end
  end

  // Stage 9: symbol energy and the regularization constant
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        energy_9[j] <= ENERGY_W'(odd_square(uc_8[j][0])) + ENERGY_W'(odd_square(uc_8[j][1]));
        reg_9[j] <= (j < int'(layers_8)) ? bank_reg[bank_8][j] : '0;
      end
    end
  end

  // Stages 10 to 13: the regularization term as two partial products and their sum
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        regt_low_10[j] <= reg_9[j] * energy_9[j][ENERGY_SPLIT-1:0];
        regt_high_10[j] <= reg_9[j] * energy_9[j][ENERGY_W-1:ENERGY_SPLIT];
        regt_11[j] <= regt_low_10[j] + (regt_high_10[j] << ENERGY_SPLIT);
      end
      regt_12 <= regt_11;
      regt_13 <= regt_12;
    end
  end

  assign regt = regt_13;

endmodule
