// LLR candidate metrics without their coefficient banks, for layout

module tdm_llr_metric_layout
  import tdm_pkg::*;
#(
  parameter  int unsigned LANES      = 2,
  parameter  int unsigned TAG_BITS   = 4,
  parameter  int unsigned PHASE_BITS = 2,
  localparam int unsigned D_W        = 40,
  localparam int unsigned SLOT_BITS  = 8 * MAX_LAYERS
) (
  input  logic                                               clk,
  input  logic                                               rst_n,
  input  logic                                               advance,
  input  logic                                               in_valid,
  input  logic                                               in_last,
  input  logic [PHASE_BITS-1:0]                              in_phase,
  input  logic [TAG_BITS-1:0]                                in_tag,
  input  logic                                               in_bank,
  input  logic [LAYER_W-1:0]                                 in_layers,
  input  logic [MAX_LAYERS-1:0][2:0]                         in_half_bits,
  input  logic [LANES-1:0]                                   in_lane_ok,
  input  logic signed [LANES-1:0][NUM_LEVELS-1:0][SYM_W-1:0] in_sym,
  output logic [TAG_BITS-1:0]                                y0_tag,
  output logic                                               out_valid,
  output logic                                               out_last,
  output logic [PHASE_BITS-1:0]                              out_phase,
  output logic [TAG_BITS-1:0]                                out_tag,
  output logic [LANES-1:0]                                   out_lane_ok,
  output logic [LANES-1:0][D_W-1:0]                          out_d,
  output logic [LANES-1:0][SLOT_BITS-1:0]                    out_bits,
  output logic [LANES-1:0][4:0]                              out_clips,
  output logic                                               busy
);

  // Tie off the banks and y0, whose registers sit outside the metrics. As ports their 7,200 bits
  // would not fit on the edge of the die.
  tdm_cint_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0] bank_t;
  tdm_cval_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0] bank_r;
  logic [1:0][MAX_LAYERS-1:0][REG_W-1:0]           bank_reg;
  tdm_cval_t [MAX_LAYERS-1:0]                      y0;

  assign bank_t = '0;
  assign bank_r = '0;
  assign bank_reg = '0;
  assign y0 = '0;

  // Metrics
  tdm_llr_metric #(
    .LANES     (LANES),
    .TAG_BITS  (TAG_BITS),
    .PHASE_BITS(PHASE_BITS)
  ) u_metric (
    .clk         (clk),
    .rst_n       (rst_n),
    .advance     (advance),
    .in_valid    (in_valid),
    .in_last     (in_last),
    .in_phase    (in_phase),
    .in_tag      (in_tag),
    .in_bank     (in_bank),
    .in_layers   (in_layers),
    .in_half_bits(in_half_bits),
    .in_lane_ok  (in_lane_ok),
    .in_sym      (in_sym),
    .bank_t      (bank_t),
    .bank_r      (bank_r),
    .bank_reg    (bank_reg),
    .y0_tag      (y0_tag),
    .y0          (y0),
    .out_valid   (out_valid),
    .out_last    (out_last),
    .out_phase   (out_phase),
    .out_tag     (out_tag),
    .out_lane_ok (out_lane_ok),
    .out_d       (out_d),
    .out_bits    (out_bits),
    .out_clips   (out_clips),
    .busy        (busy)
  );

endmodule
