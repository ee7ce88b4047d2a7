// QR carry-save product

module tdm_qr_product #(
  parameter int unsigned FIRST_W  = 18,
  parameter int unsigned SECOND_W = 18,
  parameter int unsigned SUM_W    = 36
) (
  input  logic signed [FIRST_W-1:0]  first,
  input  logic signed [SECOND_W-1:0] second,
  output logic        [   SUM_W-1:0] sum,
  output logic        [   SUM_W-1:0] carry
);

  localparam int unsigned TERMS = SECOND_W + 1;

  typedef logic [SUM_W-1:0] row_t;

  // Each row is biased by 2^(FIRST_W-1), so that it needs no sign extension. The bias of every row is
  // taken back in one constant row, which also holds the one that completes the negated top row.
  localparam row_t BIAS = row_t'(1) << (FIRST_W - 1);
  localparam row_t OFFSET = BIAS - (BIAS << SECOND_W);

  function automatic int unsigned rows_after(input int unsigned count);
    return 2 * (count / 3) + count % 3;
  endfunction

  function automatic int unsigned rows_at(input int unsigned level);
    int unsigned count = TERMS;
    for (int unsigned step = 0; step < level; step++) begin
      count = rows_after(count);
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels = 0;
    for (int unsigned level = 0; level < TERMS; level++) begin
      if (rows_at(level) > 2) begin
        levels++;
      end
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  function automatic row_t biased_row(input logic [FIRST_W-1:0] value, input int unsigned shift);
    return row_t'({~value[FIRST_W-1], value[FIRST_W-2:0]}) << shift;
  endfunction

  wire row_t [LEVELS:0][TERMS-1:0] term_row;

  // Form the rows, the top one negated as its complement plus one
  for (genvar term = 0; term < SECOND_W - 1; term++) begin : g_row
    assign term_row[0][term] = biased_row(second[term] ? first : '0, term);
  end

  assign term_row[0][SECOND_W-1] = biased_row(second[SECOND_W-1] ? ~first : '0, SECOND_W - 1);
  assign term_row[0][SECOND_W] = OFFSET + (row_t'(second[SECOND_W-1]) << (SECOND_W - 1));

  // Compress three rows into two at every level
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = rows_at(level);
    localparam int unsigned GROUPS = COUNT / 3;
    localparam int unsigned LEFT = COUNT % 3;

    for (genvar slot = 0; slot < TERMS; slot++) begin : g_slot
      if (slot < 2 * GROUPS && slot % 2 == 0) begin : g_sum
        assign term_row[level+1][slot] = term_row[level][3*(slot/2)] ^ term_row[level][3*(slot/2)+1]
                                     ^ term_row[level][3*(slot/2)+2];
      end else if (slot < 2 * GROUPS) begin : g_carry
        assign term_row[level+1][slot] = ((term_row[level][3*(slot/2)] & term_row[level][3*(slot/2)+1])
                                      | (term_row[level][3*(slot/2)] & term_row[level][3*(slot/2)+2])
                                      | (term_row[level][3*(slot/2)+1] & term_row[level][3*(slot/2)+2])) << 1;
      end else if (slot < 2 * GROUPS + LEFT) begin : g_pass
        assign term_row[level+1][slot] = term_row[level][3*GROUPS+slot-2*GROUPS];
      end else begin : g_empty
        assign term_row[level+1][slot] = '0;
      end
    end
  end

  assign sum = term_row[LEVELS][0];
  assign carry = term_row[LEVELS][1];

endmodule
