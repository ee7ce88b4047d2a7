// LLR unit metric lane

module tdm_llr_lane
  import tdm_pkg::*;
#(
  localparam int unsigned STAGES = 22,
  localparam int unsigned D_W = 40,
  localparam int unsigned SLOT_BITS = 8 * MAX_LAYERS
) (
  input  logic                                              clk,
  input  logic                                              advance,

  input  logic                                              in_bank,
  input  logic [LAYER_W-1:0]                                in_layers,
  input  logic                                              in_lane_ok,
  input  logic signed [NUM_LEVELS-1:0][SYM_W-1:0]           in_sym,
  input  logic                                              bank_6,
  input  logic                                              bank_8,
  input  logic [LAYER_W-1:0]                                layers_6,
  input  logic [LAYER_W-1:0]                                layers_8,
  input  logic [LAYER_W-1:0]                                layers_12,
  input  logic [MAX_LAYERS-1:0][2:0]                        half_bits_6,
  input  logic [MAX_LAYERS-1:0][2:0]                        half_bits_7,
  input  logic                                              lane_ok_6,

  input  tdm_cint_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0]   bank_t,
  input  tdm_cval_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0]   bank_r,
  input  logic [1:0][MAX_LAYERS-1:0][REG_W-1:0]             bank_reg,
  input  tdm_cval_t [MAX_LAYERS-1:0]                        y0,

  output logic [D_W-1:0]                                    d,
  output logic [SLOT_BITS-1:0]                              bits,
  output logic [4:0]                                        clips
);

  localparam int unsigned P_W = TENT_W + SYM_W;
  localparam int unsigned CP_W = P_W + 1;
  localparam int unsigned U_W = CP_W + 3;
  localparam int unsigned UC_W = 5;
  localparam int unsigned E_W = 20;
  localparam int unsigned ENERGY_W = 9;
  localparam int unsigned ENERGY_SPLIT = 5;
  localparam int unsigned REGT_W = REG_W + ENERGY_W;
  localparam int unsigned TERMS = 2 * MAX_LAYERS;

  typedef logic signed [U_W-1:0] u_t;
  typedef logic signed [UC_W-1:0] uc_t;
  typedef logic signed [E_W-1:0] e_t;

  // Keep signed values in unpacked arrays, and the real and imaginary parts of T and R apart. Tools
  // differ on the signedness of an element of a packed array of a signed type or of a packed struct
  // member, and the extensions, products and comparisons below depend on it.
  // Cast both operands of a signed product to the product width as well. Inside the full top, the
  // model that Verilator builds otherwise multiplies operands that the context widens as if they
  // were unsigned.

  // Back-mapping and error rows
  logic [MAX_LAYERS-1:0][1:0][U_W-1:0] map_u;
  logic [MAX_LAYERS-1:0][1:0][UC_W-1:0] clipped_7;
  logic [MAX_LAYERS-1:0][1:0] outside_7;
  logic [MAX_LAYERS-1:0][1:0][E_W-1:0] row_e;
  u_t u_6[MAX_LAYERS][2];

  // Clipping
  uc_t uc_7[MAX_LAYERS][2];
  logic [4:0] clips_7;
  uc_t uc_8[MAX_LAYERS][2];

  // Symbol energy and the regularization term
  logic [MAX_LAYERS-1:0][ENERGY_W-1:0] energy_9;
  logic [MAX_LAYERS-1:0][REG_W-1:0] reg_9;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_low_10;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_high_10;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_11;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_12;
  e_t e_13[TERMS];
  logic [TERMS-1:0][E_W-1:0] sum_e;
  logic [MAX_LAYERS-1:0][REGT_W-1:0] regt_13;

  // Bits and clip counts ride along
  logic [SLOT_BITS-1:0] bits_8;
  logic [STAGES:9][SLOT_BITS-1:0] bits_pipe;
  logic [STAGES:8][4:0] clips_pipe;

  // Gray bits of one part, b0 first
  function automatic logic [3:0] gray_bits(uc_t u, logic [2:0] half);
    logic [3:0] result;
    logic [4:0] magnitude;
    logic [4:0] threshold;
    logic signed [UC_W:0] s;
    s = {u, 1'b1};
    result = '0;
    result[0] = u[UC_W-1];
    magnitude = s[UC_W] ? 5'(-s) : 5'(s);
    for (int level = 1; level < 4; level++) begin
      if (3'(level) < half) begin
        threshold = 5'(1) << (half - 3'(level));
        result[level] = magnitude > threshold;
        magnitude = (magnitude > threshold) ? magnitude - threshold : threshold - magnitude;
      end
    end
    return result;
  endfunction

  // Square of 2u + 1 for one part of a clipped component
  function automatic logic [7:0] odd_square(uc_t u);
    logic signed [UC_W:0] s;
    logic [UC_W-1:0] magnitude;
    logic [7:0] square;
    s = {u, 1'b1};
    magnitude = s[UC_W] ? UC_W'(-s) : UC_W'(s);
    square = magnitude * magnitude;
    return square;
  endfunction

  // Back-mapping, one row of T a module
  for (genvar j = 0; j < MAX_LAYERS; j++) begin : g_map
    tdm_llr_map #(
      .ROW(j)
    ) u_map (
      .clk       (clk),
      .advance   (advance),
      .in_bank   (in_bank),
      .in_layers (in_layers),
      .in_lane_ok(in_lane_ok),
      .in_sym    (in_sym),
      .t_row     ({bank_t[1][j], bank_t[0][j]}),
      .u         (map_u[j])
    );

    for (genvar part = 0; part < 2; part++) begin : g_part
      assign u_6[j][part] = u_t'(map_u[j][part]);
    end
  end

  // Stage 7: clip to the layer range and count. Each error row registers its own copy of the
  // clipped components.
  always_comb begin
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int part = 0; part < 2; part++) begin
        u_t high;
        u_t low;
        high = (U_W'(1) <<< (half_bits_6[k] - 3'd1)) - U_W'(1);
        low = -(U_W'(1) <<< (half_bits_6[k] - 3'd1));
        outside_7[k][part] = (u_6[k][part] > high) || (u_6[k][part] < low);
        if (k >= int'(layers_6)) begin
          clipped_7[k][part] = '0;
        end else if (u_6[k][part] > high) begin
          clipped_7[k][part] = UC_W'(high);
        end else if (u_6[k][part] < low) begin
          clipped_7[k][part] = UC_W'(low);
        end else begin
          clipped_7[k][part] = UC_W'(u_6[k][part]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      logic [4:0] count;
      count = '0;
      for (int k = 0; k < MAX_LAYERS; k++) begin
        for (int part = 0; part < 2; part++) begin
          if ((k < int'(layers_6)) && lane_ok_6 && outside_7[k][part]) begin
            count = count + 5'd1;
          end
          uc_7[k][part] <= uc_t'(clipped_7[k][part]);
        end
      end
      clips_7 <= count;
    end
  end

  // Stages 7 to 13: R u and the error, one row of R a module
  for (genvar j = 0; j < MAX_LAYERS; j++) begin : g_error
    tdm_llr_error #(
      .ROW(j)
    ) u_error (
      .clk      (clk),
      .advance  (advance),
      .clipped  (clipped_7),
      .bank_6   (bank_6),
      .layers_6 (layers_6),
      .layers_12(layers_12),
      .lane_ok_6(lane_ok_6),
      .r_row    ({bank_r[1][j], bank_r[0][j]}),
      .y0       (y0[j]),
      .e        (row_e[j])
    );

    for (genvar part = 0; part < 2; part++) begin : g_part
      assign e_13[2*j+part] = e_t'(row_e[j][part]);
    end
  end

  // Stage 8: the bits
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        logic [3:0] part_bits[2];
        for (int part = 0; part < 2; part++) begin
          part_bits[part] = gray_bits(uc_7[j][part], half_bits_7[j]);
        end
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          bits_8[8*j+bit_index] <= part_bits[bit_index%2][bit_index/2];
        end
      end
      uc_8 <= uc_7;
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

  // Stages 14 to 22: squares of the error and the sum over the RE
  tdm_llr_sum u_sum (
    .clk    (clk),
    .advance(advance),
    .e      (sum_e),
    .regt   (regt_13),
    .d      (d)
  );

  for (genvar term = 0; term < TERMS; term++) begin : g_term
    assign sum_e[term] = e_13[term];
  end

  // Bits and clip counts
  always_ff @(posedge clk) begin
    if (advance) begin
      bits_pipe <= {bits_pipe[STAGES-1:9], bits_8};
      clips_pipe <= {clips_pipe[STAGES-1:8], clips_7};
    end
  end

  assign bits = bits_pipe[STAGES];
  assign clips = clips_pipe[STAGES];

endmodule
