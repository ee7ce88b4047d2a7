// tdm_lll testbench top

module tdm_lll_tb_top
  import tdm_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  input  logic                          qr_valid,
  output logic                          qr_ready,
  input  logic [$bits(tdm_qr_state_t)-1:0] qr_data,

  output logic                          wr_valid,
  output logic [SADDR_W-1:0]            wr_addr,
  output logic [SWORD_W-1:0]            wr_data,
  output logic                          wr_commit,
  output logic                          wr_redo,
  output logic                          wr_drop,
  input  logic                          wr_ready,

  input  logic                          flush,
  output logic                          commit,
  output logic [SEQ_W-1:0]              commit_seq,
  output logic [PRB_W-1:0]              commit_prb,

  input  logic [JOB_QUEUE_DEPTH-1:0]    ended,
  input  logic                          abort_pulse,
  output logic [NUM_EVENTS-1:0]         event_hit,
  output logic [TAG_W+PRB_W-1:0]        event_info,
  output logic                          busy,
  output logic                          prb_done,

  output logic [15:0]                   prb_cycles,
  output logic [CAP_W-1:0]              prb_swaps,
  output logic                          prb_measured,
  output logic                          engine_busy
);

  tdm_stream_if #(.T(tdm_qr_state_t)) qr_link ();
  tdm_state_wr_if state_wr_link ();
  tdm_pre_if pre_link ();
  tdm_ctl_if ctl_link ();

  assign qr_link.valid = qr_valid;
  assign qr_link.data = tdm_qr_state_t'(qr_data);
  assign qr_ready = qr_link.ready;

  assign wr_valid = state_wr_link.valid;
  assign wr_addr = state_wr_link.addr;
  assign wr_data = state_wr_link.data;
  assign wr_commit = state_wr_link.commit;
  assign wr_redo = state_wr_link.redo;
  assign wr_drop = state_wr_link.drop;
  assign state_wr_link.ready = wr_ready;
  assign state_wr_link.free = '0;

  assign pre_link.flush = flush;
  assign commit = pre_link.commit;
  assign commit_seq = pre_link.commit_seq;
  assign commit_prb = pre_link.commit_prb;

  assign ctl_link.cfg = '0;
  assign ctl_link.abort = abort_pulse;
  assign ctl_link.inject = '0;
  assign ctl_link.ended = ended;
  assign ctl_link.queue_valid = '0;
  assign ctl_link.queue_tag = '0;
  assign event_hit = ctl_link.event_hit;
  assign event_info = ctl_link.event_info;
  assign busy = ctl_link.busy;
  assign prb_done = ctl_link.prb_done;

  tdm_lll u_lll (
    .clk      (clk),
    .rst_n    (rst_n),
    .qr_i     (qr_link),
    .state_wr (state_wr_link),
    .pre      (pre_link),
    .ctl      (ctl_link)
  );

  assign prb_cycles = u_lll.prb_cycles;
  assign prb_swaps = u_lll.prb_swaps;
  assign prb_measured = u_lll.prb_measured;
  assign engine_busy = !u_lll.core_idle && !u_lll.core_done;

endmodule
