// QR column projection pipeline

module tdm_qr_column
  import tdm_pkg::*;
#(
  localparam int unsigned ROWS = NUM_ANT + MAX_LAYERS,
  localparam int unsigned COL_W = $clog2(MAX_LAYERS),
  localparam int unsigned NORM_W = 40
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 clear,
  input  tdm_cval_t [ROWS-1:0] unit,
  input  logic                 issue_valid,
  input  logic [    COL_W-1:0] issue_col,
  input  tdm_cval_t [ROWS-1:0] issue_data,
  input  logic                 inject_valid,
  input  logic [    COL_W-1:0] inject_col,
  input  tdm_cval_t [ROWS-1:0] inject_data,
  output logic [    COL_W-1:0] update_col,
  input  tdm_cval_t [ROWS-1:0] update_data,
  output logic                 r_valid,
  output logic [    COL_W-1:0] r_col,
  output tdm_cval_t            r_value,
  output logic                 write_valid,
  output logic [    COL_W-1:0] write_col,
  output tdm_cval_t [ROWS-1:0] write_data,
  output logic                 norm_valid,
  output logic [    COL_W-1:0] norm_col,
  output logic [   NORM_W-1:0] norm_value,
  output logic                 busy
);

  // Every partial sum of a projection is at most |q| |a| < 2.5e10 in magnitude, so 36 bits hold
  // each level of its tree.
  localparam int unsigned DOT_W = 36;
  localparam int unsigned DOT_LEVELS = $clog2(ROWS);
  localparam int unsigned R_SHIFT = 18;
  localparam int unsigned PROJ_SHIFT = 16;
  localparam int unsigned PROJ_W = VAL_W + 2;
  localparam int unsigned UPD_SHIFT = 16;
  localparam int unsigned UPD_PROD_W = VAL_W + PROJ_W;
  localparam int unsigned UPD_W = UPD_PROD_W + 2 - UPD_SHIFT;
  localparam int unsigned NEW_W = UPD_W + 1;
  localparam int unsigned SQ_TERMS = 2 * ROWS;
  localparam int unsigned SQ_LEVELS = $clog2(SQ_TERMS);
  localparam logic signed [DOT_W-1:0] R_ROUND = DOT_W'(1 << (R_SHIFT - 1));
  localparam logic signed [DOT_W-1:0] PROJ_ROUND = DOT_W'(1 << (PROJ_SHIFT - 1));
  localparam logic signed [UPD_PROD_W:0] UPD_ROUND = 1 << (UPD_SHIFT - 1);
  localparam int unsigned SPLIT_W = VAL_W / 2;
  localparam int unsigned PART_W = VAL_W + SPLIT_W + 1;
  localparam int unsigned PROJ_PART_W = PROJ_W + SPLIT_W + 1;
  localparam int unsigned GROUPS = 4;

  // Stage valid bits, from the issue register to the norm
  localparam int unsigned STAGES = 17;
  localparam int unsigned ST_R = 2 + DOT_LEVELS + 1;
  localparam int unsigned ST_UPDATE = ST_R + 1;
  localparam int unsigned ST_ROUND = ST_UPDATE + 1;
  localparam int unsigned ST_WRITE = ST_ROUND + 1;
  localparam int unsigned ST_NORM = ST_WRITE + 1 + SQ_LEVELS;

  if (ST_NORM != STAGES - 1) begin : g_bad_stages
    $error("column pipeline has %0d stages, expected %0d", ST_NORM + 1, STAGES);
  end

  typedef logic signed [UPD_PROD_W:0] pair_t;
  typedef logic signed [DOT_W-1:0] dot_t;
  typedef logic signed [PROJ_W-1:0] projection_t;
  typedef logic signed [PROJ_PART_W-1:0] projection_part_t;
  typedef projection_part_t [1:0] projection_pair_t;

  typedef struct packed {
    projection_t re;
    projection_t im;
  } projection_cval_t;
  typedef logic signed [UPD_W-1:0] correction_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef part_t [1:0] part_pair_t;
  typedef logic signed [NORM_W:0] square_t;

  function automatic logic signed [VAL_W-1:0] clamp(input logic signed [NEW_W-1:0] value);
    if (value > NEW_W'((1 << (VAL_W - 1)) - 1)) begin
      return VAL_W'((1 << (VAL_W - 1)) - 1);
    end else if (value < -NEW_W'(1 << (VAL_W - 1))) begin
      return VAL_W'(-(1 << (VAL_W - 1)));
    end
    return VAL_W'(value);
  endfunction

  // Split the second operand, so that each product is two narrow ones summed in the next stage
  function automatic part_pair_t split_product(input logic signed [VAL_W-1:0] first,
                                               input logic signed [VAL_W-1:0] second);
    split_product[0] = part_t'(first) * part_t'({1'b0, second[SPLIT_W-1:0]});
    split_product[1] = part_t'(first) * part_t'(signed'(second[VAL_W-1:SPLIT_W]));
  endfunction

  function automatic projection_pair_t split_update(input projection_t first,
                                                    input logic signed [VAL_W-1:0] second);
    split_update[0] = projection_part_t'(first) * projection_part_t'({1'b0, second[SPLIT_W-1:0]});
    split_update[1] = projection_part_t'(first) * projection_part_t'(signed'(second[VAL_W-1:SPLIT_W]));
  endfunction

  function automatic pair_t join_update(input projection_pair_t parts);
    return (pair_t'(parts[1]) <<< SPLIT_W) + pair_t'(parts[0]);
  endfunction

  function automatic dot_t join_parts(input part_pair_t parts);
    return (dot_t'(parts[1]) <<< SPLIT_W) + dot_t'(parts[0]);
  endfunction

  function automatic square_t join_square(input part_pair_t parts);
    return (square_t'(parts[1]) <<< SPLIT_W) + square_t'(parts[0]);
  endfunction

  logic [STAGES-1:0] valid;
  logic [STAGES-1:0] norm_only;
  logic [STAGES-1:0][COL_W-1:0] col;

  // Valid, mode and column index move together
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], issue_valid};
      valid[ST_WRITE] <= valid[ST_WRITE-1] || inject_valid;
    end
  end

  always_ff @(posedge clk) begin
    norm_only <= {norm_only[STAGES-2:0], 1'b0};
    col <= {col[STAGES-2:0], issue_col};
    if (inject_valid) begin
      norm_only[ST_WRITE] <= 1'b1;
      col[ST_WRITE] <= inject_col;
    end
  end

  assign busy = |valid;

  // Register the issued column, and copy q for each group of multipliers
  tdm_cval_t [ROWS-1:0] column;
  tdm_cval_t [ROWS-1:0] unit_dot;
  tdm_cval_t [ROWS-1:0] unit_update;

  always_ff @(posedge clk) begin
    column <= issue_data;
  end

  // Load each copy in the cycle before its multipliers read it, so that synthesis does not join the two
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      unit_dot <= unit;
    end
    if (valid[ST_R-1]) begin
      unit_update <= unit;
    end
  end

  // Partial products of conj(q) and the column
  part_pair_t [ROWS-1:0][3:0] dot_part;

  for (genvar row = 0; row < ROWS; row++) begin : g_dot
    always_ff @(posedge clk) begin
      dot_part[row][0] <= split_product(unit_dot[row].re, column[row].re);
      dot_part[row][1] <= split_product(unit_dot[row].im, column[row].im);
      dot_part[row][2] <= split_product(unit_dot[row].re, column[row].im);
      dot_part[row][3] <= split_product(unit_dot[row].im, column[row].re);
    end
  end

  // Sum the parts, then the rows, one adder level a stage
  dot_t [DOT_LEVELS:0][ROWS-1:0][1:0] dot_sum;

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      dot_sum[0][row][0] <= join_parts(dot_part[row][0]) + join_parts(dot_part[row][1]);
      dot_sum[0][row][1] <= join_parts(dot_part[row][2]) - join_parts(dot_part[row][3]);
    end
  end

  for (genvar level = 1; level <= DOT_LEVELS; level++) begin : g_dot_tree
    localparam int unsigned TERMS = ROWS >> level;

    always_ff @(posedge clk) begin
      dot_sum[level] <= '0;
      for (int term = 0; term < TERMS; term++) begin
        dot_sum[level][term][0] <= dot_sum[level-1][2*term][0] + dot_sum[level-1][2*term+1][0];
        dot_sum[level][term][1] <= dot_sum[level-1][2*term][1] + dot_sum[level-1][2*term+1][1];
      end
    end
  end

  // Round the projection for R, and once more with two more fraction bits, one copy per group of
  // rows, for the update. The update uses the finer value because rounding it to the format of R
  // leaves up to 2 LSB of every earlier unit column in the residual, which swamps the last pivot of
  // an ill-conditioned channel. Neither value can saturate (below 92,800 and 371,200).
  tdm_cval_t r_reg;
  projection_cval_t [GROUPS-1:0] projection;

  always_ff @(posedge clk) begin
    r_reg.re <= VAL_W'((dot_sum[DOT_LEVELS][0][0] + R_ROUND) >>> R_SHIFT);
    r_reg.im <= VAL_W'((dot_sum[DOT_LEVELS][0][1] + R_ROUND) >>> R_SHIFT);
    for (int group = 0; group < GROUPS; group++) begin
      projection[group].re <= PROJ_W'((dot_sum[DOT_LEVELS][0][0] + PROJ_ROUND) >>> PROJ_SHIFT);
      projection[group].im <= PROJ_W'((dot_sum[DOT_LEVELS][0][1] + PROJ_ROUND) >>> PROJ_SHIFT);
    end
  end

  assign r_valid = valid[ST_R];
  assign r_col = col[ST_R];
  assign r_value = r_reg;
  assign update_col = col[ST_R];

  // Partial products of q and the projection, with the column read again
  projection_pair_t [ROWS-1:0][3:0] update_part;
  tdm_cval_t [ROWS-1:0] update_column;

  for (genvar row = 0; row < ROWS; row++) begin : g_update
    localparam int unsigned GROUP = row / (ROWS / GROUPS);

    always_ff @(posedge clk) begin
      update_part[row][0] <= split_update(projection[GROUP].re, unit_update[row].re);
      update_part[row][1] <= split_update(projection[GROUP].im, unit_update[row].im);
      update_part[row][2] <= split_update(projection[GROUP].im, unit_update[row].re);
      update_part[row][3] <= split_update(projection[GROUP].re, unit_update[row].im);
    end
  end

  always_ff @(posedge clk) begin
    update_column <= update_data;
  end

  // Round the correction
  correction_t [ROWS-1:0][1:0] correction;
  tdm_cval_t [ROWS-1:0] round_column;

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      correction[row][0] <= UPD_W'((join_update(update_part[row][0]) - join_update(update_part[row][1])
                                    + UPD_ROUND) >>> UPD_SHIFT);
      correction[row][1] <= UPD_W'((join_update(update_part[row][2]) + join_update(update_part[row][3])
                                    + UPD_ROUND) >>> UPD_SHIFT);
    end
    round_column <= update_column;
  end

  // Subtract and saturate, or take an injected column as it is
  tdm_cval_t [ROWS-1:0] new_column;

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      if (inject_valid) begin
        new_column[row] <= inject_data[row];
      end else begin
        new_column[row].re <= clamp(NEW_W'(round_column[row].re) - NEW_W'(correction[row][0]));
        new_column[row].im <= clamp(NEW_W'(round_column[row].im) - NEW_W'(correction[row][1]));
      end
    end
  end

  assign write_valid = valid[ST_WRITE] && !norm_only[ST_WRITE];
  assign write_col = col[ST_WRITE];
  assign write_data = new_column;

  // Partial products of every square
  part_pair_t [SQ_TERMS-1:0] square_part;

  for (genvar row = 0; row < ROWS; row++) begin : g_square
    always_ff @(posedge clk) begin
      square_part[2*row] <= split_product(new_column[row].re, new_column[row].re);
      square_part[2*row+1] <= split_product(new_column[row].im, new_column[row].im);
    end
  end

  // Sum the parts, then the squares, one adder level a stage
  logic [SQ_LEVELS-1:0][SQ_TERMS/2-1:0][NORM_W-1:0] norm_sum;

  for (genvar level = 0; level < SQ_LEVELS; level++) begin : g_norm_tree
    localparam int unsigned TERMS = SQ_TERMS >> (level + 1);

    if (level == 0) begin : g_first
      always_ff @(posedge clk) begin
        for (int term = 0; term < TERMS; term++) begin
          norm_sum[0][term] <= NORM_W'(join_square(square_part[2*term]) + join_square(square_part[2*term+1]));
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

  assign norm_valid = valid[ST_NORM];
  assign norm_col = col[ST_NORM];
  assign norm_value = norm_sum[SQ_LEVELS-1][0];

endmodule
