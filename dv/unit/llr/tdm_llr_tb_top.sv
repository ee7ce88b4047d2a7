// LLR unit testbench top

module tdm_llr_tb_top
  import tdm_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     list_valid,
  output logic                     list_ready,
  input  logic [$bits(tdm_tok_t)-1:0] list_data,
  input  logic                     y0_valid,
  output logic                     y0_ready,
  input  logic [$bits(tdm_y0_t)-1:0] y0_data,
  input  logic                     load_wr_valid,
  input  logic                     load_wr_bank,
  input  logic [SADDR_W-1:0]       load_wr_addr,
  input  logic [SWORD_W-1:0]       load_wr_data,
  input  logic                     load_set_valid,
  input  logic                     load_set_erase,
  input  logic                     load_set_recomputed,
  input  logic [SEQ_W+PRB_W-1:0]   load_set_tag,
  output logic [1:0]               load_bank_free,
  output logic                     llr_valid,
  input  logic                     llr_ready,
  output logic [$bits(tdm_llr_t)-1:0] llr_data,
  input  logic [LLR_MAG_W-1:0]     llr_clip,
  input  logic                     abort,
  input  logic [JOB_QUEUE_DEPTH-1:0] ended,
  output logic                     busy,
  output logic                     prb_done
);

  tdm_stream_if #(.T(tdm_tok_t)) list_link ();
  tdm_stream_if #(.T(tdm_y0_t)) y0_link ();
  tdm_stream_if #(.T(tdm_llr_t)) llr_link ();
  tdm_bank_load_if load_link ();
  tdm_ctl_if ctl ();

  // Inputs
  assign list_link.valid = list_valid;
  assign list_link.data = tdm_tok_t'(list_data);
  assign list_ready = list_link.ready;
  assign y0_link.valid = y0_valid;
  assign y0_link.data = tdm_y0_t'(y0_data);
  assign y0_ready = y0_link.ready;

  // Bank loads
  assign load_link.wr_valid = load_wr_valid;
  assign load_link.wr_bank = load_wr_bank;
  assign load_link.wr_addr = load_wr_addr;
  assign load_link.wr_data = load_wr_data;
  assign load_link.set_valid = load_set_valid;
  assign load_link.set_erase = load_set_erase;
  assign load_link.set_recomputed = load_set_recomputed;
  assign load_link.set_tag = load_set_tag;
  assign load_bank_free = load_link.bank_free;

  // Output
  assign llr_valid = llr_link.valid;
  assign llr_data = llr_link.data;
  assign llr_link.ready = llr_ready;

  // Control sideband
  always_comb begin
    ctl.cfg = '0;
    ctl.cfg.llr_clip = llr_clip;
  end
  assign ctl.abort = abort;
  assign ctl.inject = '0;
  assign ctl.ended = ended;
  assign ctl.queue_valid = '0;
  assign ctl.queue_tag = '0;
  assign busy = ctl.busy;
  assign prb_done = ctl.prb_done;

  tdm_llr u_dut (
    .clk   (clk),
    .rst_n (rst_n),
    .list_i(list_link),
    .y0_i  (y0_link),
    .load  (load_link),
    .llr_o (llr_link),
    .ctl   (ctl)
  );

endmodule
