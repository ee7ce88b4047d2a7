// Teesdale-MIMO shared definitions

package tdm_pkg;

  // Array sizes
  localparam int unsigned NUM_ANT = 8;
  localparam int unsigned MAX_LAYERS = 8;
  localparam int unsigned NUM_LEVELS = 2 * MAX_LAYERS;
  localparam int unsigned MAX_M = 8;
  localparam int unsigned MAX_CHILDREN = 8;
  localparam int unsigned MAX_CAND = MAX_M * MAX_CHILDREN;
  localparam int unsigned BATCH = 8;
  localparam int unsigned RE_PER_PRB = 144;
  localparam int unsigned NUM_PRB = 273;
  localparam int unsigned CH_BEATS = 33;
  localparam int unsigned RE_BEATS = 4;
  localparam int unsigned JOB_QUEUE_DEPTH = 16;
  localparam int unsigned RING_DEPTH = 16;
  localparam int unsigned ERRLOG_DEPTH = 16;
  localparam int unsigned CHBUF_PRBS = 8;
  localparam int unsigned REBUF_RES = 192;
  localparam int unsigned STATE_ENTRIES = 4;
  localparam int unsigned STARTED_JOBS = 8;
  localparam int unsigned Y0_FIFO_DEPTH = 256;

  // External bus widths
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIS_IN_DATA_W = 64;
  localparam int unsigned AXIS_IN_USER_W = 24;
  localparam int unsigned AXIS_OUT_DATA_W = 128;
  localparam int unsigned AXIS_OUT_KEEP_W = AXIS_OUT_DATA_W / 8;
  localparam int unsigned AXIS_OUT_USER_W = 32;

  // Field widths
  localparam int unsigned TAG_W = 8;
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned PRB_W = 9;
  localparam int unsigned LAYER_W = 4;
  localparam int unsigned MOD_W = 2;
  localparam int unsigned DELTA_W = 7;
  localparam int unsigned M_W = 4;
  localparam int unsigned C_W = 8;
  localparam int unsigned CAP_W = 8;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned RE_IDX_W = 8;
  localparam int unsigned CH_ENTRY_W = 3;
  localparam int unsigned CH_ADDR_W = 6;
  localparam int unsigned PERM_W = 3;
  localparam int unsigned CNT_W = 4;
  localparam int unsigned CLIP_CNT_W = 8;
  localparam int unsigned WDOG_W = 4;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned INTERVAL_W = 16;
  localparam int unsigned WATERMARK_W = 16;
  localparam int unsigned LLR_MAG_W = 7;

  // Fixed-point formats (FRAC is the count of fraction bits)
  localparam int unsigned IN_W = 16;
  localparam int unsigned IN_FRAC = 12;
  localparam int unsigned NVAR_W = 16;
  localparam int unsigned NVAR_FRAC = 18;
  localparam int unsigned VAL_W = 18;
  localparam int unsigned VAL_FRAC = 12;
  localparam int unsigned QH_W = 18;
  localparam int unsigned QH_FRAC = 16;
  localparam int unsigned TENT_W = 8;
  localparam int unsigned SYM_W = 10;
  localparam int unsigned MET_W = 32;
  localparam int unsigned MET_FRAC = 20;
  localparam int unsigned RCP_MANT_W = 16;
  localparam int unsigned RCP_SHIFT_W = 7;
  localparam int unsigned REG_W = 16;
  localparam int unsigned GAIN_MANT_W = 23;
  localparam int unsigned GAIN_SHIFT_W = 6;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned SCALE_FRAC = 4;
  localparam int unsigned C_FRAC = 4;
  localparam int unsigned INTERVAL_FRAC = 8;

  // Descriptor limits
  localparam int unsigned DELTA_MIN = 50;
  localparam int unsigned DELTA_MAX = 99;
  localparam int unsigned PRB_COUNT_MAX = NUM_PRB;

  // State buffer words
  localparam int unsigned SWORD_W = 2 * VAL_W;
  localparam int unsigned SADDR_W = 9;
  localparam int unsigned STATE_WORDS = 384;

  // State entry layout, in words from the entry base
  localparam int unsigned SA_HDR = 0;
  localparam int unsigned SA_QH = 16;
  localparam int unsigned SA_S = 80;
  localparam int unsigned SA_QHRED = 88;
  localparam int unsigned SA_SRED = 152;
  localparam int unsigned SA_R = 160;
  localparam int unsigned SA_RRED = 224;
  localparam int unsigned SA_T = 288;
  localparam int unsigned SA_RCP_RED = 352;
  localparam int unsigned SA_REG = 360;
  localparam int unsigned HDR_WORDS = 8;

  // Per-layer modulation
  typedef enum logic [MOD_W-1:0] {
    MOD_QPSK   = 2'd0,
    MOD_16QAM  = 2'd1,
    MOD_64QAM  = 2'd2,
    MOD_256QAM = 2'd3
  } tdm_mod_e;

  // Completion status
  typedef enum logic [1:0] {
    STATUS_OK      = 2'd0,
    STATUS_FLAGGED = 2'd1,
    STATUS_ABORTED = 2'd2
  } tdm_status_e;

  // Event classes, one bit each in tdm_event_t
  typedef enum int unsigned {
    EV_FRAMING_CH     = 0,
    EV_FRAMING_RE     = 1,
    EV_PARITY_CH      = 2,
    EV_PARITY_RE      = 3,
    EV_PARITY_STATE   = 4,
    EV_RANK_DEF       = 5,
    EV_LLL_CAP        = 6,
    EV_LLL_OVERFLOW   = 7,
    EV_WATCHDOG       = 8,
    EV_TIGHTENED      = 9,
    EV_PRB_ERASED     = 10,
    EV_DESC_REJECT    = 11,
    EV_ABORT          = 12,
    EV_RING_LOST      = 13,
    NUM_EVENTS        = 14
  } tdm_event_e;

  // Descriptor rejection reasons
  typedef enum logic [3:0] {
    REJ_NONE       = 4'd0,
    REJ_QUEUE_FULL = 4'd1,
    REJ_RING_FULL  = 4'd2,
    REJ_FIRST_PRB  = 4'd3,
    REJ_PRB_COUNT  = 4'd4,
    REJ_PRB_RANGE  = 4'd5,
    REJ_LAYERS     = 4'd6,
    REJ_DELTA      = 4'd7,
    REJ_M          = 4'd8,
    REJ_RESERVED   = 4'd9,
    REJ_SEQ_BUSY   = 4'd10,
    REJ_DUP_TAG    = 4'd11
  } tdm_reject_e;

  // Complex values
  typedef struct packed {
    logic signed [IN_W-1:0] im;
    logic signed [IN_W-1:0] re;
  } tdm_c16_t;

  typedef struct packed {
    logic signed [VAL_W-1:0] im;
    logic signed [VAL_W-1:0] re;
  } tdm_cval_t;

  typedef struct packed {
    logic signed [TENT_W-1:0] im;
    logic signed [TENT_W-1:0] re;
  } tdm_cint_t;

  // Reciprocal, value = mant * 2^-(15 + shift)
  typedef struct packed {
    logic signed [RCP_SHIFT_W-1:0] shift;
    logic [RCP_MANT_W-1:0] mant;
  } tdm_rcp_t;

  // LLR gain, LLR = diff * mant * 2^-shift
  typedef struct packed {
    logic [GAIN_SHIFT_W-1:0] shift;
    logic [GAIN_MANT_W-1:0] mant;
  } tdm_gain_t;

  // Job parameters, travelling with every PRB and RE
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [TAG_W-1:0] tag;
    logic [PRB_W-1:0] first_prb;
    logic [PRB_W-1:0] prb_count;
    logic [LAYER_W-1:0] layers;
    tdm_mod_e [MAX_LAYERS-1:0] mods;
    logic [DELTA_W-1:0] delta;
    logic [M_W-1:0] m;
    logic [C_W-1:0] c;
    logic adaptive_en;
    logic lll_en;
    logic [CAP_W-1:0] swap_cap;
    logic [SCALE_W-1:0] llr_scale;
  } tdm_job_t;

  // PRB status flags
  typedef struct packed {
    logic erased;
    logic rank_def;
    logic capped;
    logic recomputed;
  } tdm_prb_flags_t;

  // PRB record, ingest to preprocessing to state
  typedef struct packed {
    tdm_job_t job;
    logic [PRB_W-1:0] prb;
    logic [CH_ENTRY_W-1:0] chan_entry;
    logic first_of_job;
    logic last_of_job;
    logic recompute;
    tdm_prb_flags_t flags;
  } tdm_prb_info_t;

  // Channel entry release, search to ingest. A release by name leaves entry at zero.
  typedef struct packed {
    logic by_name;
    logic [SEQ_W-1:0] seq;
    logic [PRB_W-1:0] prb;
    logic [CH_ENTRY_W-1:0] entry;
  } tdm_chan_free_t;

  // Oldest live channel entry, ingest to search
  typedef struct packed {
    logic valid;
    logic erased;
    logic [SEQ_W-1:0] seq;
    logic [PRB_W-1:0] prb;
    logic [CH_ENTRY_W-1:0] entry;
  } tdm_chan_oldest_t;

  // RE record, ingest to search
  typedef struct packed {
    tdm_job_t job;
    logic [PRB_W-1:0] prb;
    logic [RE_IDX_W-1:0] re_idx;
    logic first_of_prb;
    logic last_of_prb;
    logic first_of_job;
    logic last_of_job;
    logic erased;
    logic no_state;
    logic marker;
    tdm_c16_t [NUM_ANT-1:0] y;
  } tdm_re_t;

  // Preprocessed PRB, QR to LLL
  typedef struct packed {
    tdm_prb_info_t info;
    logic [MAX_LAYERS-1:0][PERM_W-1:0] perm;
    tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r;
    tdm_rcp_t [MAX_LAYERS-1:0] rcp;
    tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0] qh;
    tdm_cval_t [MAX_LAYERS-1:0] s;
    logic [MAX_LAYERS-1:0][REG_W-1:0] reg_c;
    tdm_gain_t gain;
  } tdm_qr_state_t;

  // State entry header, spread LSB first over words SA_HDR onward
  typedef struct packed {
    tdm_prb_info_t info;
    logic [MAX_LAYERS-1:0][PERM_W-1:0] perm;
    tdm_gain_t gain;
  } tdm_state_hdr_t;

  // Per-RE flags
  typedef struct packed {
    logic first_of_prb;
    logic last_of_prb;
    logic first_of_job;
    logic last_of_job;
    logic erased;
    logic no_state;
    logic marker;
    logic tightened;
    logic watchdog;
    logic bank;
  } tdm_re_flags_t;

  // Search token, front end through the stages to tdm_llr
  typedef struct packed {
    tdm_job_t job;
    logic [PRB_W-1:0] prb;
    logic [RE_IDX_W-1:0] re_idx;
    tdm_re_flags_t flags;
    tdm_prb_flags_t prb_flags;
    logic [C_W-1:0] c_eff;
    logic signed [NUM_LEVELS-1:0][VAL_W-1:0] yred;
    logic [CNT_W-1:0] count;
    logic [MAX_M-1:0][MET_W-1:0] metric;
    logic signed [MAX_M-1:0][NUM_LEVELS-1:0][SYM_W-1:0] sym;
  } tdm_tok_t;

  // Side FIFO word, front end to tdm_llr
  typedef struct packed {
    tdm_cval_t [MAX_LAYERS-1:0] y0;
  } tdm_y0_t;

  // LLRs of one RE, tdm_llr to tdm_out
  typedef struct packed {
    tdm_job_t job;
    logic [PRB_W-1:0] prb;
    logic [RE_IDX_W-1:0] re_idx;
    tdm_re_flags_t flags;
    tdm_prb_flags_t prb_flags;
    logic clipped;
    logic [CLIP_CNT_W-1:0] clip_count;
    logic [8*MAX_LAYERS-1:0][LLR_W-1:0] llr;
  } tdm_llr_t;

  // Completion record
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    tdm_status_e status;
    logic [15:0] re_count;
    logic [15:0] erased_count;
    logic [23:0] clip_count;
    logic [PRB_W-1:0] capped_prbs;
    logic [PRB_W-1:0] recomputed_prbs;
    logic [PRB_W-1:0] rank_def_prbs;
    logic [PRB_W-1:0] erased_prbs;
  } tdm_record_t;

  // Global settings from registers
  typedef struct packed {
    logic [WDOG_W-1:0] watchdog_limit;
    logic [INTERVAL_W-1:0] re_interval;
    logic [WATERMARK_W-1:0] watermark;
    logic [SHIFT_W-1:0] tight_shift;
    logic [LLR_MAG_W-1:0] llr_clip;
  } tdm_cfg_t;

  typedef logic [NUM_EVENTS-1:0] tdm_event_t;

  // Reset values of the global settings
  localparam logic [WDOG_W-1:0] WDOG_DEFAULT = 4'd8;
  localparam logic [INTERVAL_W-1:0] INTERVAL_DEFAULT = 16'd1953;
  localparam logic [WATERMARK_W-1:0] WATERMARK_DEFAULT = 16'd192;
  localparam logic [SHIFT_W-1:0] SHIFT_DEFAULT = 3'd1;
  localparam logic [LLR_MAG_W-1:0] LLR_CLIP_DEFAULT = 7'd127;

  // TS 38.211 normalization c_l, unsigned with 16 fraction bits
  function automatic logic [15:0] mod_scale(tdm_mod_e mod);
    case (mod)
      MOD_QPSK:  return 16'd46341;
      MOD_16QAM: return 16'd20724;
      MOD_64QAM: return 16'd10112;
      default:   return 16'd5026;
    endcase
  endfunction

  // c_l squared, unsigned with 16 fraction bits
  function automatic logic [15:0] mod_scale_sq(tdm_mod_e mod);
    case (mod)
      MOD_QPSK:  return 16'd32768;
      MOD_16QAM: return 16'd6554;
      MOD_64QAM: return 16'd1560;
      default:   return 16'd386;
    endcase
  endfunction

  // Bits per real dimension
  function automatic logic [2:0] mod_half_bits(tdm_mod_e mod);
    case (mod)
      MOD_QPSK:  return 3'd1;
      MOD_16QAM: return 3'd2;
      MOD_64QAM: return 3'd3;
      default:   return 3'd4;
    endcase
  endfunction

endpackage
