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
  localparam int unsigned PROJ_W = VAL_W + 2;
  localparam int unsigned SQ_LEVELS = $clog2(2 * ROWS);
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

  typedef logic signed [DOT_W-1:0] dot_t;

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

  // Rows of the column: products, update and squares
  dot_t [ROWS-1:0][1:0] row_dot;
  logic [GROUPS-1:0][PROJ_W-1:0] projection_re;
  logic [GROUPS-1:0][PROJ_W-1:0] projection_im;
  tdm_cval_t [ROWS-1:0] new_column;
  logic [ROWS-1:0][NORM_W-1:0] row_square;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam int unsigned GROUP = row / (ROWS / GROUPS);

    tdm_qr_column_row #(
      .DOT_W (DOT_W),
      .PROJ_W(PROJ_W),
      .NORM_W(NORM_W)
    ) u_row (
      .clk        (clk),
      .load_dot   (issue_valid),
      .load_update(valid[ST_R-1]),
      .inject     (inject_valid),
      .unit       (unit[row]),
      .issue_data (issue_data[row]),
      .projection_re(projection_re[GROUP]),
      .projection_im(projection_im[GROUP]),
      .update_data(update_data[row]),
      .inject_data(inject_data[row]),
      .dot_re     (row_dot[row][0]),
      .dot_im     (row_dot[row][1]),
      .new_value  (new_column[row]),
      .square     (row_square[row])
    );
  end

  // Sum the products and the squares of the rows
  tdm_qr_column_tree #(
    .ROWS  (ROWS),
    .DOT_W (DOT_W),
    .PROJ_W(PROJ_W),
    .NORM_W(NORM_W),
    .GROUPS(GROUPS)
  ) u_tree (
    .clk          (clk),
    .row_dot      (row_dot),
    .row_square   (row_square),
    .r_value      (r_value),
    .projection_re(projection_re),
    .projection_im(projection_im),
    .norm_value   (norm_value)
  );

  assign r_valid = valid[ST_R];
  assign r_col = col[ST_R];
  assign update_col = col[ST_R];

  assign write_valid = valid[ST_WRITE] && !norm_only[ST_WRITE];
  assign write_col = col[ST_WRITE];
  assign write_data = new_column;

  assign norm_valid = valid[ST_NORM];
  assign norm_col = col[ST_NORM];

endmodule
