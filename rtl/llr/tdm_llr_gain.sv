// LLR unit gain lane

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

  localparam int unsigned DIFF_W = 27;
  localparam int unsigned SUB_SPLIT = 20;
  localparam int unsigned DIFF_PARTS = 3;
  localparam int unsigned DIFF_PART_W = DIFF_W / DIFF_PARTS;
  localparam int unsigned MANT_PARTS = 3;
  localparam int unsigned MANT_PART_W = 8;
  localparam int unsigned PP_W = DIFF_PART_W + MANT_PART_W;
  localparam int unsigned PRODUCTS = DIFF_PARTS * MANT_PARTS;
  localparam int unsigned X_W = DIFF_W + GAIN_MANT_W;
  localparam int unsigned CHUNK_W = 17;
  localparam int unsigned TOP_W = X_W - 2 * CHUNK_W;
  localparam int unsigned STAGES = 9;

  typedef logic [X_W-1:0] wide_t;

  logic [STAGES-1:0] missing_pipe;
  logic [STAGES-1:0] beta_pipe;
  logic [STAGES-3:0][GAIN_SHIFT_W-1:0] shift_pipe;
  logic [GAIN_SHIFT_W-1:0] shift_less_7;
  logic shift_zero_7;
  logic [D_W-1:0] other_0;
  logic [D_W-1:0] best_0;
  logic [GAIN_MANT_W-1:0] mant_0;
  logic [SUB_SPLIT:0] low_1;
  logic [D_W-SUB_SPLIT-1:0] high_1;
  logic [GAIN_MANT_W-1:0] mant_1;
  logic [DIFF_W-1:0] diff_2;
  logic [DIFF_PARTS-1:0][GAIN_MANT_W-1:0] mant_2;
  logic [PRODUCTS-1:0][PP_W-1:0] part_3;
  wide_t sum_4;
  wide_t carry_4;
  logic [CHUNK_W:0] chunk_5;
  logic [X_W-1:CHUNK_W] sum_5;
  logic [X_W-1:CHUNK_W] carry_5;
  logic [2*CHUNK_W:0] chunk_6;
  logic [X_W-1:2*CHUNK_W] sum_6;
  logic [X_W-1:2*CHUNK_W] carry_6;
  wide_t product_7;
  logic [7:0] rounded_8;
  logic [LLR_W-1:0] llr_9;

  // Three-to-two compression of the partial products
  function automatic wide_t csa_sum(wide_t a, wide_t b, wide_t c);
    return a ^ b ^ c;
  endfunction

  function automatic wide_t csa_carry(wide_t a, wide_t b, wide_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // Stage 0: register the data inputs
  always_ff @(posedge clk) begin
    if (advance) begin
      other_0 <= other;
      best_0 <= best;
      mant_0 <= mant;
      missing_pipe <= {missing_pipe[STAGES-2:0], missing};
      beta_pipe <= {beta_pipe[STAGES-2:0], beta};
      shift_pipe <= {shift_pipe[STAGES-4:0], shift};
    end
  end

  // Stage 1: distance to the counter-hypothesis in two halves, and the mantissa. A bit without
  // a counter-hypothesis takes a zero mantissa.
  always_ff @(posedge clk) begin
    if (advance) begin
      low_1 <= {1'b0, other_0[SUB_SPLIT-1:0]} - {1'b0, best_0[SUB_SPLIT-1:0]};
      high_1 <= other_0[D_W-1:SUB_SPLIT] - best_0[D_W-1:SUB_SPLIT];
      mant_1 <= missing_pipe[0] ? '0 : mant_0;
    end
  end

  // Stage 2: take the borrow and saturate the distance to 27 bits. A larger distance gives a
  // magnitude past the LLR limit at the smallest gain of tdm_qr.
  // Each part of the distance gets its own copy of the mantissa, zeroed where the part is zero,
  // so that synthesis keeps the copies apart and no mantissa bit drives all nine products.
  always_ff @(posedge clk) begin
    if (advance) begin
      logic [D_W-SUB_SPLIT-1:0] upper;
      logic [DIFF_W-1:0] value;
      upper = high_1 - (D_W - SUB_SPLIT)'(low_1[SUB_SPLIT]);
      if (upper[D_W-SUB_SPLIT-1:DIFF_W-SUB_SPLIT] != '0) begin
        value = '1;
      end else begin
        value = {upper[DIFF_W-SUB_SPLIT-1:0], low_1[SUB_SPLIT-1:0]};
      end
      diff_2 <= value;
      for (int d = 0; d < DIFF_PARTS; d++) begin
        mant_2[d] <= (value[DIFF_PART_W*d+:DIFF_PART_W] == '0) ? '0 : mant_1;
      end
    end
  end

  // Stage 3: each 9-bit part of the distance by each 8-bit part of the mantissa
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int d = 0; d < DIFF_PARTS; d++) begin
        logic [MANT_PARTS*MANT_PART_W-1:0] mant_wide;
        mant_wide = (MANT_PARTS * MANT_PART_W)'(mant_2[d]);
        for (int m = 0; m < MANT_PARTS; m++) begin
          part_3[MANT_PARTS*d+m] <= diff_2[DIFF_PART_W*d+:DIFF_PART_W]
                                  * mant_wide[MANT_PART_W*m+:MANT_PART_W];
        end
      end
    end
  end

  // Stage 4: compress the nine partial products to a sum and a carry word in four levels
  always_ff @(posedge clk) begin
    if (advance) begin
      wide_t placed[PRODUCTS];
      wide_t first[6];
      wide_t second[4];
      wide_t third[3];
      for (int d = 0; d < DIFF_PARTS; d++) begin
        for (int m = 0; m < MANT_PARTS; m++) begin
          placed[MANT_PARTS*d+m] = X_W'(part_3[MANT_PARTS*d+m]) << (DIFF_PART_W * d + MANT_PART_W * m);
        end
      end
      for (int group = 0; group < 3; group++) begin
        first[2*group] = csa_sum(placed[3*group], placed[3*group+1], placed[3*group+2]);
        first[2*group+1] = csa_carry(placed[3*group], placed[3*group+1], placed[3*group+2]);
      end
      for (int group = 0; group < 2; group++) begin
        second[2*group] = csa_sum(first[3*group], first[3*group+1], first[3*group+2]);
        second[2*group+1] = csa_carry(first[3*group], first[3*group+1], first[3*group+2]);
      end
      third[0] = csa_sum(second[0], second[1], second[2]);
      third[1] = csa_carry(second[0], second[1], second[2]);
      third[2] = second[3];
      sum_4 <= csa_sum(third[0], third[1], third[2]);
      carry_4 <= csa_carry(third[0], third[1], third[2]);
    end
  end

  // Stages 5 to 7: add the two words in chunks of 17 bits, one chunk a stage
  always_ff @(posedge clk) begin
    if (advance) begin
      chunk_5 <= (CHUNK_W + 1)'(sum_4[CHUNK_W-1:0]) + (CHUNK_W + 1)'(carry_4[CHUNK_W-1:0]);
      sum_5 <= sum_4[X_W-1:CHUNK_W];
      carry_5 <= carry_4[X_W-1:CHUNK_W];

      chunk_6[CHUNK_W-1:0] <= chunk_5[CHUNK_W-1:0];
      chunk_6[2*CHUNK_W:CHUNK_W] <= (CHUNK_W + 1)'(sum_5[2*CHUNK_W-1:CHUNK_W])
                                  + (CHUNK_W + 1)'(carry_5[2*CHUNK_W-1:CHUNK_W])
                                  + (CHUNK_W + 1)'(chunk_5[CHUNK_W]);
      sum_6 <= sum_5[X_W-1:2*CHUNK_W];
      carry_6 <= carry_5[X_W-1:2*CHUNK_W];

      product_7[2*CHUNK_W-1:0] <= chunk_6[2*CHUNK_W-1:0];
      product_7[X_W-1:2*CHUNK_W] <= sum_6 + carry_6 + TOP_W'(chunk_6[2*CHUNK_W]);
    end
  end

  // Decode the shift a stage ahead of the rounding
  always_ff @(posedge clk) begin
    if (advance) begin
      shift_less_7 <= shift_pipe[STAGES-3] - GAIN_SHIFT_W'(1);
      shift_zero_7 <= (shift_pipe[STAGES-3] == '0);
    end
  end

  // Stage 8: round half up and saturate past 255
  always_ff @(posedge clk) begin
    if (advance) begin
      wide_t quotient;
      if (shift_zero_7) begin
        quotient = product_7;
        rounded_8 <= (quotient > X_W'(255)) ? 8'd255 : quotient[7:0];
      end else begin
        quotient = product_7 >> shift_less_7;
        rounded_8 <= (quotient > X_W'(255)) ? 8'd128 : 8'(quotient[7:1]) + 8'(quotient[0]);
      end
    end
  end

  // Stage 9: clip, floor of one and sign
  always_ff @(posedge clk) begin
    if (advance) begin
      logic [7:0] magnitude;
      if (missing_pipe[STAGES-1]) begin
        magnitude = 8'(llr_clip);
      end else if (rounded_8 == '0) begin
        magnitude = (llr_clip == '0) ? '0 : 8'd1;
      end else if (rounded_8 > 8'(llr_clip)) begin
        magnitude = 8'(llr_clip);
      end else begin
        magnitude = rounded_8;
      end
      llr_9 <= beta_pipe[STAGES-1] ? -magnitude : magnitude;
    end
  end

  assign llr = llr_9;

endmodule
