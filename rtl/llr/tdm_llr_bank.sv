// LLR unit coefficient banks

module tdm_llr_bank
  import tdm_pkg::*;
#(
  localparam int unsigned HDR_USED = ($bits(tdm_state_hdr_t) + SWORD_W - 1) / SWORD_W
) (
  input  logic                                                   clk,
  input  logic                                                   rst_n,
  input  logic                                                   wr_valid,
  input  logic                                                   wr_bank,
  input  logic [SADDR_W-1:0]                                     wr_addr,
  input  logic [SWORD_W-1:0]                                     wr_data,
  input  logic                                                   set_valid,
  input  logic                                                   set_erase,
  input  logic                                                   set_recomputed,
  input  logic                                                   clear,
  input  logic                                                   release_valid,
  input  logic                                                   release_bank,
  output logic [1:0]                                             valid,
  output logic [1:0]                                             erase,
  output logic [1:0]                                             recomputed,
  output tdm_state_hdr_t [1:0]                                   hdr,
  output tdm_cval_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0]        r,
  output tdm_cint_t [1:0][MAX_LAYERS-1:0][MAX_LAYERS-1:0]        t,
  output logic [1:0][MAX_LAYERS-1:0][REG_W-1:0]                  reg_c
);

  localparam int unsigned MATRIX_WORDS = MAX_LAYERS * MAX_LAYERS;

  logic [1:0][HDR_USED*SWORD_W-1:0] hdr_words;
  logic [SADDR_W-1:0] r_offset;
  logic [SADDR_W-1:0] t_offset;
  logic [SADDR_W-1:0] reg_offset;
  logic [SADDR_W-1:0] hdr_offset;
  logic in_r;
  logic in_t;
  logic in_reg;
  logic in_hdr;

  // Decode the word address, where a wrapped offset falls outside every range
  assign r_offset   = wr_addr - SADDR_W'(SA_R);
  assign t_offset   = wr_addr - SADDR_W'(SA_T);
  assign reg_offset = wr_addr - SADDR_W'(SA_REG);
  assign hdr_offset = wr_addr - SADDR_W'(SA_HDR);
  assign in_r = r_offset < SADDR_W'(MATRIX_WORDS);
  assign in_t = t_offset < SADDR_W'(MATRIX_WORDS);
  assign in_reg = reg_offset < SADDR_W'(MAX_LAYERS);
  assign in_hdr = hdr_offset < SADDR_W'(HDR_USED);

  // Store the words this unit uses
  always_ff @(posedge clk) begin
    if (wr_valid) begin
      if (in_r) begin
        r[wr_bank][r_offset[5:3]][r_offset[2:0]] <= tdm_cval_t'(wr_data);
      end
      if (in_t) begin
        t[wr_bank][t_offset[5:3]][t_offset[2:0]] <= tdm_cint_t'(wr_data[$bits(tdm_cint_t)-1:0]);
      end
      if (in_reg) begin
        reg_c[wr_bank][reg_offset[2:0]] <= wr_data[REG_W-1:0];
      end
      if (in_hdr) begin
        hdr_words[wr_bank][hdr_offset*SWORD_W+:SWORD_W] <= wr_data;
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_hdr
    assign hdr[bank] = tdm_state_hdr_t'(hdr_words[bank][$bits(tdm_state_hdr_t)-1:0]);
  end

  // Valid, erase and recompute marks
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      erase <= '0;
      recomputed <= '0;
    end else begin
      if (release_valid) begin
        valid[release_bank] <= 1'b0;
        erase[release_bank] <= 1'b0;
        recomputed[release_bank] <= 1'b0;
      end
      if (set_valid) begin
        valid[wr_bank] <= 1'b1;
        erase[wr_bank] <= set_erase;
        recomputed[wr_bank] <= set_recomputed;
      end
    end
  end

endmodule
