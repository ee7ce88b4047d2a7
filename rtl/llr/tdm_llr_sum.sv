// LLR unit metric sum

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

  localparam int unsigned E_HALF_W = E_W / 2;
  localparam int unsigned HIGH_W = E_W;
  localparam int unsigned CROSS_W = E_W;
  localparam int unsigned LOW_W = E_W - 4;
  localparam int unsigned MID_W = 32;
  localparam int unsigned MID_SPLIT = 16;
  localparam int unsigned REGT_SPLIT = 14;
  localparam int unsigned REGT_HIGH_W = REGT_W - REGT_SPLIT;

  typedef logic signed [E_W-1:0] e_t;
  typedef logic signed [CROSS_W+3:0] cross_t;
  typedef logic signed [MID_W-1:0] mid_t;

  // Signed values stay in unpacked arrays, as in tdm_llr_lane
  e_t e_14[TERMS];
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_14;

  // Squares by weight: upper half squared, cross term, lower half squared and floored
  logic [TERMS-1:0][HIGH_W+3:0] high_15;
  cross_t cross_15[TERMS];
  logic [TERMS-1:0][LOW_W+3:0] low_15;
  logic [MAX_LAYERS-1:0][REGT_SPLIT+2:0] regt_low_15;
  logic [MAX_LAYERS-1:0][REGT_HIGH_W+2:0] regt_high_15;
  logic [TERMS/2-1:0][HIGH_W+3:0] high_16;
  cross_t cross_16[TERMS/2];
  logic [TERMS/2-1:0][LOW_W+3:0] low_16;
  logic [MAX_LAYERS/2-1:0][REGT_SPLIT+2:0] regt_low_16;
  logic [MAX_LAYERS/2-1:0][REGT_HIGH_W+2:0] regt_high_16;
  logic [TERMS/4-1:0][HIGH_W+3:0] high_17;
  cross_t cross_17[TERMS/4];
  logic [TERMS/4-1:0][LOW_W+3:0] low_17;
  logic [MAX_LAYERS/4-1:0][REGT_SPLIT+2:0] regt_low_17;
  logic [MAX_LAYERS/4-1:0][REGT_HIGH_W+2:0] regt_high_17;
  logic [TERMS/8-1:0][HIGH_W+3:0] high_18;
  cross_t cross_18[TERMS/8];
  logic [TERMS/8-1:0][LOW_W+3:0] low_18;
  logic [REGT_SPLIT+2:0] regt_low_18;
  logic [REGT_HIGH_W+2:0] regt_high_18;
  logic [HIGH_W+3:0] high_19;
  cross_t cross_19;
  logic [LOW_W+3:0] low_19;
  logic [REGT_W+2:0] regt_19;
  logic [HIGH_W+3:0] high_20;
  mid_t mid_20;
  logic [REGT_W+2:0] regt_20;
  logic [HIGH_W+3:0] high_21;
  mid_t mid_21;
  logic [D_W-1:0] d_22;

  // Stage 14: register the error and the regularization terms
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int term = 0; term < TERMS; term++) begin
        e_14[term] <= e_t'(e[term]);
      end
      regt_14 <= regt;
    end
  end

  // Stage 15: partial products of the squares
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int term = 0; term < TERMS; term++) begin
        logic signed [E_HALF_W-1:0] upper;
        logic signed [E_HALF_W:0] lower;
        logic [2*E_HALF_W-1:0] lower_square;
        upper = e_14[term][E_W-1:E_HALF_W];
        lower = {1'b0, e_14[term][E_HALF_W-1:0]};
        lower_square = e_14[term][E_HALF_W-1:0] * e_14[term][E_HALF_W-1:0];
        high_15[term] <= cross_t'(upper) * cross_t'(upper);
        cross_15[term] <= cross_t'(upper) * cross_t'(lower);
        low_15[term] <= (LOW_W + 4)'(LOW_W'(lower_square >> 4));
      end
      for (int j = 0; j < MAX_LAYERS; j++) begin
        regt_low_15[j] <= (REGT_SPLIT + 3)'(regt_14[j][REGT_SPLIT-1:0]);
        regt_high_15[j] <= (REGT_HIGH_W + 3)'(regt_14[j][REGT_W-1:REGT_SPLIT]);
      end
    end
  end

  // Stages 16 to 19: sums over the RE by weight, pairs a stage. The regularization terms are
  // summed as a lower 14-bit and an upper part, and the carries of the lower part join the
  // upper part at stage 19, so that no carry chain runs over the whole word.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int index = 0; index < TERMS / 2; index++) begin
        high_16[index] <= high_15[2*index] + high_15[2*index+1];
        cross_16[index] <= cross_15[2*index] + cross_15[2*index+1];
        low_16[index] <= low_15[2*index] + low_15[2*index+1];
      end
      for (int index = 0; index < TERMS / 4; index++) begin
        high_17[index] <= high_16[2*index] + high_16[2*index+1];
        cross_17[index] <= cross_16[2*index] + cross_16[2*index+1];
        low_17[index] <= low_16[2*index] + low_16[2*index+1];
      end
      for (int index = 0; index < TERMS / 8; index++) begin
        high_18[index] <= high_17[2*index] + high_17[2*index+1];
        cross_18[index] <= cross_17[2*index] + cross_17[2*index+1];
        low_18[index] <= low_17[2*index] + low_17[2*index+1];
      end
      high_19 <= high_18[0] + high_18[1];
      cross_19 <= cross_18[0] + cross_18[1];
      low_19 <= low_18[0] + low_18[1];
      for (int index = 0; index < MAX_LAYERS / 2; index++) begin
        regt_low_16[index] <= regt_low_15[2*index] + regt_low_15[2*index+1];
        regt_high_16[index] <= regt_high_15[2*index] + regt_high_15[2*index+1];
      end
      for (int index = 0; index < MAX_LAYERS / 4; index++) begin
        regt_low_17[index] <= regt_low_16[2*index] + regt_low_16[2*index+1];
        regt_high_17[index] <= regt_high_16[2*index] + regt_high_16[2*index+1];
      end
      regt_low_18 <= regt_low_17[0] + regt_low_17[1];
      regt_high_18 <= regt_high_17[0] + regt_high_17[1];
      regt_19[REGT_SPLIT-1:0] <= regt_low_18[REGT_SPLIT-1:0];
      regt_19[REGT_W+2:REGT_SPLIT] <= regt_high_18
                                    + (REGT_HIGH_W + 3)'(regt_low_18[REGT_SPLIT+2:REGT_SPLIT]);
    end
  end

  // Stages 20 and 21: every term below bit 16 of d
  always_ff @(posedge clk) begin
    if (advance) begin
      mid_20 <= (MID_W'(cross_19) <<< (E_HALF_W - 3)) + MID_W'(low_19);
      high_20 <= high_19;
      regt_20 <= regt_19;
      mid_21 <= mid_20 - MID_W'(regt_20);
      high_21 <= high_20;
    end
  end

  // Stage 22: the upper squares add to bits 16 and up alone
  always_ff @(posedge clk) begin
    if (advance) begin
      d_22[MID_SPLIT-1:0] <= mid_21[MID_SPLIT-1:0];
      d_22[D_W-1:MID_SPLIT] <= (D_W - MID_SPLIT)'(high_21)
                             + (D_W - MID_SPLIT)'(mid_21 >>> MID_SPLIT);
    end
  end

  assign d = d_22;

endmodule
