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
  localparam int unsigned FACTOR_LOW_W = 7;
  localparam int unsigned STAGES = 9;
  localparam logic [FACTOR_W-1:0] LEVEL_FACTOR = FACTOR_W'(LEVEL + 2);

  typedef logic [M_W-1:0] count_t;

  // Sideband
  logic [STAGES:0] valid;
  logic [STAGES:0][SLOT_W-1:0] slot;
  logic [2:0][M_W-1:0] survivors;
  logic [2:0][M_W-1:0] children;
  logic [2:0][M_W-1:0] m;
  logic [2:0] adaptive;
  logic [2:0] root;

  assign valid[0] = in_valid;
  assign slot[0] = in_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid[STAGES:1] <= '0;
    end else begin
      valid[STAGES:1] <= valid[STAGES-1:0];
    end
  end

  // Operands
  logic [M_MAX-1:0][MET_W-1:0] pm;
  logic [MET_W-1:0] pm_first;
  logic [M_MAX-1:0][LAYER_W-1:0] layers;
  logic [FACTOR_W-1:0] factor;
  logic [1:0][M_W-1:0] lead_survivors;
  logic [1:0][M_W-1:0] lead_children;
  logic [1:0][M_W-1:0] lead_m;
  logic [1:0] lead_adaptive;
  logic [1:0] lead_root;

  // Synthesis merges equal registers, so every survivor takes a copy of the layer count that is
  // zero past the survivors. Such a survivor gets no children whatever its compare gives.
  always_ff @(posedge clk) begin
    pm <= in_pm;
    pm_first <= in_pm[0];
    for (int unsigned index = 0; index < M_MAX; index++) begin
      layers[index] <= (index == 0 || M_W'(index) < in_survivors) ? in_layers : '0;
    end
    factor <= LEVEL_FACTOR * FACTOR_W'(in_c_eff);
  end

  always_ff @(posedge clk) begin
    slot[STAGES:1] <= slot[STAGES-1:0];
    lead_survivors <= {lead_survivors[0], in_survivors};
    lead_children <= {lead_children[0], in_children};
    lead_m <= {lead_m[0], in_m};
    lead_adaptive <= {lead_adaptive[0], in_adaptive};
    lead_root <= {lead_root[0], in_root};
    survivors <= {survivors[1:0], lead_survivors[1]};
    children <= {children[1:0], lead_children[1]};
    m <= {m[1:0], lead_m[1]};
    adaptive <= {adaptive[1:0], lead_adaptive[1]};
    root <= {root[1:0], lead_root[1]};
  end

  // Partial products of both sides, split at bit 2 of the layer count and bit FACTOR_LOW_W of
  // the factor
  logic [M_MAX-1:0][LHS_W-1:0] lhs_low;
  logic [M_MAX-1:0][LHS_W-1:0] lhs_high;
  logic [RHS_W-1:0] rhs_low;
  logic [RHS_W-1:0] rhs_high;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < M_MAX; index++) begin
      lhs_low[index] <= LHS_W'(pm[index]) * LHS_W'(layers[index][1:0]);
      lhs_high[index] <= LHS_W'(pm[index]) * LHS_W'(layers[index][LAYER_W-1:2]);
    end
    rhs_low <= RHS_W'(pm_first) * RHS_W'(factor[FACTOR_LOW_W-1:0]);
    rhs_high <= RHS_W'(pm_first) * RHS_W'(factor[FACTOR_W-1:FACTOR_LOW_W]);
  end

  // Both sides of the threshold test, 16 * 2L * pm_l against (i + 2) * c_eff * pm_0
  logic [M_MAX-1:0][LHS_W-1:0] lhs;
  logic [RHS_W-1:0] rhs;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < M_MAX; index++) begin
      lhs[index] <= lhs_low[index] + (lhs_high[index] << 2);
    end
    rhs <= rhs_low + (rhs_high << FACTOR_LOW_W);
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
        above[index][k] <= (scaled[index] > threshold[k]) && (k < children[1]);
      end
    end
  end

  // Child count per survivor
  count_t [M_MAX-1:0] count;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < M_MAX; index++) begin
      if (root[2]) begin
        count[index] <= (index == 0) ? m[2] : '0;
      end else if (index >= survivors[2]) begin
        count[index] <= '0;
      end else if (adaptive[2]) begin
        count[index] <= children[2] - M_W'($countones(above[index]));
      end else begin
        count[index] <= children[2];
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
