// Child enumerator and partial distances

module tdm_search_expand #(
  parameter int unsigned M_MAX = tdm_pkg::MAX_M,
  localparam int unsigned CAND_W = $clog2(M_MAX * tdm_pkg::MAX_CHILDREN + 1),
  localparam int unsigned POS_W = $clog2(M_MAX * tdm_pkg::MAX_CHILDREN),
  localparam int unsigned INDEX_W = (M_MAX > 1) ? $clog2(M_MAX) : 1,
  localparam int unsigned RANK_W = $clog2(tdm_pkg::MAX_CHILDREN),
  localparam int unsigned ELEM_W = 1 + tdm_pkg::MET_W + POS_W + INDEX_W + RANK_W,
  localparam int unsigned ROWS = tdm_pkg::MAX_CHILDREN,
  localparam int unsigned B_W = 20,
  localparam int unsigned X0_W = tdm_pkg::SYM_W + 1
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  output logic                                    can_start,
  input  logic                                    start,
  input  logic [ROWS:1][CAND_W-1:0]               start_base,
  input  logic [CAND_W-1:0]                       start_evaluated,
  input  logic [tdm_pkg::M_W-1:0]                 start_batches,
  input  logic                                    parents_load,
  input  logic signed [M_MAX-1:0][B_W-1:0]        parents_b,
  input  logic signed [M_MAX-1:0][X0_W-1:0]       parents_x0,
  input  logic [M_MAX-1:0]                        parents_dir,
  input  logic [M_MAX-1:0][tdm_pkg::MET_W-1:0]    parents_pm,
  input  logic signed [tdm_pkg::VAL_W-1:0]        parents_diag,
  output logic                                    out_valid,
  output logic                                    out_last,
  output logic [tdm_pkg::BATCH-1:0][ELEM_W-1:0]   out_elems
);

  import tdm_pkg::*;

  localparam int unsigned LANES = BATCH;
  localparam int unsigned RX_W = VAL_W + SYM_W;
  localparam int unsigned E_W = 20;
  localparam int unsigned SQ_W = 2 * E_W;
  localparam int unsigned LOW_W = 5;
  localparam int unsigned HALF_W = E_W / 2;
  localparam int unsigned STAGES = 9;

  typedef struct packed {
    logic signed [M_MAX-1:0][B_W-1:0] b;
    logic signed [M_MAX-1:0][X0_W-1:0] x0;
    logic [M_MAX-1:0] dir;
    logic [M_MAX-1:0][MET_W-1:0] pm;
    logic signed [VAL_W-1:0] diag;
  } parents_t;

  localparam logic signed [RX_W+1:0] E_HIGH = (RX_W + 2)'(2 ** (E_W - 1) - 1);
  localparam logic signed [RX_W+1:0] E_LOW = -(RX_W + 2)'(2 ** (E_W - 1));
  localparam logic [SQ_W:0] MET_HIGH = (SQ_W + 1)'(2 ** MET_W - 1);
  localparam logic [E_W-1:0] MAG_LOW = E_W'(2 ** (E_W - 1));

  // Issue state
  logic active;
  logic [M_W-1:0] batch;
  logic [M_W-1:0] batches;
  logic [CAND_W-1:0] evaluated;
  logic [ROWS:1][CAND_W-1:0] base;
  parents_t parents;
  logic issue_last;

  assign issue_last = active && (batch == batches - 1'b1);
  assign can_start = !active || issue_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      batch <= '0;
    end else if (start) begin
      active <= 1'b1;
      batch <= '0;
    end else if (issue_last) begin
      active <= 1'b0;
    end else if (active) begin
      batch <= batch + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      batches <= start_batches;
      evaluated <= start_evaluated;
      base <= start_base;
    end
  end

  // The parents are loaded one cycle after the start, when the last batch of the previous RE
  // has left the position stage, so the child stage reads them without a second copy.
  always_ff @(posedge clk) begin
    if (parents_load) begin
      parents.b <= parents_b;
      parents.x0 <= parents_x0;
      parents.dir <= parents_dir;
      parents.pm <= parents_pm;
      parents.diag <= parents_diag;
    end
  end

  // Positions of the batch: rank from the row bases, survivor as the offset in the row
  logic [STAGES:0] valid;
  logic [STAGES:0] last;
  logic [LANES-1:0][POS_W-1:0] position;
  logic [LANES-1:0][RANK_W-1:0] rank;
  logic [LANES-1:0][INDEX_W-1:0] index;
  logic [LANES-1:0] lane_valid;

  assign valid[0] = active;
  assign last[0] = issue_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid[STAGES:1] <= '0;
    end else begin
      valid[STAGES:1] <= valid[STAGES-1:0];
    end
  end

  always_ff @(posedge clk) begin
    last[STAGES:1] <= last[STAGES-1:0];
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [CAND_W-1:0] here;
      logic [RANK_W-1:0] found;
      logic [CAND_W-1:0] row_start;
      here = CAND_W'({batch, 3'(lane)});
      found = '0;
      row_start = '0;
      for (int unsigned row = 1; row < ROWS; row++) begin
        if (base[row] <= here) begin
          found = RANK_W'(row);
          row_start = base[row];
        end
      end
      position[lane] <= POS_W'(here);
      rank[lane] <= found;
      index[lane] <= INDEX_W'(here - row_start);
      lane_valid[lane] <= here < evaluated;
    end
  end

  // Child symbol
  logic [LANES-1:0] valid_1;
  logic [LANES-1:0][POS_W-1:0] position_1;
  logic [LANES-1:0][RANK_W-1:0] rank_1;
  logic [LANES-1:0][INDEX_W-1:0] index_1;
  logic signed [LANES-1:0][SYM_W-1:0] symbol;
  logic signed [LANES-1:0][B_W-1:0] b_1;
  logic [LANES-1:0][MET_W-1:0] pm_1;
  // Keep one copy of the diagonal per lane, because synthesis would otherwise merge them into one
  // register that drives the products of all lanes.
  (* keep *) logic signed [LANES-1:0][VAL_W-1:0] diag_1;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      symbol[lane] <= tdm_search_pkg::child_symbol($signed(parents.x0[index[lane]]), rank[lane],
                                                   parents.dir[index[lane]]);
      b_1[lane] <= parents.b[index[lane]];
      pm_1[lane] <= parents.pm[index[lane]];
      diag_1[lane] <= parents.diag;
    end
    valid_1 <= lane_valid;
    position_1 <= position;
    rank_1 <= rank;
    index_1 <= index;
  end

  // Diagonal partial products, split at bit LOW_W of the symbol
  logic [LANES-1:0] valid_2;
  logic [LANES-1:0][POS_W-1:0] position_2;
  logic [LANES-1:0][RANK_W-1:0] rank_2;
  logic [LANES-1:0][INDEX_W-1:0] index_2;
  logic signed [LANES-1:0][RX_W-1:0] rx_high;
  logic signed [LANES-1:0][RX_W-1:0] rx_low;
  logic signed [LANES-1:0][B_W-1:0] b_2;
  logic [LANES-1:0][MET_W-1:0] pm_2;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rx_high[lane] <= RX_W'($signed(diag_1[lane]) * $signed(symbol[lane][SYM_W-1:LOW_W]));
      rx_low[lane] <= RX_W'($signed(diag_1[lane]) * $signed({1'b0, symbol[lane][LOW_W-1:0]}));
    end
    valid_2 <= valid_1;
    position_2 <= position_1;
    rank_2 <= rank_1;
    index_2 <= index_1;
    b_2 <= b_1;
    pm_2 <= pm_1;
  end

  // Diagonal product
  logic [LANES-1:0] valid_3;
  logic [LANES-1:0][POS_W-1:0] position_3;
  logic [LANES-1:0][RANK_W-1:0] rank_3;
  logic [LANES-1:0][INDEX_W-1:0] index_3;
  logic signed [LANES-1:0][RX_W-1:0] rx;
  logic signed [LANES-1:0][B_W-1:0] b_3;
  logic [LANES-1:0][MET_W-1:0] pm_3;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rx[lane] <= ($signed(rx_high[lane]) <<< LOW_W) + $signed(rx_low[lane]);
    end
    valid_3 <= valid_2;
    position_3 <= position_2;
    rank_3 <= rank_2;
    index_3 <= index_2;
    b_3 <= b_2;
    pm_3 <= pm_2;
  end

  // Residual magnitude. The negated difference is formed beside the difference, in the low
  // E_W bits that it needs, so the magnitude costs a wider select and no carry chain after the
  // subtract.
  logic [LANES-1:0] valid_4;
  logic [LANES-1:0][POS_W-1:0] position_4;
  logic [LANES-1:0][RANK_W-1:0] rank_4;
  logic [LANES-1:0][INDEX_W-1:0] index_4;
  logic [LANES-1:0][E_W-1:0] magnitude;
  logic [LANES-1:0][MET_W-1:0] pm_4;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic signed [RX_W+1:0] wide;
      logic [E_W-1:0] negated;
      wide = (RX_W + 2)'($signed(b_3[lane])) - (RX_W + 2)'($signed(rx[lane]));
      negated = E_W'(rx[lane]) - E_W'(b_3[lane]);
      if (wide > E_HIGH) begin
        magnitude[lane] <= E_W'(E_HIGH);
      end else if (wide < E_LOW) begin
        magnitude[lane] <= MAG_LOW;
      end else if (wide[RX_W+1]) begin
        magnitude[lane] <= negated;
      end else begin
        magnitude[lane] <= E_W'(wide);
      end
    end
    valid_4 <= valid_3;
    position_4 <= position_3;
    rank_4 <= rank_3;
    index_4 <= index_3;
    pm_4 <= pm_3;
  end

  // Square partial products, split at bit HALF_W of the magnitude. Every product is unsigned
  // because Verilator builds these 10-bit products unsigned in the full pipeline, even with
  // signed operands, and returned wrong metrics when they were signed.
  logic [LANES-1:0] valid_5;
  logic [LANES-1:0][POS_W-1:0] position_5;
  logic [LANES-1:0][RANK_W-1:0] rank_5;
  logic [LANES-1:0][INDEX_W-1:0] index_5;
  logic [LANES-1:0][E_W-1:0] square_high;
  logic [LANES-1:0][E_W:0] square_cross;
  logic [LANES-1:0][E_W-1:0] square_low;
  logic [LANES-1:0][MET_W-1:0] pm_5;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      square_high[lane] <= magnitude[lane][E_W-1:HALF_W] * magnitude[lane][E_W-1:HALF_W];
      square_cross[lane] <= (magnitude[lane][E_W-1:HALF_W] * magnitude[lane][HALF_W-1:0]) << 1;
      square_low[lane] <= magnitude[lane][HALF_W-1:0] * magnitude[lane][HALF_W-1:0];
    end
    valid_5 <= valid_4;
    position_5 <= position_4;
    rank_5 <= rank_4;
    index_5 <= index_4;
    pm_5 <= pm_4;
  end

  // Square
  logic [LANES-1:0] valid_6;
  logic [LANES-1:0][POS_W-1:0] position_6;
  logic [LANES-1:0][RANK_W-1:0] rank_6;
  logic [LANES-1:0][INDEX_W-1:0] index_6;
  logic [LANES-1:0][SQ_W-1:0] square;
  logic [LANES-1:0][MET_W-1:0] pm_6;

  // The high and low squares do not overlap, so one add places the cross term
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      square[lane] <= {square_high[lane], square_low[lane]} + (SQ_W'(square_cross[lane]) << HALF_W);
    end
    valid_6 <= valid_5;
    position_6 <= position_5;
    rank_6 <= rank_5;
    index_6 <= index_5;
    pm_6 <= pm_5;
  end

  // Path metric
  logic [LANES-1:0] valid_7;
  logic [LANES-1:0][POS_W-1:0] position_7;
  logic [LANES-1:0][RANK_W-1:0] rank_7;
  logic [LANES-1:0][INDEX_W-1:0] index_7;
  logic [LANES-1:0][SQ_W:0] sum;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      sum[lane] <= (SQ_W + 1)'(pm_6[lane]) + (SQ_W + 1)'(square[lane] >> 4);
    end
    valid_7 <= valid_6;
    position_7 <= position_6;
    rank_7 <= rank_6;
    index_7 <= index_6;
  end

  // Saturate and form the key, invalid lanes sort last
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [MET_W-1:0] metric;
      metric = (sum[lane] > MET_HIGH) ? '1 : MET_W'(sum[lane]);
      if (valid_7[lane]) begin
        out_elems[lane] <= {1'b0, metric, position_7[lane], index_7[lane], rank_7[lane]};
      end else begin
        out_elems[lane] <= '1;
      end
    end
  end

  assign out_valid = valid[STAGES];
  assign out_last = last[STAGES];

endmodule
