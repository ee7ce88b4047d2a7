// LLR metric sum stand-in for layout

module tdm_llr_sum
  import tdm_pkg::*;
#(
  localparam int unsigned E_W = 20,
  localparam int unsigned REGT_W = REG_W + 9,
  localparam int unsigned TERMS = 2 * MAX_LAYERS,
  localparam int unsigned D_W = 40
) (
  input  logic                                 clk,
  input  logic                                 advance,

  input  logic [TERMS-1:0][E_W-1:0]            e,
  input  logic [MAX_LAYERS-1:0][REGT_W-1:0]    regt,

  output logic [D_W-1:0]                       d
);

  localparam int unsigned DATA_W = TERMS * E_W + MAX_LAYERS * REGT_W;

  logic [DATA_W-1:0] data;
  logic [D_W-1:0] folded;

  // Fold every input onto the output width
  assign data = {e, regt};

  always_comb begin
    folded = '0;
    for (int index = 0; index < DATA_W; index++) begin
      folded[index%D_W] = folded[index%D_W] ^ data[index];
    end
  end

  // Drive the output from a register, as the row does
  always_ff @(posedge clk) begin
    if (advance) begin
      d <= folded;
    end
  end

endmodule
