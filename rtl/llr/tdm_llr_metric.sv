// LLR unit candidate metrics

module tdm_llr_metric
  import tdm_pkg::*;
#(
  parameter int unsigned LANES = 2,
  parameter int unsigned TAG_BITS = 4,
  parameter int unsigned PHASE_BITS = 2,
  localparam int unsigned D_W = 40,
  localparam int unsigned SLOT_BITS = 8 * MAX_LAYERS
) (
  input  logic                                                   clk,
  input  logic                                                   rst_n,
  input  logic                                                   advance,

  input  logic                                                   in_valid,
  input  logic                                                   in_last,
  input  logic [PHASE_BITS-1:0]                                  in_phase,
  input  logic [TAG_BITS-1:0]                                    in_tag,
  input  logic                                                   in_bank,
  input  logic [LAYER_W-1:0]                                     in_layers,
  input  logic [MAX_LAYERS-1:0][2:0]                             in_half_bits,
  input  logic [LANES-1:0]                                       in_lane_ok,
  input  logic signed [LANES-1:0][NUM_LEVELS-1:0][SYM_W-1:0]     in_sym,

  input  tdm_cint_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0]        bank_t,
  input  tdm_cval_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0]        bank_r,
  input  logic [1:0][MAX_LAYERS-1:0][REG_W-1:0]                  bank_reg,
  output logic [TAG_BITS-1:0]                                    y0_tag,
  input  tdm_cval_t [MAX_LAYERS-1:0]                             y0,

  output logic                                                   out_valid,
  output logic                                                   out_last,
  output logic [PHASE_BITS-1:0]                                  out_phase,
  output logic [TAG_BITS-1:0]                                    out_tag,
  output logic [LANES-1:0]                                       out_lane_ok,
  output logic [LANES-1:0][D_W-1:0]                              out_d,
  output logic [LANES-1:0][SLOT_BITS-1:0]                        out_bits,
  output logic [LANES-1:0][4:0]                                  out_clips,
  output logic                                                   busy
);

  localparam int unsigned STAGES = 22;

  // Slot control, one entry per stage
  logic [STAGES:1] valid;
  logic [STAGES:1] last;
  logic [STAGES:1][PHASE_BITS-1:0] phase;
  logic [STAGES:1][TAG_BITS-1:0] tag;
  logic [8:1] bank;
  logic [12:1][LAYER_W-1:0] layers;
  logic [7:1][MAX_LAYERS-1:0][2:0] half_bits;
  logic [STAGES:1][LANES-1:0] lane_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (advance) begin
      valid <= {valid[STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      last      <= {last[STAGES-1:1], in_last};
      phase     <= {phase[STAGES-1:1], in_phase};
      tag       <= {tag[STAGES-1:1], in_tag};
      bank      <= {bank[7:1], in_bank};
      layers    <= {layers[11:1], in_layers};
      half_bits <= {half_bits[6:1], in_half_bits};
      lane_ok   <= {lane_ok[STAGES-1:1], in_lane_ok};
    end
  end

  // One datapath per candidate of the phase
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tdm_llr_lane u_lane (
      .clk        (clk),
      .advance    (advance),
      .in_bank    (in_bank),
      .in_layers  (in_layers),
      .in_lane_ok (in_lane_ok[lane]),
      .in_sym     (in_sym[lane]),
      .bank_6     (bank[6]),
      .bank_8     (bank[8]),
      .layers_6   (layers[6]),
      .layers_8   (layers[8]),
      .layers_12  (layers[12]),
      .half_bits_6(half_bits[6]),
      .half_bits_7(half_bits[7]),
      .lane_ok_6  (lane_ok[6][lane]),
      .bank_t     (bank_t),
      .bank_r     (bank_r),
      .bank_reg   (bank_reg),
      .y0         (y0),
      .d          (out_d[lane]),
      .bits       (out_bits[lane]),
      .clips      (out_clips[lane])
    );
  end

  // Read y0 a stage ahead of the error. The error rows register it, so that the ring select is
  // not in front of the subtraction.
  assign y0_tag = tag[9];

  assign out_valid   = valid[STAGES];
  assign out_last    = last[STAGES];
  assign out_phase   = phase[STAGES];
  assign out_tag     = tag[STAGES];
  assign out_lane_ok = lane_ok[STAGES];
  assign busy        = |valid;

endmodule
