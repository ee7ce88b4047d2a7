// QR column row

module tdm_qr_column_row
  import tdm_pkg::*;
#(
  parameter int unsigned DOT_W  = 36,
  parameter int unsigned PROJ_W = 20,
  parameter int unsigned NORM_W = 40
) (
  input  logic                     clk,
  input  logic                     load_dot,
  input  logic                     load_update,
  input  logic                     inject,
  input  tdm_cval_t                unit,
  input  tdm_cval_t                issue_data,
  input  logic signed [PROJ_W-1:0] projection_re,
  input  logic signed [PROJ_W-1:0] projection_im,
  input  tdm_cval_t                update_data,
  input  tdm_cval_t                inject_data,
  output logic signed [ DOT_W-1:0] dot_re,
  output logic signed [ DOT_W-1:0] dot_im,
  output tdm_cval_t                new_value,
  output logic        [NORM_W-1:0] square
);

  localparam int unsigned UPD_SHIFT = 16;
  localparam int unsigned UPD_PROD_W = VAL_W + PROJ_W;
  localparam int unsigned UPD_W = UPD_PROD_W + 2 - UPD_SHIFT;
  localparam int unsigned NEW_W = UPD_W + 1;
  localparam logic signed [UPD_PROD_W:0] UPD_ROUND = 1 << (UPD_SHIFT - 1);
  localparam int unsigned SPLIT_W = VAL_W / 2;
  localparam int unsigned PART_W = VAL_W + SPLIT_W + 1;
  localparam int unsigned PROJ_PART_W = PROJ_W + SPLIT_W + 1;

  typedef logic signed [UPD_PROD_W:0] pair_t;
  typedef logic signed [DOT_W-1:0] dot_t;
  typedef logic signed [PROJ_W-1:0] projection_t;
  typedef logic signed [PROJ_PART_W-1:0] projection_part_t;
  typedef projection_part_t [1:0] projection_pair_t;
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

  // Register the issued entry, and copy q for each group of multipliers
  tdm_cval_t column;
  tdm_cval_t unit_dot;
  tdm_cval_t unit_update;

  always_ff @(posedge clk) begin
    column <= issue_data;
  end

  // Load each copy in the cycle before its multipliers read it, so that synthesis does not join the two
  always_ff @(posedge clk) begin
    if (load_dot) begin
      unit_dot <= unit;
    end
    if (load_update) begin
      unit_update <= unit;
    end
  end

  // Partial products of conj(q) and the column
  part_pair_t [3:0] dot_part;

  always_ff @(posedge clk) begin
    dot_part[0] <= split_product(unit_dot.re, column.re);
    dot_part[1] <= split_product(unit_dot.im, column.im);
    dot_part[2] <= split_product(unit_dot.re, column.im);
    dot_part[3] <= split_product(unit_dot.im, column.re);
  end

  // Sum the parts
  always_ff @(posedge clk) begin
    dot_re <= join_parts(dot_part[0]) + join_parts(dot_part[1]);
    dot_im <= join_parts(dot_part[2]) - join_parts(dot_part[3]);
  end

  // Partial products of q and the projection, with the column read again
  projection_pair_t [3:0] update_part;
  tdm_cval_t update_column;

  always_ff @(posedge clk) begin
    update_part[0] <= split_update(projection_re, unit_update.re);
    update_part[1] <= split_update(projection_im, unit_update.im);
    update_part[2] <= split_update(projection_im, unit_update.re);
    update_part[3] <= split_update(projection_re, unit_update.im);
    update_column <= update_data;
  end

  // Round the correction
  correction_t [1:0] correction;
  tdm_cval_t round_column;

  always_ff @(posedge clk) begin
    correction[0] <= UPD_W'((join_update(update_part[0]) - join_update(update_part[1]) + UPD_ROUND) >>> UPD_SHIFT);
    correction[1] <= UPD_W'((join_update(update_part[2]) + join_update(update_part[3]) + UPD_ROUND) >>> UPD_SHIFT);
    round_column <= update_column;
  end

  // Subtract and saturate, or take an injected entry as it is
  always_ff @(posedge clk) begin
    if (inject) begin
      new_value <= inject_data;
    end else begin
      new_value.re <= clamp(NEW_W'(round_column.re) - NEW_W'(correction[0]));
      new_value.im <= clamp(NEW_W'(round_column.im) - NEW_W'(correction[1]));
    end
  end

  // Partial products of the squares
  part_pair_t [1:0] square_part;

  always_ff @(posedge clk) begin
    square_part[0] <= split_product(new_value.re, new_value.re);
    square_part[1] <= split_product(new_value.im, new_value.im);
  end

  // Sum the parts of both squares
  always_ff @(posedge clk) begin
    square <= NORM_W'(join_square(square_part[0]) + join_square(square_part[1]));
  end

endmodule
