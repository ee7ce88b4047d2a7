// Front end coefficient banks

module tdm_search_fe_bank
  import tdm_pkg::*;
#(
  localparam int unsigned ROWS = 2 * MAX_LAYERS
) (
  input  logic                                             clk,
  input  logic                                             wr_valid,
  input  logic                                             wr_bank,
  input  logic [SADDR_W-1:0]                               wr_addr,
  input  logic [SWORD_W-1:0]                               wr_data,
  output tdm_cval_t [1:0][ROWS-1:0][NUM_ANT-1:0]           qh,
  output tdm_cval_t [1:0][ROWS-1:0]                        shift
);

  localparam int unsigned MATRIX_WORDS = MAX_LAYERS * NUM_ANT;

  logic [SADDR_W-1:0] qh_offset;
  logic [SADDR_W-1:0] qh_red_offset;
  logic [SADDR_W-1:0] s_offset;
  logic [SADDR_W-1:0] s_red_offset;

  // Decode the word address, where a wrapped offset falls outside every range
  assign qh_offset = wr_addr - SADDR_W'(SA_QH);
  assign qh_red_offset = wr_addr - SADDR_W'(SA_QHRED);
  assign s_offset = wr_addr - SADDR_W'(SA_S);
  assign s_red_offset = wr_addr - SADDR_W'(SA_SRED);

  // Rows 0 to 7 hold Qh and s, rows 8 to 15 Qh_red and s_red. The banks are read 32 words a
  // cycle, which no RAM macro offers, so they stay in flops.
  always_ff @(posedge clk) begin
    if (wr_valid) begin
      if (qh_offset < SADDR_W'(MATRIX_WORDS)) begin
        qh[wr_bank][qh_offset[5:3]][qh_offset[2:0]] <= tdm_cval_t'(wr_data);
      end
      if (qh_red_offset < SADDR_W'(MATRIX_WORDS)) begin
        qh[wr_bank][MAX_LAYERS+int'(qh_red_offset[5:3])][qh_red_offset[2:0]] <= tdm_cval_t'(wr_data);
      end
      if (s_offset < SADDR_W'(MAX_LAYERS)) begin
        shift[wr_bank][s_offset[2:0]] <= tdm_cval_t'(wr_data);
      end
      if (s_red_offset < SADDR_W'(MAX_LAYERS)) begin
        shift[wr_bank][MAX_LAYERS+int'(s_red_offset[2:0])] <= tdm_cval_t'(wr_data);
      end
    end
  end

endmodule
