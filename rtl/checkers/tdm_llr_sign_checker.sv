// LLR sign checker

module tdm_llr_sign_checker
  import tdm_pkg::*;
#(
  parameter int unsigned TAG_BITS = 4,
  parameter int unsigned PHASE_BITS = 2,
  localparam int unsigned SLOT_BITS = 8 * MAX_LAYERS
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic                               advance,
  input logic                               gather_valid,
  input logic [TAG_BITS-1:0]                gather_tag,
  input logic [SLOT_BITS-1:0]               best_bits,
  input logic                               held_active,
  input logic [PHASE_BITS-1:0]              held_phase,
  input logic                               slots_valid,
  input logic [TAG_BITS-1:0]                slots_tag,
  input logic [MAX_LAYERS-1:0][5:0]         layout_offset,
  input logic [MAX_LAYERS-1:0][3:0]         layout_bits,
  input logic                               form_valid,
  input logic [PHASE_BITS-1:0]              form_phase,
  input logic [TAG_BITS-1:0]                form_tag,
  input logic [LLR_MAG_W-1:0]               llr_clip,
  input logic                               out_valid,
  input logic [TAG_BITS-1:0]                out_tag,
  input logic [8*MAX_LAYERS-1:0][LLR_W-1:0] out_llr
);

  localparam int unsigned RING = 1 << TAG_BITS;
  localparam int unsigned PHASES = 1 << PHASE_BITS;
  localparam int unsigned PHASE_SLOTS_W = $clog2(SLOT_BITS) - PHASE_BITS;

  logic [SLOT_BITS-1:0] best_ring[RING];
  logic [MAX_LAYERS-1:0][5:0] offset_ring[RING];
  logic [MAX_LAYERS-1:0][3:0] bits_ring[RING];
  logic [PHASES-1:0][LLR_MAG_W-1:0] clip_ring[RING];
  logic sign_ok;
  logic magnitude_ok;

  // Keep the best candidate's bits and the byte layout of every RE
  always_ff @(posedge clk) begin
    if (advance && gather_valid) begin
      best_ring[gather_tag] <= best_bits;
    end
    if (advance && slots_valid) begin
      offset_ring[slots_tag] <= layout_offset;
      bits_ring[slots_tag] <= layout_bits;
    end
  end

  // Keep the clip that the last gain stage applies to each phase of an RE, because a write of
  // LLR_CLIP during a job can take effect between two phases
  always_ff @(posedge clk) begin
    if (advance && form_valid) begin
      clip_ring[form_tag][form_phase] <= llr_clip;
    end
  end

  // Every LLR byte has the sign of the best candidate's bit and a magnitude from 1 to the clip of
  // its phase. A clip of zero leaves every byte zero, so the sign is not checked then.
  always_comb begin
    logic signed [LLR_W-1:0] value;
    logic [LLR_MAG_W-1:0] clip;
    sign_ok = 1'b1;
    magnitude_ok = 1'b1;
    value = '0;
    clip = '0;
    for (int j = 0; j < MAX_LAYERS; j++) begin
      for (int index = 0; index < 8; index++) begin
        if (index < int'(bits_ring[out_tag][j])) begin
          value = out_llr[int'(offset_ring[out_tag][j])+index];
          clip = clip_ring[out_tag][(8 * j + index) >> PHASE_SLOTS_W];
          if (clip != '0 && (value < 0) != best_ring[out_tag][8*j+index]) begin
            sign_ok = 1'b0;
          end
          if ((value == 0 && clip != '0) || (value < 0 ? -value : value) > LLR_W'(clip)) begin
            magnitude_ok = 1'b0;
          end
        end
      end
    end
  end

  a_sign_of_best : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> sign_ok)
  else $error("an LLR sign differs from the best candidate's bit");

  a_magnitude_range : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> magnitude_ok)
  else $error("an LLR magnitude is zero or above the clip of its RE");

  // Lists of one RE arrive at least four cycles apart
  a_list_spacing : assert property (@(posedge clk) disable iff (!rst_n)
    advance && gather_valid |-> !held_active || held_phase == PHASE_BITS'(3))
  else $error("list arrived while the gain lanes were busy");

endmodule

bind tdm_llr_soft tdm_llr_sign_checker #(
  .TAG_BITS(TAG_BITS),
  .PHASE_BITS(PHASE_BITS)
) u_sign_checker (
  .clk(clk),
  .rst_n(rst_n),
  .advance(advance),
  .gather_valid(gather_valid),
  .gather_tag(gather_tag),
  .best_bits(gather_bits[0]),
  .held_active(held_active),
  .held_phase(held_phase),
  .slots_valid(slots_valid),
  .slots_tag(slots_tag),
  .layout_offset(layout_offset),
  .layout_bits(layout_bits),
  .form_valid(lane_valid[LANE_STAGES-1]),
  .form_phase(lane_phase[LANE_STAGES-1]),
  .form_tag(lane_tag[LANE_STAGES-1]),
  .llr_clip(llr_clip),
  .out_valid(out_valid),
  .out_tag(out_tag),
  .out_llr(out_llr)
);
