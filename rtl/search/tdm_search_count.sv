// Adaptive child counts

module tdm_search_count #(
  parameter int unsigned LEVEL = 0,
  parameter int unsigned M_MAX = tdm_pkg::MAX_M,
  parameter int unsigned SLOT_W = 2,
  localparam int unsigned CAND_W = $clog2(M_MAX * tdm_pkg::MAX_CHILDREN + 1),
  localparam int unsigned ROWS = tdm_pkg::MAX_CHILDREN
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic                                    in_valid,
  input  logic [SLOT_W-1:0]                       in_slot,
  input  logic [M_MAX-1:0][tdm_pkg::MET_W-1:0]    in_pm,
  input  logic [tdm_pkg::M_W-1:0]                 in_survivors,
  input  logic [tdm_pkg::LAYER_W-1:0]             in_layers,
  input  logic [tdm_pkg::M_W-1:0]                 in_children,
  input  logic [tdm_pkg::M_W-1:0]                 in_m,
  input  logic [tdm_pkg::C_W-1:0]                 in_c_eff,
  input  logic                                    in_adaptive,
  input  logic                                    in_root,
  input  logic [tdm_pkg::WDOG_W-1:0]              watchdog_limit,
  output logic                                    out_valid,
  output logic [SLOT_W-1:0]                       out_slot,
  output logic [ROWS:1][CAND_W-1:0]               out_base,
  output logic [CAND_W-1:0]                       out_evaluated,
  output logic [tdm_pkg::M_W-1:0]                 out_batches,
  output logic                                    out_cut
);

  import tdm_pkg::*;

  localparam int unsigned FACTOR_W = C_W + 5;
  localparam int unsigned RHS_W = MET_W + FACTOR_W;
  localparam int unsigned THR_W = RHS_W + 3;
  localparam int unsigned LHS_W = MET_W + LAYER_W;
  localparam int unsigned STAGES = 8;
  localparam logic [FACTOR_W-1:0] LEVEL_FACTOR = FACTOR_W'(LEVEL + 2);

  typedef logic [M_W-1:0] count_t;

  // Sideband
  logic [STAGES:0] valid;
  logic [STAGES:0][SLOT_W-1:0] slot;
  logic [3:0][M_W-1:0] survivors;
  logic [3:0][M_W-1:0] children;
  logic [3:0][M_W-1:0] m;
  logic [3:0] adaptive;
  logic [3:0] root;

  assign valid[0] = in_valid;
  assign slot[0] = in_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid[STAGES:1] <= '0;
    end else begin
      valid[STAGES:1] <= valid[STAGES-1:0];
    end
  end

  always_ff @(posedge clk) begin
    slot[STAGES:1] <= slot[STAGES-1:0];
    survivors <= {survivors[2:0], in_survivors};
    children <= {children[2:0], in_children};
    m <= {m[2:0], in_m};
    adaptive <= {adaptive[2:0], in_adaptive};
    root <= {root[2:0], in_root};
  end

  // Threshold operands
  logic [M_MAX-1:0][MET_W-1:0] pm;
  logic [MET_W-1:0] pm_first;
  logic [M_MAX-1:0][LAYER_W-1:0] layers;
  logic [FACTOR_W-1:0] factor;

  // The input path metrics fan out across the whole stage, so the multipliers take their own
  // copies, one per survivor, and the first one again for the right-hand side.
  always_ff @(posedge clk) begin
    pm <= in_pm;
    pm_first <= in_pm[0];
    for (int unsigned index = 0; index < M_MAX; index++) begin
      layers[index] <= in_layers;
    end
    factor <= LEVEL_FACTOR * FACTOR_W'(in_c_eff);
  end

  // Both sides of the threshold test, 16 * 2L * pm_l against (i + 2) * c_eff * pm_0
  logic [M_MAX-1:0][LHS_W-1:0] lhs;
  logic [RHS_W-1:0] rhs;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < M_MAX; index++) begin
      lhs[index] <= LHS_W'(pm[index]) * LHS_W'(layers[index]);
    end
    rhs <= RHS_W'(pm_first) * RHS_W'(factor);
  end

  // Thresholds k times the unit, k = 1 .. 7
  logic [ROWS-1:1][THR_W-1:0] threshold;
  logic [M_MAX-1:0][THR_W-1:0] scaled;

  always_ff @(posedge clk) begin
    threshold[1] <= THR_W'(rhs);
    threshold[2] <= THR_W'(rhs) << 1;
    threshold[3] <= THR_W'(rhs) + (THR_W'(rhs) << 1);
    threshold[4] <= THR_W'(rhs) << 2;
    threshold[5] <= THR_W'(rhs) + (THR_W'(rhs) << 2);
    threshold[6] <= (THR_W'(rhs) << 1) + (THR_W'(rhs) << 2);
    threshold[7] <= (THR_W'(rhs) << 3) - THR_W'(rhs);
    for (int unsigned index = 0; index < M_MAX; index++) begin
      scaled[index] <= THR_W'(lhs[index]) << 5;
    end
  end

  // Compare every survivor with every threshold below P
  logic [M_MAX-1:0][ROWS-1:1] above;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < M_MAX; index++) begin
      for (int unsigned k = 1; k < ROWS; k++) begin
        above[index][k] <= (scaled[index] > threshold[k]) && (k < children[2]);
      end
    end
  end

  // Child count per survivor
  count_t [M_MAX-1:0] count;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < M_MAX; index++) begin
      if (root[3]) begin
        count[index] <= (index == 0) ? m[3] : '0;
      end else if (index >= survivors[3]) begin
        count[index] <= '0;
      end else if (adaptive[3]) begin
        count[index] <= children[3] - M_W'($countones(above[index]));
      end else begin
        count[index] <= children[3];
      end
    end
  end

  // Survivors per child rank
  logic [ROWS-1:0][CAND_W-1:0] row_size;
  logic [ROWS-1:0][CAND_W-1:0] row_size_next;

  always_comb begin
    for (int unsigned rank = 0; rank < ROWS; rank++) begin
      row_size_next[rank] = '0;
      for (int unsigned index = 0; index < M_MAX; index++) begin
        row_size_next[rank] = row_size_next[rank] + CAND_W'(count[index] > M_W'(rank));
      end
    end
  end

  always_ff @(posedge clk) begin
    row_size <= row_size_next;
  end

  // First position of every rank
  logic [ROWS:1][CAND_W-1:0] base;
  logic [ROWS:1][CAND_W-1:0] base_next;

  always_comb begin
    logic [CAND_W-1:0] running;
    running = '0;
    for (int unsigned rank = 1; rank <= ROWS; rank++) begin
      running = running + row_size[rank-1];
      base_next[rank] = running;
    end
  end

  always_ff @(posedge clk) begin
    base <= base_next;
  end

  // Watchdog cut
  localparam int unsigned ALLOWED_W = WDOG_W + $clog2(BATCH) + 1;
  localparam logic [ALLOWED_W-1:0] ONE_BATCH = ALLOWED_W'(BATCH);

  logic [ALLOWED_W-1:0] allowed;

  assign allowed = (watchdog_limit == '0) ? ONE_BATCH
                                          : ALLOWED_W'(watchdog_limit) << $clog2(BATCH);

  always_ff @(posedge clk) begin
    out_base <= base;
    if (ALLOWED_W'(base[ROWS]) > allowed) begin
      out_evaluated <= CAND_W'(allowed);
      out_cut <= 1'b1;
    end else begin
      out_evaluated <= base[ROWS];
      out_cut <= 1'b0;
    end
  end

  assign out_batches = M_W'((out_evaluated + CAND_W'(BATCH - 1)) >> $clog2(BATCH));
  assign out_valid = valid[STAGES];
  assign out_slot = slot[STAGES];

endmodule
