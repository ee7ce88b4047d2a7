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
  localparam int unsigned UPD_SUM_W = UPD_PROD_W + 1;
  localparam int unsigned UPD_W = UPD_PROD_W + 2 - UPD_SHIFT;
  localparam int unsigned NEW_W = UPD_W + 1;
  localparam logic signed [UPD_SUM_W-1:0] UPD_ROUND = 1 << (UPD_SHIFT - 1);
  localparam int unsigned PRODUCTS = 4;

  typedef logic signed [UPD_SUM_W-1:0] pair_t;
  typedef logic signed [VAL_W-1:0] value_t;
  typedef logic signed [PROJ_W-1:0] projection_t;
  typedef logic signed [UPD_W-1:0] correction_t;

  function automatic logic signed [VAL_W-1:0] clamp(input logic signed [NEW_W-1:0] value);
    if (value > NEW_W'((1 << (VAL_W - 1)) - 1)) begin
      return VAL_W'((1 << (VAL_W - 1)) - 1);
    end else if (value < -NEW_W'(1 << (VAL_W - 1))) begin
      return VAL_W'(-(1 << (VAL_W - 1)));
    end
    return VAL_W'(value);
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

  // Products of conj(q) and the column, kept as a sum and a carry word each and compressed pairwise
  // into the two words of each output. The carry-propagating add waits for the next stage, because a
  // product and its add do not fit in one cycle. A subtracted product enters as the complement of
  // both its words, and the two carry_in bits add the two that complete the negation.
  typedef struct packed {
    logic [DOT_W-1:0] sum;
    logic [DOT_W-1:0] carry;
  } dot_save_t;

  value_t [PRODUCTS-1:0] dot_first;
  value_t [PRODUCTS-1:0] dot_second;
  dot_save_t [PRODUCTS-1:0] dot_product;
  dot_save_t [1:0] dot_word;
  dot_save_t [1:0] dot_part;

  assign dot_first = {unit_dot.im, unit_dot.re, unit_dot.im, unit_dot.re};
  assign dot_second = {column.re, column.im, column.im, column.re};

  for (genvar product = 0; product < PRODUCTS; product++) begin : g_dot
    tdm_qr_product #(
      .FIRST_W (VAL_W),
      .SECOND_W(VAL_W),
      .SUM_W   (DOT_W)
    ) u_product (
      .first (dot_first[product]),
      .second(dot_second[product]),
      .sum   (dot_product[product].sum),
      .carry (dot_product[product].carry)
    );
  end

  tdm_qr_compress #(
    .WIDTH(DOT_W)
  ) u_dot_re (
    .word    ({dot_product[1].carry, dot_product[1].sum, dot_product[0].carry, dot_product[0].sum}),
    .carry_in(2'b00),
    .sum     (dot_word[0].sum),
    .carry   (dot_word[0].carry)
  );

  tdm_qr_compress #(
    .WIDTH(DOT_W)
  ) u_dot_im (
    .word    ({~dot_product[3].carry, ~dot_product[3].sum, dot_product[2].carry, dot_product[2].sum}),
    .carry_in(2'b11),
    .sum     (dot_word[1].sum),
    .carry   (dot_word[1].carry)
  );

  always_ff @(posedge clk) begin
    dot_part <= dot_word;
  end

  // Add the words, modulo 2^DOT_W as the products
  always_ff @(posedge clk) begin
    dot_re <= dot_part[0].sum + dot_part[0].carry;
    dot_im <= dot_part[1].sum + dot_part[1].carry;
  end

  // Products of q and the projection in the same form, with the column read again
  typedef struct packed {
    logic [UPD_SUM_W-1:0] sum;
    logic [UPD_SUM_W-1:0] carry;
  } update_save_t;

  projection_t [PRODUCTS-1:0] update_first;
  value_t [PRODUCTS-1:0] update_second;
  update_save_t [PRODUCTS-1:0] update_product;
  update_save_t [1:0] update_word;
  update_save_t [1:0] update_part;
  tdm_cval_t update_column;

  assign update_first = {projection_re, projection_im, projection_im, projection_re};
  assign update_second = {unit_update.im, unit_update.re, unit_update.im, unit_update.re};

  for (genvar product = 0; product < PRODUCTS; product++) begin : g_update
    tdm_qr_product #(
      .FIRST_W (PROJ_W),
      .SECOND_W(VAL_W),
      .SUM_W   (UPD_SUM_W)
    ) u_product (
      .first (update_first[product]),
      .second(update_second[product]),
      .sum   (update_product[product].sum),
      .carry (update_product[product].carry)
    );
  end

  tdm_qr_compress #(
    .WIDTH(UPD_SUM_W)
  ) u_update_re (
    .word    ({~update_product[1].carry, ~update_product[1].sum, update_product[0].carry, update_product[0].sum}),
    .carry_in(2'b11),
    .sum     (update_word[0].sum),
    .carry   (update_word[0].carry)
  );

  tdm_qr_compress #(
    .WIDTH(UPD_SUM_W)
  ) u_update_im (
    .word    ({update_product[3].carry, update_product[3].sum, update_product[2].carry, update_product[2].sum}),
    .carry_in(2'b00),
    .sum     (update_word[1].sum),
    .carry   (update_word[1].carry)
  );

  always_ff @(posedge clk) begin
    update_part <= update_word;
    update_column <= update_data;
  end

  // Round the correction
  correction_t [1:0] correction;
  tdm_cval_t round_column;

  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      correction[part] <= UPD_W'((pair_t'(update_part[part].sum) + pair_t'(update_part[part].carry) + UPD_ROUND)
                                 >>> UPD_SHIFT);
    end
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

  // Squares in the same form
  typedef struct packed {
    logic [NORM_W-1:0] sum;
    logic [NORM_W-1:0] carry;
  } square_save_t;

  value_t [1:0] square_value;
  square_save_t [1:0] square_product;
  square_save_t square_word;
  square_save_t square_part;

  assign square_value = {new_value.im, new_value.re};

  for (genvar part = 0; part < 2; part++) begin : g_square
    tdm_qr_product #(
      .FIRST_W (VAL_W),
      .SECOND_W(VAL_W),
      .SUM_W   (NORM_W)
    ) u_product (
      .first (square_value[part]),
      .second(square_value[part]),
      .sum   (square_product[part].sum),
      .carry (square_product[part].carry)
    );
  end

  tdm_qr_compress #(
    .WIDTH(NORM_W)
  ) u_square (
    .word    ({square_product[1].carry, square_product[1].sum, square_product[0].carry, square_product[0].sum}),
    .carry_in(2'b00),
    .sum     (square_word.sum),
    .carry   (square_word.carry)
  );

  always_ff @(posedge clk) begin
    square_part <= square_word;
  end

  // Add the words of both squares
  always_ff @(posedge clk) begin
    square <= square_part.sum + square_part.carry;
  end

endmodule
