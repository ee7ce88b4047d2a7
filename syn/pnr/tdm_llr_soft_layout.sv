// LLR list sort and soft bits at a reduced count of bit slots, for layout

module tdm_llr_soft_layout
  import tdm_pkg::*;
#(
  parameter  int unsigned LANES      = 2,
  parameter  int unsigned TAG_BITS   = 4,
  parameter  int unsigned PHASE_BITS = 2,
  parameter  int unsigned KEPT_BITS  = 32,
  localparam int unsigned D_W        = 40,
  localparam int unsigned SLOT_BITS  = 8 * MAX_LAYERS
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               advance,
  input  logic                               in_valid,
  input  logic                               in_last,
  input  logic [PHASE_BITS-1:0]              in_phase,
  input  logic [TAG_BITS-1:0]                in_tag,
  input  logic [LANES-1:0]                   in_lane_ok,
  input  logic [LANES-1:0][D_W-1:0]          in_d,
  input  logic [LANES-1:0][KEPT_BITS-1:0]    in_bits,
  input  logic [LANES-1:0][4:0]              in_clips,
  output logic [TAG_BITS-1:0]                gain_tag,
  input  tdm_gain_t                          gain,
  input  logic [LLR_MAG_W-1:0]               llr_clip,
  output logic [TAG_BITS-1:0]                layout_tag,
  input  logic [MAX_LAYERS-1:0][5:0]         layout_offset,
  input  logic [MAX_LAYERS-1:0][3:0]         layout_bits,
  output logic                               out_valid,
  output logic [TAG_BITS-1:0]                out_tag,
  output logic [CLIP_CNT_W-1:0]              out_clip_count,
  output logic [8*MAX_LAYERS-1:0][LLR_W-1:0] out_llr,
  output logic                               busy
);

  logic [LANES-1:0][SLOT_BITS-1:0] slot_bits;

  // Tie off the bit slots past the kept ones
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign slot_bits[lane] = SLOT_BITS'(in_bits[lane]);
  end

  // Sort and soft bits
  tdm_llr_soft #(
    .LANES     (LANES),
    .TAG_BITS  (TAG_BITS),
    .PHASE_BITS(PHASE_BITS)
  ) u_soft (
    .clk           (clk),
    .rst_n         (rst_n),
    .advance       (advance),
    .in_valid      (in_valid),
    .in_last       (in_last),
    .in_phase      (in_phase),
    .in_tag        (in_tag),
    .in_lane_ok    (in_lane_ok),
    .in_d          (in_d),
    .in_bits       (slot_bits),
    .in_clips      (in_clips),
    .gain_tag      (gain_tag),
    .gain          (gain),
    .llr_clip      (llr_clip),
    .layout_tag    (layout_tag),
    .layout_offset (layout_offset),
    .layout_bits   (layout_bits),
    .out_valid     (out_valid),
    .out_tag       (out_tag),
    .out_clip_count(out_clip_count),
    .out_llr       (out_llr),
    .busy          (busy)
  );

endmodule
