// LLR unit list sort and soft bits

module tdm_llr_soft
  import tdm_pkg::*;
#(
  parameter int unsigned LANES = 2,
  parameter int unsigned TAG_BITS = 4,
  parameter int unsigned PHASE_BITS = 2,
  localparam int unsigned D_W = 40,
  localparam int unsigned SLOT_BITS = 8 * MAX_LAYERS
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
  input  logic                                     advance,

  input  logic                                     in_valid,
  input  logic                                     in_last,
  input  logic [PHASE_BITS-1:0]                    in_phase,
  input  logic [TAG_BITS-1:0]                      in_tag,
  input  logic [LANES-1:0]                         in_lane_ok,
  input  logic [LANES-1:0][D_W-1:0]                in_d,
  input  logic [LANES-1:0][SLOT_BITS-1:0]          in_bits,
  input  logic [LANES-1:0][4:0]                    in_clips,

  output logic [TAG_BITS-1:0]                      gain_tag,
  input  tdm_gain_t                                gain,
  input  logic [LLR_MAG_W-1:0]                     llr_clip,
  output logic [TAG_BITS-1:0]                      layout_tag,
  input  logic [MAX_LAYERS-1:0][5:0]               layout_offset,
  input  logic [MAX_LAYERS-1:0][3:0]               layout_bits,

  output logic                                     out_valid,
  output logic [TAG_BITS-1:0]                      out_tag,
  output logic [CLIP_CNT_W-1:0]                    out_clip_count,
  output logic [8*MAX_LAYERS-1:0][LLR_W-1:0]       out_llr,
  output logic                                     busy
);

  localparam int unsigned LIST = MAX_M;
  localparam int unsigned INDEX_W = $clog2(LIST);
  localparam int unsigned KEY_W = 1 + D_W + INDEX_W;
  localparam int unsigned SORT_LAYERS = 6;
  localparam int unsigned GAIN_LANES = SLOT_BITS / 4;
  localparam int unsigned LANE_STAGES = 9;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic signed [D_W-1:0] d_t;

  // Batcher odd-even merge sort of 8, pairs per layer
  localparam int unsigned PAIRS = 19;
  localparam int unsigned PAIR_LAYER[PAIRS] = '{0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 3, 3, 3, 3, 4, 4, 5, 5, 5};
  localparam int unsigned PAIR_LOW[PAIRS] = '{0, 2, 4, 6, 0, 1, 4, 5, 1, 5, 0, 1, 2, 3, 2, 3, 1, 3, 5};
  localparam int unsigned PAIR_HIGH[PAIRS] = '{1, 3, 5, 7, 2, 3, 6, 7, 2, 6, 4, 5, 6, 7, 4, 5, 2, 4, 6};

  // Collect the list of one RE
  d_t [LIST-1:0] collect_d;
  logic [LIST-1:0][SLOT_BITS-1:0] collect_bits;
  logic [LIST-1:0] collect_ok;
  logic [CLIP_CNT_W-1:0] collect_clips;

  logic list_valid;
  logic [TAG_BITS-1:0] list_tag;
  key_t [LIST-1:0] list_key;
  logic [LIST-1:0][SLOT_BITS-1:0] list_bits;
  logic [CLIP_CNT_W-1:0] list_clips;

  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      logic [CLIP_CNT_W-1:0] clips;
      clips = (in_phase == '0) ? '0 : collect_clips;
      for (int lane = 0; lane < LANES; lane++) begin
        collect_d[LANES*int'(in_phase)+lane] <= d_t'(in_d[lane]);
        collect_bits[LANES*int'(in_phase)+lane] <= in_bits[lane];
        collect_ok[LANES*int'(in_phase)+lane] <= in_lane_ok[lane];
        clips = clips + CLIP_CNT_W'(in_clips[lane]);
      end
      collect_clips <= clips;
    end
  end

  // Form the sort keys once the last pair has arrived
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_valid <= 1'b0;
    end else if (advance) begin
      list_valid <= in_valid && in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && in_valid && in_last) begin
      logic [CLIP_CNT_W-1:0] clips;
      clips = collect_clips;
      for (int index = 0; index < LIST; index++) begin
        d_t metric;
        logic ok;
        logic [SLOT_BITS-1:0] slot_bits;
        metric = collect_d[index];
        ok = collect_ok[index];
        slot_bits = collect_bits[index];
        for (int lane = 0; lane < LANES; lane++) begin
          if (index == LANES * int'(in_phase) + lane) begin
            metric = d_t'(in_d[lane]);
            ok = in_lane_ok[lane];
            slot_bits = in_bits[lane];
          end
        end
        list_key[index] <= {!ok, !metric[D_W-1], metric[D_W-2:0], INDEX_W'(index)};
        list_bits[index] <= slot_bits;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        clips = clips + CLIP_CNT_W'(in_clips[lane]);
      end
      list_clips <= clips;
      list_tag <= in_tag;
    end
  end

  // Sorting network, one compare-and-select per layer
  key_t [SORT_LAYERS:0][LIST-1:0] sort_key;
  logic [SORT_LAYERS:0] sort_valid;
  logic [SORT_LAYERS:0][TAG_BITS-1:0] sort_tag;
  logic [SORT_LAYERS:0][LIST-1:0][SLOT_BITS-1:0] sort_bits;
  logic [SORT_LAYERS:0][CLIP_CNT_W-1:0] sort_clips;

  assign sort_key[0] = list_key;
  assign sort_valid[0] = list_valid;
  assign sort_tag[0] = list_tag;
  assign sort_bits[0] = list_bits;
  assign sort_clips[0] = list_clips;

  for (genvar layer = 0; layer < SORT_LAYERS; layer++) begin : g_sort
    key_t [LIST-1:0] next;

    always_comb begin
      next = sort_key[layer];
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (PAIR_LAYER[pair] == layer
            && sort_key[layer][PAIR_HIGH[pair]] < sort_key[layer][PAIR_LOW[pair]]) begin
          next[PAIR_LOW[pair]] = sort_key[layer][PAIR_HIGH[pair]];
          next[PAIR_HIGH[pair]] = sort_key[layer][PAIR_LOW[pair]];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sort_valid[layer+1] <= 1'b0;
      end else if (advance) begin
        sort_valid[layer+1] <= sort_valid[layer];
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        sort_key[layer+1] <= next;
        sort_tag[layer+1] <= sort_tag[layer];
        sort_bits[layer+1] <= sort_bits[layer];
        sort_clips[layer+1] <= sort_clips[layer];
      end
    end
  end

  // Gather the bits in rank order
  logic gather_valid;
  logic [TAG_BITS-1:0] gather_tag;
  logic [CLIP_CNT_W-1:0] gather_clips;
  logic [LIST-1:0][SLOT_BITS-1:0] gather_bits;
  d_t [LIST-1:0] gather_d;
  logic [LIST-1:0] gather_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gather_valid <= 1'b0;
    end else if (advance) begin
      gather_valid <= sort_valid[SORT_LAYERS];
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int rank = 0; rank < LIST; rank++) begin
        key_t key;
        key = sort_key[SORT_LAYERS][rank];
        gather_bits[rank] <= sort_bits[SORT_LAYERS][key[INDEX_W-1:0]];
        gather_d[rank] <= d_t'({!key[KEY_W-2], key[KEY_W-3:INDEX_W]});
        gather_ok[rank] <= !key[KEY_W-1];
      end
      gather_tag <= sort_tag[SORT_LAYERS];
      gather_clips <= sort_clips[SORT_LAYERS];
    end
  end

  // Counter-hypothesis per bit, held for the four gain phases
  logic [TAG_BITS-1:0] held_tag;
  logic [CLIP_CNT_W-1:0] held_clips;
  d_t held_best;
  d_t [SLOT_BITS-1:0] held_other;
  logic [SLOT_BITS-1:0] held_missing;
  logic [SLOT_BITS-1:0] held_beta;
  logic held_active;
  logic [PHASE_BITS-1:0] held_phase;

  always_ff @(posedge clk) begin
    if (advance && gather_valid) begin
      for (int slot = 0; slot < SLOT_BITS; slot++) begin
        logic beta;
        logic found;
        d_t other;
        beta = gather_bits[0][slot];
        found = 1'b0;
        other = '0;
        for (int rank = LIST - 1; rank >= 1; rank--) begin
          if (gather_ok[rank] && (gather_bits[rank][slot] != beta)) begin
            found = 1'b1;
            other = gather_d[rank];
          end
        end
        held_beta[slot] <= beta;
        held_missing[slot] <= !found;
        held_other[slot] <= other;
      end
      held_best <= gather_d[0];
      held_tag <= gather_tag;
      held_clips <= gather_clips;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_active <= 1'b0;
      held_phase <= '0;
    end else if (advance) begin
      if (gather_valid) begin
        held_active <= 1'b1;
        held_phase <= '0;
      end else if (held_active) begin
        held_phase <= held_phase + 1'b1;
        held_active <= (held_phase != PHASE_BITS'(3));
      end
    end
  end

  assign gain_tag = held_tag;

  // Gain lanes, sixteen bits a cycle. Each lane registers the group of the phase in its stage 0.
  logic [LANE_STAGES:0] lane_valid;
  logic [LANE_STAGES:0][PHASE_BITS-1:0] lane_phase;
  logic [LANE_STAGES:0][TAG_BITS-1:0] lane_tag;
  logic [LANE_STAGES:0][CLIP_CNT_W-1:0] lane_clips;
  logic [GAIN_LANES-1:0][LLR_W-1:0] lane_llr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= '0;
    end else if (advance) begin
      lane_valid <= {lane_valid[LANE_STAGES-1:0], held_active};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      lane_phase <= {lane_phase[LANE_STAGES-1:0], held_phase};
      lane_tag <= {lane_tag[LANE_STAGES-1:0], held_tag};
      lane_clips <= {lane_clips[LANE_STAGES-1:0], held_clips};
    end
  end

  for (genvar lane = 0; lane < GAIN_LANES; lane++) begin : g_gain
    tdm_llr_gain u_gain (
      .clk     (clk),
      .advance (advance),
      .best    (held_best),
      .other   (held_other[GAIN_LANES*held_phase+lane]),
      .mant    (gain.mant),
      .missing (held_missing[GAIN_LANES*held_phase+lane]),
      .beta    (held_beta[GAIN_LANES*held_phase+lane]),
      .shift   (gain.shift),
      .llr_clip(llr_clip),
      .llr     (lane_llr[lane])
    );
  end

  // Assemble the sixteen-bit groups in sorted-position slots
  logic [SLOT_BITS-1:0][LLR_W-1:0] slots;
  logic slots_valid;
  logic [TAG_BITS-1:0] slots_tag;
  logic [CLIP_CNT_W-1:0] slots_clips;

  always_ff @(posedge clk) begin
    if (advance && lane_valid[LANE_STAGES]) begin
      slots[GAIN_LANES*lane_phase[LANE_STAGES]+:GAIN_LANES] <= lane_llr;
      slots_tag <= lane_tag[LANE_STAGES];
      slots_clips <= lane_clips[LANE_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots_valid <= 1'b0;
    end else if (advance) begin
      slots_valid <= lane_valid[LANE_STAGES] && (lane_phase[LANE_STAGES] == PHASE_BITS'(3));
    end
  end

  assign layout_tag = slots_tag;

  // Place every layer at its byte offset in original layer order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= slots_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && slots_valid) begin
      logic [8*MAX_LAYERS*LLR_W-1:0] dense;
      dense = '0;
      for (int j = 0; j < MAX_LAYERS; j++) begin
        logic [8*LLR_W-1:0] group;
        group = '0;
        for (int index = 0; index < 8; index++) begin
          if (index < int'(layout_bits[j])) begin
            group[LLR_W*index+:LLR_W] = slots[8*j+index];
          end
        end
        dense = dense | ((8 * MAX_LAYERS * LLR_W)'(group) << (LLR_W * int'(layout_offset[j])));
      end
      out_llr <= dense;
      out_tag <= slots_tag;
      out_clip_count <= slots_clips;
    end
  end

  assign busy = (|sort_valid) || gather_valid || held_active || (|lane_valid) || slots_valid;

endmodule
