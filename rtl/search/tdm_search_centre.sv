// Survivor centres

module tdm_search_centre #(
  parameter int unsigned LEVEL = 0,
  parameter int unsigned LEVELS = tdm_pkg::NUM_LEVELS,
  parameter int unsigned LANES = 2,
  parameter int unsigned INDEX_W = 3,
  parameter int unsigned SLOT_W = 2,
  localparam int unsigned ROW_W = tdm_pkg::VAL_W + 1,
  localparam int unsigned B_W = 20,
  localparam int unsigned X0_W = tdm_pkg::SYM_W + 1
) (
  input  logic                                                   clk,
  input  logic                                                   rst_n,
  input  logic                                                   in_valid,
  input  logic [LANES-1:0]                                       in_lane_valid,
  input  logic [LANES-1:0][INDEX_W-1:0]                          in_index,
  input  logic [SLOT_W-1:0]                                      in_slot,
  input  logic                                                   in_last,
  input  logic signed [LANES-1:0][LEVELS-1:0][tdm_pkg::SYM_W-1:0] in_sym,
  input  logic signed [LEVELS-1:0][ROW_W-1:0]                    in_row,
  input  logic signed [tdm_pkg::VAL_W-1:0]                       in_yred,
  input  tdm_pkg::tdm_rcp_t                                      in_rcp,
  output logic                                                   out_valid,
  output logic [LANES-1:0]                                       out_lane_valid,
  output logic [LANES-1:0][INDEX_W-1:0]                          out_index,
  output logic [SLOT_W-1:0]                                      out_slot,
  output logic                                                   out_last,
  output logic signed [LANES-1:0][B_W-1:0]                       out_b,
  output logic signed [LANES-1:0][X0_W-1:0]                      out_x0,
  output logic [LANES-1:0]                                       out_dir
);

  import tdm_pkg::*;

  localparam int unsigned TREE_N = 1 << $clog2(LEVELS);
  localparam int unsigned TREE_DEPTH = $clog2(TREE_N);
  localparam int unsigned PROD_W = ROW_W + SYM_W;
  // Row entries reach 2^17 and symbols 2^9 in magnitude, so a product needs one bit less
  localparam int unsigned TERM_W = PROD_W - 1;
  localparam int unsigned SUM_W = PROD_W + TREE_DEPTH + 1;
  localparam int unsigned CEN_PROD_W = B_W + RCP_MANT_W + 1;
  localparam int unsigned LEFT_MAX = 18;
  localparam int unsigned RIGHT_MAX = CEN_PROD_W;
  localparam int unsigned SHIFTED_W = CEN_PROD_W + LEFT_MAX;
  localparam int unsigned CEN_W = 18;
  localparam int unsigned SHIFT_SUM_W = RCP_SHIFT_W + 2;
  localparam int unsigned SYM_LOW_W = 5;
  localparam int unsigned MANT_LOW_W = RCP_MANT_W / 2;
  localparam int unsigned PART_W = B_W + MANT_LOW_W + 1;
  // Stages: operands, partial products, products, adder tree, cancel, centre partial products,
  // centre product, shift, round, integer
  localparam int unsigned STAGES = TREE_DEPTH + 9;

  typedef logic signed [LANES-1:0][TREE_N-1:0][SUM_W-1:0] tree_t;

  localparam logic signed [SUM_W:0] B_HIGH = (SUM_W + 1)'(2 ** (B_W - 1) - 1);
  localparam logic signed [SUM_W:0] B_LOW = -(SUM_W + 1)'(2 ** (B_W - 1));
  localparam logic signed [SHIFTED_W-1:0] CEN_HIGH = SHIFTED_W'(2 ** (CEN_W - 1) - 1);
  localparam logic signed [SHIFTED_W-1:0] CEN_LOW = -SHIFTED_W'(2 ** (CEN_W - 1));

  function automatic logic signed [B_W-1:0] sat_b(logic signed [SUM_W:0] value);
    if (value > B_HIGH) begin
      return {1'b0, {(B_W - 1) {1'b1}}};
    end
    if (value < B_LOW) begin
      return {1'b1, {(B_W - 1) {1'b0}}};
    end
    return value[B_W-1:0];
  endfunction

  function automatic logic signed [CEN_W-1:0] sat_centre(logic signed [SHIFTED_W-1:0] value);
    if (value > CEN_HIGH) begin
      return {1'b0, {(CEN_W - 1) {1'b1}}};
    end
    if (value < CEN_LOW) begin
      return {1'b1, {(CEN_W - 1) {1'b0}}};
    end
    return value[CEN_W-1:0];
  endfunction

  // Sideband along the pipeline
  logic [STAGES:0] valid;
  logic [STAGES:0] last;
  logic [STAGES:0][SLOT_W-1:0] slot;
  logic [STAGES:0][LANES-1:0] lane_valid;
  logic [STAGES:0][LANES-1:0][INDEX_W-1:0] index;
  logic signed [TREE_DEPTH+2:0][VAL_W-1:0] yred;
  tdm_rcp_t [TREE_DEPTH+4:0] rcp;

  assign valid[0] = in_valid;
  assign last[0] = in_last;
  assign slot[0] = in_slot;
  assign lane_valid[0] = in_lane_valid;
  assign index[0] = in_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid[STAGES:1] <= '0;
    end else begin
      valid[STAGES:1] <= valid[STAGES-1:0];
    end
  end

  always_ff @(posedge clk) begin
    last[STAGES:1] <= last[STAGES-1:0];
    slot[STAGES:1] <= slot[STAGES-1:0];
    lane_valid[STAGES:1] <= lane_valid[STAGES-1:0];
    index[STAGES:1] <= index[STAGES-1:0];
  end

  // Operands
  logic signed [LANES-1:0][LEVELS-1:0][SYM_W-1:0] sym_q;
  logic signed [LEVELS-1:0][ROW_W-1:0] row_q;

  always_ff @(posedge clk) begin
    sym_q <= in_sym;
    row_q <= in_row;
    yred[0] <= in_yred;
    rcp[0] <= in_rcp;
  end

  // Interference partial products, split at bit SYM_LOW_W of the symbol
  logic signed [LANES-1:0][TREE_N-1:0][PROD_W-1:0] part_high;
  logic signed [LANES-1:0][TREE_N-1:0][PROD_W-1:0] part_low;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned level = 0; level < TREE_N; level++) begin
        if (level > LEVEL && level < LEVELS) begin
          part_high[lane][level] <= PROD_W'($signed(row_q[level])
                                          * $signed(sym_q[lane][level][SYM_W-1:SYM_LOW_W]));
          part_low[lane][level] <= PROD_W'($signed(row_q[level])
                                         * $signed({1'b0, sym_q[lane][level][SYM_LOW_W-1:0]}));
        end else begin
          part_high[lane][level] <= '0;
          part_low[lane][level] <= '0;
        end
      end
    end
    yred[1] <= yred[0];
    rcp[1] <= rcp[0];
  end

  // Interference products of the decided levels
  tree_t tree[TREE_DEPTH+1];

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned level = 0; level < TREE_N; level++) begin
        tree[0][lane][level] <= SUM_W'($signed(TERM_W'(($signed(part_high[lane][level]) <<< SYM_LOW_W)
                                                       + $signed(part_low[lane][level]))));
      end
    end
    yred[2] <= yred[1];
    rcp[2] <= rcp[1];
  end

  // Adder tree, one level per stage, each add only as wide as its sum can grow
  for (genvar depth = 0; depth < TREE_DEPTH; depth++) begin : g_tree
    localparam int unsigned ADD_W = TERM_W + depth + 1;

    always_ff @(posedge clk) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned term = 0; term < TREE_N; term++) begin
          if (term < (TREE_N >> (depth + 1))) begin
            tree[depth+1][lane][term] <= SUM_W'($signed(ADD_W'(tree[depth][lane][2*term])
                                                      + ADD_W'(tree[depth][lane][2*term+1])));
          end else begin
            tree[depth+1][lane][term] <= '0;
          end
        end
      end
      yred[depth+3] <= yred[depth+2];
      rcp[depth+3] <= rcp[depth+2];
    end
  end

  // Cancel the interference
  logic signed [LANES-1:0][B_W-1:0] b;
  // Keep one copy of the mantissa per lane, because synthesis would otherwise merge them into one
  // register that drives the centre products of all lanes.
  (* keep *) logic [LANES-1:0][RCP_MANT_W-1:0] mant;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      b[lane] <= sat_b((SUM_W + 1)'($signed(yred[TREE_DEPTH+2]))
                     - (SUM_W + 1)'($signed(tree[TREE_DEPTH][lane][0])));
      mant[lane] <= rcp[TREE_DEPTH+2].mant;
    end
    rcp[TREE_DEPTH+3] <= rcp[TREE_DEPTH+2];
  end

  // Centre partial products, split at bit MANT_LOW_W of the mantissa
  logic signed [LANES-1:0][B_W-1:0] b_hold[4];
  logic signed [LANES-1:0][PART_W-1:0] centre_high;
  logic signed [LANES-1:0][PART_W-1:0] centre_low;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      centre_high[lane] <= $signed(b[lane]) * $signed({1'b0, mant[lane][RCP_MANT_W-1:MANT_LOW_W]});
      centre_low[lane] <= $signed(b[lane]) * $signed({1'b0, mant[lane][MANT_LOW_W-1:0]});
    end
    b_hold[0] <= b;
    rcp[TREE_DEPTH+4] <= rcp[TREE_DEPTH+3];
  end

  // Centre product, and the shift by 19 + rcp.shift clamped both ways
  logic signed [LANES-1:0][CEN_PROD_W-1:0] product;
  logic signed [SHIFT_SUM_W-1:0] amount;
  logic [SHIFT_SUM_W-1:0] left_next;
  logic [SHIFT_SUM_W-1:0] right_next;
  logic [SHIFT_SUM_W-1:0] left;
  logic [SHIFT_SUM_W-1:0] right;
  logic shift_left;

  assign amount = SHIFT_SUM_W'(19) + SHIFT_SUM_W'(rcp[TREE_DEPTH+4].shift);
  assign left_next = (-amount > $signed(SHIFT_SUM_W'(LEFT_MAX))) ? SHIFT_SUM_W'(LEFT_MAX) : -amount;
  assign right_next = (amount - 1 > $signed(SHIFT_SUM_W'(RIGHT_MAX))) ? SHIFT_SUM_W'(RIGHT_MAX)
                                                                       : amount - 1;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      product[lane] <= (CEN_PROD_W'($signed(centre_high[lane])) <<< MANT_LOW_W)
                     + CEN_PROD_W'($signed(centre_low[lane]));
    end
    left <= left_next;
    right <= right_next;
    shift_left <= (amount <= 0);
    b_hold[1] <= b_hold[0];
  end

  // Shift, keeping one bit for the rounding
  logic signed [LANES-1:0][SHIFTED_W-1:0] shifted;
  logic round_up;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (shift_left) begin
        shifted[lane] <= SHIFTED_W'($signed(product[lane])) <<< left;
      end else begin
        shifted[lane] <= SHIFTED_W'($signed(product[lane])) >>> right;
      end
    end
    round_up <= !shift_left;
    b_hold[2] <= b_hold[1];
  end

  // Round half up and saturate
  logic signed [LANES-1:0][CEN_W-1:0] centre;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      centre[lane] <= round_up ? sat_centre(($signed(shifted[lane]) + 1) >>> 1)
                               : sat_centre(shifted[lane]);
    end
    b_hold[3] <= b_hold[2];
  end

  // Nearest integer and direction, ties up
  logic signed [LANES-1:0][CEN_W:0] biased;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      biased[lane] = (CEN_W + 1)'($signed(centre[lane])) + 128;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      out_x0[lane] <= X0_W'($signed(biased[lane]) >>> 8);
      out_dir[lane] <= biased[lane][7];
    end
    out_b <= b_hold[3];
  end

  assign out_valid = valid[STAGES];
  assign out_last = last[STAGES];
  assign out_slot = slot[STAGES];
  assign out_lane_valid = lane_valid[STAGES];
  assign out_index = index[STAGES];

endmodule
