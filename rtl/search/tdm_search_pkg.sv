// Search stage helpers

package tdm_search_pkg;

  localparam int unsigned RANK_W = $clog2(tdm_pkg::MAX_CHILDREN);
  localparam int unsigned B_W = 20;
  localparam int unsigned X0_W = tdm_pkg::SYM_W + 1;
  localparam logic signed [X0_W+1:0] SYM_HIGH = (X0_W + 2)'(2 ** (tdm_pkg::SYM_W - 1) - 1);
  localparam logic signed [X0_W+1:0] SYM_LOW = -(X0_W + 2)'(2 ** (tdm_pkg::SYM_W - 1));

  // Job fields that the stages read, held once per sequence number
  typedef struct packed {
    logic [tdm_pkg::LAYER_W-1:0] layers;
    tdm_pkg::tdm_mod_e [tdm_pkg::MAX_LAYERS-1:0] mods;
    logic [tdm_pkg::M_W-1:0] m;
    logic adaptive_en;
  } job_params_t;

  // Token between the stages, whose job is named by its sequence number alone
  typedef struct packed {
    logic [tdm_pkg::SEQ_W-1:0] seq;
    logic [tdm_pkg::PRB_W-1:0] prb;
    logic [tdm_pkg::RE_IDX_W-1:0] re_idx;
    tdm_pkg::tdm_re_flags_t flags;
    tdm_pkg::tdm_prb_flags_t prb_flags;
    logic [tdm_pkg::C_W-1:0] c_eff;
    logic signed [tdm_pkg::NUM_LEVELS-1:0][tdm_pkg::VAL_W-1:0] yred;
    logic [tdm_pkg::CNT_W-1:0] count;
    logic [tdm_pkg::MAX_M-1:0][tdm_pkg::MET_W-1:0] metric;
    logic signed [tdm_pkg::MAX_M-1:0][tdm_pkg::NUM_LEVELS-1:0][tdm_pkg::SYM_W-1:0] sym;
  } stage_tok_t;

  // Levels in use, 2L, clipped to the instance
  function automatic logic [4:0] top_levels(logic [tdm_pkg::LAYER_W-1:0] layers, logic [4:0] levels);
    logic [5:0] doubled;
    doubled = 6'(layers) << 1;
    return (doubled > 6'(levels)) ? levels : 5'(doubled);
  endfunction

  // Schnorr-Euchner offset of child rank t: 0, +1, -1, +2, -2 ... toward dir first
  function automatic logic signed [3:0] child_offset(logic [RANK_W-1:0] rank, logic dir);
    logic [3:0] half;
    logic signed [3:0] step;
    half = (4'(rank) + 4'(rank[0])) >> 1;
    step = rank[0] ? $signed(half) : -$signed(half);
    return dir ? step : -step;
  endfunction

  // Child symbol, saturated to the symbol width
  function automatic logic signed [tdm_pkg::SYM_W-1:0] child_symbol(
    logic signed [X0_W-1:0] x0,
    logic [RANK_W-1:0] rank,
    logic dir
  );
    logic signed [X0_W+1:0] wide;
    wide = (X0_W + 2)'(x0) + (X0_W + 2)'(child_offset(rank, dir));
    if (wide > SYM_HIGH) begin
      return {1'b0, {(tdm_pkg::SYM_W - 1) {1'b1}}};
    end
    if (wide < SYM_LOW) begin
      return {1'b1, {(tdm_pkg::SYM_W - 1) {1'b0}}};
    end
    return tdm_pkg::SYM_W'(wide);
  endfunction

endpackage
