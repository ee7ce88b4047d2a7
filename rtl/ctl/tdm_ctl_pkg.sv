// Control unit register map

package tdm_ctl_pkg;
  import tdm_pkg::*;

  localparam int unsigned WORD_W = AXIL_ADDR_W - 2;

  // Word addresses
  localparam logic [WORD_W-1:0] A_ID = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] A_STATUS = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] A_CONTROL = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] A_INJECT = WORD_W'(12'h00C >> 2);
  localparam logic [WORD_W-1:0] A_IRQ_STATUS = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] A_IRQ_ENABLE = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] A_WATCHDOG = WORD_W'(12'h020 >> 2);
  localparam logic [WORD_W-1:0] A_RE_INTERVAL = WORD_W'(12'h024 >> 2);
  localparam logic [WORD_W-1:0] A_WATERMARK = WORD_W'(12'h028 >> 2);
  localparam logic [WORD_W-1:0] A_TIGHT_SHIFT = WORD_W'(12'h02C >> 2);
  localparam logic [WORD_W-1:0] A_LLR_CLIP = WORD_W'(12'h030 >> 2);
  localparam logic [WORD_W-1:0] A_DESC0 = WORD_W'(12'h040 >> 2);
  localparam logic [WORD_W-1:0] A_DESC1 = WORD_W'(12'h044 >> 2);
  localparam logic [WORD_W-1:0] A_DESC2 = WORD_W'(12'h048 >> 2);
  localparam logic [WORD_W-1:0] A_DESC3 = WORD_W'(12'h04C >> 2);
  localparam logic [WORD_W-1:0] A_PUSH = WORD_W'(12'h050 >> 2);
  localparam logic [WORD_W-1:0] A_PUSH_RESULT = WORD_W'(12'h054 >> 2);
  localparam logic [WORD_W-1:0] A_REC0 = WORD_W'(12'h060 >> 2);
  localparam logic [WORD_W-1:0] A_REC1 = WORD_W'(12'h064 >> 2);
  localparam logic [WORD_W-1:0] A_REC2 = WORD_W'(12'h068 >> 2);
  localparam logic [WORD_W-1:0] A_REC3 = WORD_W'(12'h06C >> 2);
  localparam logic [WORD_W-1:0] A_REC4 = WORD_W'(12'h070 >> 2);
  localparam logic [WORD_W-1:0] A_REC_POP = WORD_W'(12'h074 >> 2);
  localparam logic [WORD_W-1:0] A_LOG_STATUS = WORD_W'(12'h080 >> 2);
  localparam logic [WORD_W-1:0] A_LOG0 = WORD_W'(12'h084 >> 2);
  localparam logic [WORD_W-1:0] A_LOG1 = WORD_W'(12'h088 >> 2);
  localparam logic [WORD_W-1:0] A_LOG_POP = WORD_W'(12'h08C >> 2);
  localparam logic [WORD_W-1:0] A_EVENT_COUNT = WORD_W'(12'h0C0 >> 2);
  localparam logic [WORD_W-1:0] A_PERF_CYCLES = WORD_W'(12'h100 >> 2);
  localparam logic [WORD_W-1:0] A_PERF_RES_OUT = WORD_W'(12'h104 >> 2);
  localparam logic [WORD_W-1:0] A_PERF_QR_BUSY = WORD_W'(12'h108 >> 2);
  localparam logic [WORD_W-1:0] A_PERF_QR_PRBS = WORD_W'(12'h10C >> 2);
  localparam logic [WORD_W-1:0] A_PERF_LLL_BUSY = WORD_W'(12'h110 >> 2);
  localparam logic [WORD_W-1:0] A_PERF_LLL_PRBS = WORD_W'(12'h114 >> 2);
  localparam logic [WORD_W-1:0] A_PERF_CLEAR = WORD_W'(12'h118 >> 2);

  // Reserved descriptor bits
  localparam logic [AXIL_DATA_W-1:0] DESC0_RESERVED = 32'hFC80_0000;
  localparam logic [AXIL_DATA_W-1:0] DESC1_RESERVED = 32'hFE00_FE00;
  localparam logic [AXIL_DATA_W-1:0] DESC3_RESERVED = 32'hFFFF_FF00;

  // Interrupt causes
  localparam int unsigned IRQ_RECORD = 0;
  localparam int unsigned IRQ_REJECT = 1;
  localparam int unsigned IRQ_EVENT = 2;
  localparam int unsigned IRQ_IDLE = 3;

  // Register write strobe
  function automatic logic write_to(logic enable, logic [WORD_W-1:0] actual,
                                    logic [WORD_W-1:0] word);
    return enable && (actual == word);
  endfunction


endpackage
