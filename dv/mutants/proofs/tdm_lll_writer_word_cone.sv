// Word select of the LLL state writer

module tdm_lll_writer_word_cone
  import tdm_pkg::*;
(
  input  logic [SADDR_W-1:0]                         next_addr,
  input  logic                                       erased,
  input  logic [HDR_WORDS*SWORD_W-1:0]               hdr_bits,
  input  tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r_q,
  input  tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0]    qh_q,
  input  tdm_cval_t [MAX_LAYERS-1:0]                 s_q,
  input  logic [MAX_LAYERS-1:0][REG_W-1:0]           reg_q,
  input  tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r_red_q,
  input  tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0]    qh_red_q,
  input  tdm_cval_t [MAX_LAYERS-1:0]                 s_red_q,
  input  tdm_rcp_t [MAX_LAYERS-1:0]                  rcp_red_q,
  input  tdm_cint_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] t_q,
  output logic [SWORD_W-1:0]                         next_word
);

  localparam int unsigned GROUP_W = SADDR_W - 3;

  // Word at an entry offset, as in tdm_lll_writer
  always_comb begin
    logic [GROUP_W-1:0] group;
    logic [2:0] index;
    group = next_addr[SADDR_W-1:3];
    index = next_addr[2:0];
    next_word = '0;
    if (group == GROUP_W'(SA_HDR / 8)) begin
      next_word = hdr_bits[index*SWORD_W+:SWORD_W];
    end else if (!erased) begin
      if (group >= GROUP_W'(SA_QH / 8) && group < GROUP_W'(SA_S / 8)) begin
        next_word = qh_q[3'(group - GROUP_W'(SA_QH / 8))][index];
      end else if (group == GROUP_W'(SA_S / 8)) begin
        next_word = s_q[index];
      end else if (group >= GROUP_W'(SA_QHRED / 8) && group < GROUP_W'(SA_SRED / 8)) begin
        next_word = qh_red_q[3'(group - GROUP_W'(SA_QHRED / 8))][index];
      end else if (group == GROUP_W'(SA_SRED / 8)) begin
        next_word = s_red_q[index];
      end else if (group >= GROUP_W'(SA_R / 8) && group < GROUP_W'(SA_RRED / 8)) begin
`ifdef MUTATED
        next_word = r_q[3'(group + GROUP_W'(SA_R / 8))][index];
`else
        next_word = r_q[3'(group - GROUP_W'(SA_R / 8))][index];
`endif
      end else if (group >= GROUP_W'(SA_RRED / 8) && group < GROUP_W'(SA_T / 8)) begin
        next_word = r_red_q[3'(group - GROUP_W'(SA_RRED / 8))][index];
      end else if (group >= GROUP_W'(SA_T / 8) && group < GROUP_W'(SA_RCP_RED / 8)) begin
        next_word = SWORD_W'(t_q[3'(group - GROUP_W'(SA_T / 8))][index]);
      end else if (group == GROUP_W'(SA_RCP_RED / 8)) begin
        next_word = SWORD_W'(rcp_red_q[index]);
      end else if (group == GROUP_W'(SA_REG / 8)) begin
        next_word = SWORD_W'(reg_q[index]);
      end
    end
  end

endmodule
