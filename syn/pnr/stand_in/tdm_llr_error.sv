// LLR error row stand-in for layout

module tdm_llr_error
  import tdm_pkg::*;
#(
  parameter int unsigned ROW = 0,
  localparam int unsigned UC_W = 5,
  localparam int unsigned E_W = 20
) (
  input  logic                                   clk,
  input  logic                                   advance,

  input  logic [MAX_LAYERS-1:0][1:0][UC_W-1:0]   clipped,
  input  logic                                   bank_6,
  input  logic [LAYER_W-1:0]                     layers_6,
  input  logic [LAYER_W-1:0]                     layers_12,
  input  logic                                   lane_ok_6,
  input  tdm_cval_t [1:0][MAX_LAYERS-1:0]        r_row,
  input  tdm_cval_t                              y0,

  output logic [1:0][E_W-1:0]                    e
);

  localparam int unsigned OUT_W = 2 * E_W;
  localparam int unsigned DATA_W = MAX_LAYERS * 2 * UC_W + 2 + 2 * LAYER_W + (2 * MAX_LAYERS + 1) * $bits(tdm_cval_t);

  logic [DATA_W-1:0] data;
  logic [OUT_W-1:0] folded;

  // Fold every input onto the output width
  assign data = {clipped, bank_6, layers_6, layers_12, lane_ok_6, r_row, y0};

  always_comb begin
    folded = '0;
    for (int index = 0; index < DATA_W; index++) begin
      folded[index%OUT_W] = folded[index%OUT_W] ^ data[index];
    end
  end

  // Drive the output from a register, as the row does
  always_ff @(posedge clk) begin
    if (advance) begin
      e <= folded;
    end
  end

endmodule
