// State buffer testbench top

module tdm_state_buf_tb_top
  import tdm_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  input  logic               wr_valid,
  input  logic [SADDR_W-1:0] wr_addr,
  input  logic [SWORD_W-1:0] wr_data,
  input  logic               wr_commit,
  input  logic               wr_redo,
  input  logic               wr_drop,
  output logic               wr_ready,
  output logic               rd_avail,
  input  logic               rd_en,
  input  logic [SADDR_W-1:0] rd_addr,
  output logic               rd_rvalid,
  output logic [SWORD_W-1:0] rd_rdata,
  output logic               rd_perr,
  output logic               rd_repaired,
  input  logic               rd_pop,
  input  logic               rd_invalidate,
  input  logic               inject,
  input  logic               abort,
  output logic               busy
);

  tdm_state_wr_if state_wr ();
  tdm_state_rd_if state_rd ();
  tdm_ctl_if ctl ();

  // Writer side
  assign state_wr.valid = wr_valid;
  assign state_wr.addr = wr_addr;
  assign state_wr.data = wr_data;
  assign state_wr.commit = wr_commit;
  assign state_wr.redo = wr_redo;
  assign state_wr.drop = wr_drop;
  assign wr_ready = state_wr.ready;

  // Reader side
  assign rd_avail = state_rd.avail;
  assign state_rd.rd_en = rd_en;
  assign state_rd.rd_addr = rd_addr;
  assign rd_rvalid = state_rd.rvalid;
  assign rd_rdata = state_rd.rdata;
  assign rd_perr = state_rd.perr;
  assign rd_repaired = state_rd.repaired;
  assign state_rd.pop = rd_pop;
  assign state_rd.invalidate = rd_invalidate;

  // Control sideband
  assign ctl.cfg = '0;
  assign ctl.abort = abort;
  assign ctl.inject = {1'b0, inject};
  assign ctl.ended = '0;
  assign ctl.queue_valid = '0;
  assign ctl.queue_tag = '0;
  assign busy = ctl.busy;

  tdm_state_buf u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .state_wr(state_wr),
    .state_rd(state_rd),
    .ctl(ctl)
  );

endmodule
