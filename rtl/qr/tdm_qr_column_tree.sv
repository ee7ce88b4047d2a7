// QR column adder trees

module tdm_qr_column_tree
  import tdm_pkg::*;
#(
  parameter  int unsigned ROWS   = NUM_ANT + MAX_LAYERS,
  parameter  int unsigned DOT_W  = 36,
  parameter  int unsigned PROJ_W = VAL_W + 2,
  parameter  int unsigned NORM_W = 40,
  parameter  int unsigned GROUPS = 4,
  localparam int unsigned DOT_LEVELS = $clog2(ROWS),
  localparam int unsigned SQ_LEVELS  = $clog2(2 * ROWS)
) (
  input  logic                                clk,
  input  logic       [ROWS-1:0][1:0][DOT_W-1:0] row_dot,
  input  logic       [ROWS-1:0][NORM_W-1:0]     row_square,
  output tdm_cval_t                             r_value,
  output logic       [GROUPS-1:0][PROJ_W-1:0]   projection_re,
  output logic       [GROUPS-1:0][PROJ_W-1:0]   projection_im,
  output logic       [NORM_W-1:0]               norm_value
);

  localparam int unsigned R_SHIFT = 18;
  localparam int unsigned PROJ_SHIFT = 16;
  localparam int unsigned SQ_TERMS = 2 * ROWS;
  localparam logic signed [DOT_W-1:0] R_ROUND = DOT_W'(1 << (R_SHIFT - 1));
  localparam logic signed [DOT_W-1:0] PROJ_ROUND = DOT_W'(1 << (PROJ_SHIFT - 1));

  typedef logic signed [DOT_W-1:0] dot_t;
  typedef logic signed [PROJ_W-1:0] projection_t;

  typedef struct packed {
    projection_t re;
    projection_t im;
  } projection_cval_t;

  // Sum the rows, one adder level a stage
  dot_t [DOT_LEVELS:1][ROWS/2-1:0][1:0] dot_sum;

  for (genvar level = 1; level <= DOT_LEVELS; level++) begin : g_dot_tree
    localparam int unsigned TERMS = ROWS >> level;

    if (level == 1) begin : g_first
      always_ff @(posedge clk) begin
        for (int term = 0; term < TERMS; term++) begin
          dot_sum[1][term][0] <= row_dot[2*term][0] + row_dot[2*term+1][0];
          dot_sum[1][term][1] <= row_dot[2*term][1] + row_dot[2*term+1][1];
        end
      end
    end else begin : g_next
      always_ff @(posedge clk) begin
        dot_sum[level] <= '0;
        for (int term = 0; term < TERMS; term++) begin
          dot_sum[level][term][0] <= dot_sum[level-1][2*term][0] + dot_sum[level-1][2*term+1][0];
          dot_sum[level][term][1] <= dot_sum[level-1][2*term][1] + dot_sum[level-1][2*term+1][1];
        end
      end
    end
  end

  // Round the projection for R, and once more with two more fraction bits, one copy per group of
  // rows, for the update. The update uses the finer value because rounding it to the format of R
  // leaves up to 2 LSB of every earlier unit column in the residual, which swamps the last pivot of
  // an ill-conditioned channel. Neither value can saturate (below 92,800 and 371,200). The copies
  // are kept, because synthesis would otherwise merge them into one register that drives all 16 rows.
  tdm_cval_t r_reg;
  (* keep *) projection_cval_t [GROUPS-1:0] projection;

  always_ff @(posedge clk) begin
    r_reg.re <= VAL_W'((dot_sum[DOT_LEVELS][0][0] + R_ROUND) >>> R_SHIFT);
    r_reg.im <= VAL_W'((dot_sum[DOT_LEVELS][0][1] + R_ROUND) >>> R_SHIFT);
    for (int group = 0; group < GROUPS; group++) begin
      projection[group].re <= PROJ_W'((dot_sum[DOT_LEVELS][0][0] + PROJ_ROUND) >>> PROJ_SHIFT);
      projection[group].im <= PROJ_W'((dot_sum[DOT_LEVELS][0][1] + PROJ_ROUND) >>> PROJ_SHIFT);
    end
  end

  assign r_value = r_reg;

  for (genvar group = 0; group < GROUPS; group++) begin : g_projection
    assign projection_re[group] = projection[group].re;
    assign projection_im[group] = projection[group].im;
  end

  // Sum the squares of the rows, one adder level a stage
  logic [SQ_LEVELS-1:1][SQ_TERMS/2-1:0][NORM_W-1:0] norm_sum;

  for (genvar level = 1; level < SQ_LEVELS; level++) begin : g_norm_tree
    localparam int unsigned TERMS = SQ_TERMS >> (level + 1);

    if (level == 1) begin : g_first
      always_ff @(posedge clk) begin
        norm_sum[1] <= '0;
        for (int term = 0; term < TERMS; term++) begin
          norm_sum[1][term] <= row_square[2*term] + row_square[2*term+1];
        end
      end
    end else begin : g_next
      always_ff @(posedge clk) begin
        norm_sum[level] <= '0;
        for (int term = 0; term < TERMS; term++) begin
          norm_sum[level][term] <= norm_sum[level-1][2*term] + norm_sum[level-1][2*term+1];
        end
      end
    end
  end

  assign norm_value = norm_sum[SQ_LEVELS-1][0];

endmodule
