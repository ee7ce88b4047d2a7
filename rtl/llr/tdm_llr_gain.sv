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
  localparam int unsigned DIFF_PARTS = 3;
  localparam int unsigned PART_W = DIFF_W / DIFF_PARTS;
  localparam int unsigned MANT_SPLIT = 12;
  localparam int unsigned ROW_W = PART_W + GAIN_MANT_W;
  localparam int unsigned X_W = DIFF_W + GAIN_MANT_W;
  localparam int unsigned STAGES = 8;

  logic [STAGES-1:1] missing_pipe;
  logic [STAGES-1:1] beta_pipe;
  logic [D_W-1:0] diff_1;
  logic [GAIN_MANT_W-1:0] mant_1;
  logic [DIFF_W-1:0] diff_2;
  logic [GAIN_MANT_W-1:0] mant_2;
  logic [DIFF_PARTS-1:0][1:0][PART_W+MANT_SPLIT-1:0] part_3;
  logic [DIFF_PARTS-1:0][ROW_W-1:0] row_4;
  logic [ROW_W+PART_W:0] low_5;
  logic [ROW_W-1:0] high_5;
  logic [X_W-1:0] product_6;
  logic [7:0] rounded_7;
  logic [LLR_W-1:0] llr_8;

  // Bit flags ride along
  always_ff @(posedge clk) begin
    if (advance) begin
      missing_pipe <= {missing_pipe[STAGES-2:1], missing};
      beta_pipe <= {beta_pipe[STAGES-2:1], beta};
    end
  end

  // Stage 1: distance to the counter-hypothesis, and the mantissa. A bit without a
  // counter-hypothesis takes a zero mantissa.
  always_ff @(posedge clk) begin
    if (advance) begin
      diff_1 <= other - best;
      mant_1 <= missing ? '0 : mant;
    end
  end

  // Stage 2: saturate the distance to 27 bits. A larger distance gives a magnitude past the
  // LLR limit at the smallest gain of tdm_qr, so the saturation changes no LLR of a real gain.
  always_ff @(posedge clk) begin
    if (advance) begin
      diff_2 <= (diff_1[D_W-1:DIFF_W] != '0) ? '1 : diff_1[DIFF_W-1:0];
      mant_2 <= mant_1;
    end
  end

  // Stage 3: each 9-bit part of the distance by each part of the mantissa
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int part = 0; part < DIFF_PARTS; part++) begin
        part_3[part][0] <= diff_2[PART_W*part+:PART_W] * mant_2[MANT_SPLIT-1:0];
        part_3[part][1] <= diff_2[PART_W*part+:PART_W] * mant_2[GAIN_MANT_W-1:MANT_SPLIT];
      end
    end
  end

  // Stage 4: each part of the distance by the whole mantissa
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int part = 0; part < DIFF_PARTS; part++) begin
        row_4[part][MANT_SPLIT-1:0] <= part_3[part][0][MANT_SPLIT-1:0];
        row_4[part][ROW_W-1:MANT_SPLIT] <= (ROW_W - MANT_SPLIT)'(part_3[part][1])
            + (ROW_W - MANT_SPLIT)'(part_3[part][0][PART_W+MANT_SPLIT-1:MANT_SPLIT]);
      end
    end
  end

  // Stage 5: lower two rows, and the upper row held
  always_ff @(posedge clk) begin
    if (advance) begin
      low_5[PART_W-1:0] <= row_4[0][PART_W-1:0];
      low_5[ROW_W+PART_W:PART_W] <= (ROW_W + 1)'(row_4[1]) + (ROW_W + 1)'(row_4[0][ROW_W-1:PART_W]);
      high_5 <= row_4[2];
    end
  end

  // Stage 6: full product
  always_ff @(posedge clk) begin
    if (advance) begin
      product_6[2*PART_W-1:0] <= low_5[2*PART_W-1:0];
      product_6[X_W-1:2*PART_W] <= (X_W - 2 * PART_W)'(high_5)
                                 + (X_W - 2 * PART_W)'(low_5[ROW_W+PART_W:2*PART_W]);
    end
  end

  // Stage 7: round half up and saturate past 255
  always_ff @(posedge clk) begin
    if (advance) begin
      logic [X_W-1:0] quotient;
      if (shift == '0) begin
        quotient = product_6;
        rounded_7 <= (quotient > X_W'(255)) ? 8'd255 : quotient[7:0];
      end else begin
        quotient = product_6 >> (shift - GAIN_SHIFT_W'(1));
        rounded_7 <= (quotient > X_W'(255)) ? 8'd128 : 8'(quotient[7:1]) + 8'(quotient[0]);
      end
    end
  end

  // Stage 8: clip, floor of one and sign
  always_ff @(posedge clk) begin
    if (advance) begin
      logic [7:0] magnitude;
      if (missing_pipe[STAGES-1]) begin
        magnitude = 8'(llr_clip);
      end else if (rounded_7 == '0) begin
        magnitude = (llr_clip == '0) ? '0 : 8'd1;
      end else if (rounded_7 > 8'(llr_clip)) begin
        magnitude = 8'(llr_clip);
      end else begin
        magnitude = rounded_7;
      end
      llr_8 <= beta_pipe[STAGES-1] ? -magnitude : magnitude;
    end
  end

  assign llr = llr_8;

endmodule
