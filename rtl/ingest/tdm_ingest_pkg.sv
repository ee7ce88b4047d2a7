// Ingest internal types

package tdm_ingest_pkg;
  import tdm_pkg::*;

  localparam int unsigned CH_BEAT_W = $clog2(CH_BEATS);
  localparam int unsigned RE_BEAT_W = $clog2(RE_PER_PRB * RE_BEATS);
  localparam int unsigned CH_SLOTS = CHBUF_PRBS / 2;
  localparam int unsigned CH_BANK_WORDS = CH_SLOTS * CH_BEATS;
  localparam int unsigned CH_BANK_ADDR_W = $clog2(CH_BANK_WORDS);
  localparam int unsigned CH_FIELDS = AXIS_IN_DATA_W / 16;
  localparam int unsigned RE_WORD_W = NUM_ANT * 2 * IN_W;
  localparam int unsigned REBUF_ADDR_W = $clog2(REBUF_RES);
  localparam int unsigned REBUF_COUNT_W = $clog2(REBUF_RES + 1);
  localparam int unsigned RELEASE_DEPTH = 4;

  // Framing commands to a stream's buffer
  typedef enum logic [2:0] {
    CMD_OPEN  = 3'd0,
    CMD_WORD  = 3'd1,
    CMD_CLOSE = 3'd2,
    CMD_BREAK = 3'd3,
    CMD_FILL  = 3'd4
  } tdm_cmd_e;

  // RE release queue entry, one PRB or a range of erased PRBs
  typedef struct packed {
    tdm_job_t job;
    logic [PRB_W-1:0] prb;
    logic [PRB_W-1:0] prb_end;
    logic [RE_IDX_W-1:0] re_last;
    logic fill;
    logic first;
    logic last;
    logic dead;
  } tdm_release_t;

  // Input beat as held by the input buffer
  typedef struct packed {
    logic [AXIS_IN_USER_W-1:0] user;
    logic [AXIS_IN_DATA_W-1:0] data;
    logic last;
  } tdm_beat_t;

endpackage
