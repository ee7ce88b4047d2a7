// LLR back-mapping row stand-in for layout

module tdm_llr_map
  import tdm_pkg::*;
#(
  parameter int unsigned ROW = 0,
  localparam int unsigned U_W = TENT_W + SYM_W + 4
) (
  input  logic                                     clk,
  input  logic                                     advance,

  input  logic                                     in_bank,
  input  logic [LAYER_W-1:0]                       in_layers,
  input  logic                                     in_lane_ok,
  input  logic signed [NUM_LEVELS-1:0][SYM_W-1:0]  in_sym,
  input  tdm_cint_t [1:0][MAX_LAYERS-1:0]          t_row,

  output logic [1:0][U_W-1:0]                      u
);

  localparam int unsigned OUT_W = 2 * U_W;
  localparam int unsigned DATA_W = 2 + LAYER_W + NUM_LEVELS * SYM_W + 2 * MAX_LAYERS * $bits(tdm_cint_t);

  logic [DATA_W-1:0] data;
  logic [OUT_W-1:0] folded;

  // Fold every input onto the output width
  assign data = {in_bank, in_layers, in_lane_ok, in_sym, t_row};

  always_comb begin
    folded = '0;
    for (int index = 0; index < DATA_W; index++) begin
      folded[index%OUT_W] = folded[index%OUT_W] ^ data[index];
    end
  end

  // Drive the output from a register, as the row does
  always_ff @(posedge clk) begin
    if (advance) begin
      u <= folded;
    end
  end

endmodule
