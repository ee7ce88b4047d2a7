// Reciprocal square root

module tdm_rsqrt #(
  parameter  int unsigned IN_W      = 48,
  parameter  int unsigned TAG_W     = 1,
  localparam int unsigned MANT_W    = 16,
  localparam int unsigned NORM_W    = 16,
  localparam int unsigned EXP_W     = $clog2(IN_W / 2 + 1),
  localparam int unsigned POS_W     = $clog2(IN_W)
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              in_valid,
  input  logic [  IN_W-1:0] in_value,
  input  logic [ TAG_W-1:0] in_tag,
  output logic              out_valid,
  output logic [MANT_W-1:0] out_mant,
  output logic [ EXP_W-1:0] out_exp,
  output logic [NORM_W-1:0] out_norm,
  output logic [ TAG_W-1:0] out_tag
);

  localparam int unsigned NORM_FRAC = 14;
  localparam int unsigned STEPS = 2;
  localparam int unsigned SQ_W = 2 * MANT_W;
  localparam int unsigned PW_W = NORM_W + MANT_W;
  localparam int unsigned DIFF_W = MANT_W + 3;
  localparam int unsigned PD_W = MANT_W + DIFF_W + 1;
  localparam int unsigned W_W = PW_W - 14;
  localparam int unsigned HALF_W = MANT_W / 2;
  localparam int unsigned SQ_PART_W = MANT_W + HALF_W;
  localparam int unsigned PW_PART_W = NORM_W + HALF_W;
  localparam int unsigned PD_PART_W = DIFF_W + HALF_W + 1;
  localparam int unsigned STEP_STAGES = 6;
  localparam int unsigned ROM_INDEX_W = 6;
  localparam int unsigned ROM_FIRST = 16;
  localparam logic signed [DIFF_W-1:0] THREE_HALVES = DIFF_W'(3 << 15);
  localparam logic [SQ_W-1:0] SQ_ROUND = 1 << 14;
  localparam logic [PW_W-1:0] W_ROUND = 1 << 13;
  localparam logic signed [PD_W-1:0] Y_ROUND = PD_W'(1 << 15);

  typedef logic signed [PD_PART_W-1:0] scaled_part_t;

  if (IN_W > 48 || IN_W < 2 || (IN_W % 2) != 0) begin : g_bad_width
    $error("tdm_rsqrt takes an even input width from 2 to 48, not %0d", IN_W);
  end

  // Normalize stage registers
  logic              norm_valid;
  logic [  IN_W-1:0] norm_value;
  logic [ EXP_W-1:0] norm_exp;
  logic [ TAG_W-1:0] norm_tag;
  logic [POS_W-1:0] lead;
  logic [NORM_W-1:0] shifted;
  logic [ROM_INDEX_W-1:0] rom_index;
  logic [MANT_W-1:0] rom_value;

  // Newton stage registers, one set per step
  logic [STEPS:0]              step_valid;
  logic [STEPS:0][MANT_W-1:0]  step_y;
  logic [STEPS:0][NORM_W-1:0]  step_norm;
  logic [STEPS:0][ EXP_W-1:0]  step_exp;
  logic [STEPS:0][ TAG_W-1:0]  step_tag;

  // Leading one of the input
  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (in_value[bit_index]) begin
        lead = POS_W'(bit_index);
      end
    end
  end

  // Register the input with its exponent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_valid <= 1'b0;
    end else begin
      norm_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    norm_value <= in_value;
    norm_exp <= EXP_W'(lead >> 1);
    norm_tag <= in_tag;
  end

  // Shift to u16.14 in [1, 4) and look up the seed
  assign shifted = NORM_W'({norm_value, NORM_FRAC'(0)} >> {norm_exp, 1'b0});

  assign rom_index = shifted[NORM_W-1-:ROM_INDEX_W] - ROM_INDEX_W'(ROM_FIRST);

  tdm_rsqrt_rom u_rom (
    .index(rom_index),
    .value(rom_value)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid[0] <= 1'b0;
    end else begin
      step_valid[0] <= norm_valid;
    end
  end

  always_ff @(posedge clk) begin
    step_y[0] <= rom_value;
    step_norm[0] <= shifted;
    step_exp[0] <= norm_exp;
    step_tag[0] <= norm_tag;
  end

  // Newton steps, each product split in two partial products that the next stage sums
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    logic [STEP_STAGES-2:0] valid;
    logic [STEP_STAGES-3:0][MANT_W-1:0] y;
    logic [STEP_STAGES-2:0][NORM_W-1:0] norm;
    logic [STEP_STAGES-2:0][EXP_W-1:0] exp;
    logic [STEP_STAGES-2:0][TAG_W-1:0] tag;
    logic [1:0][SQ_PART_W-1:0] square_part;
    logic [MANT_W-1:0] square;
    logic [1:0][PW_PART_W-1:0] weighted_part;
    logic signed [DIFF_W-1:0] diff;
    scaled_part_t [1:0] scaled_part;
    logic signed [PD_W-1:0] scaled_sum;

    // Carry the operands along
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid <= '0;
      end else begin
        valid <= {valid[STEP_STAGES-3:0], step_valid[step]};
      end
    end

    always_ff @(posedge clk) begin
      y <= {y[STEP_STAGES-4:0], step_y[step]};
      norm <= {norm[STEP_STAGES-3:0], step_norm[step]};
      exp <= {exp[STEP_STAGES-3:0], step_exp[step]};
      tag <= {tag[STEP_STAGES-3:0], step_tag[step]};
    end

    // Square the estimate
    always_ff @(posedge clk) begin
      square_part[0] <= SQ_PART_W'(step_y[step]) * SQ_PART_W'(step_y[step][HALF_W-1:0]);
      square_part[1] <= SQ_PART_W'(step_y[step]) * SQ_PART_W'(step_y[step][MANT_W-1:HALF_W]);
    end

    always_ff @(posedge clk) begin
      square <= MANT_W'(((SQ_W'(square_part[1]) << HALF_W) + SQ_W'(square_part[0]) + SQ_ROUND) >> 15);
    end

    // Weight by the input
    always_ff @(posedge clk) begin
      weighted_part[0] <= PW_PART_W'(norm[1]) * PW_PART_W'(square[HALF_W-1:0]);
      weighted_part[1] <= PW_PART_W'(norm[1]) * PW_PART_W'(square[MANT_W-1:HALF_W]);
    end

    // Form 3 - x y^2
    always_ff @(posedge clk) begin
      diff <= THREE_HALVES
              - signed'(DIFF_W'(W_W'(((PW_W'(weighted_part[1]) << HALF_W) + PW_W'(weighted_part[0]) + W_ROUND)
                                     >> 14)));
    end

    // Scale the estimate
    always_ff @(posedge clk) begin
      scaled_part[0] <= PD_PART_W'(diff) * signed'(PD_PART_W'(y[STEP_STAGES-3][HALF_W-1:0]));
      scaled_part[1] <= PD_PART_W'(diff) * signed'(PD_PART_W'(y[STEP_STAGES-3][MANT_W-1:HALF_W]));
    end

    // Round. Every normalized input ends each step in [2^14, 2^15], so no clamp is needed.
    assign scaled_sum = (PD_W'(scaled_part[1]) <<< HALF_W) + PD_W'(scaled_part[0]) + Y_ROUND;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        step_valid[step+1] <= 1'b0;
      end else begin
        step_valid[step+1] <= valid[STEP_STAGES-2];
      end
    end

    always_ff @(posedge clk) begin
      step_y[step+1] <= MANT_W'(scaled_sum >>> 16);
      step_norm[step+1] <= norm[STEP_STAGES-2];
      step_exp[step+1] <= exp[STEP_STAGES-2];
      step_tag[step+1] <= tag[STEP_STAGES-2];
    end
  end

  assign out_valid = step_valid[STEPS];
  assign out_mant = step_y[STEPS];
  assign out_exp = step_exp[STEPS];
  assign out_norm = step_norm[STEPS];
  assign out_tag = step_tag[STEPS];

endmodule
