// State buffer checker

module tdm_state_buf_checker
  import tdm_pkg::*;
#(
  localparam int unsigned ENTRY_W = $clog2(STATE_ENTRIES),
  localparam int unsigned COUNT_W = $clog2(STATE_ENTRIES + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               wr_valid,
  input logic [SADDR_W-1:0] wr_addr,
  input logic [SWORD_W-1:0] wr_data,
  input logic               wr_commit,
  input logic               wr_redo,
  input logic               wr_drop,
  input logic               wr_ready,
  input logic               rd_avail,
  input logic               rd_en,
  input logic [SADDR_W-1:0] rd_addr,
  input logic               rd_rvalid,
  input logic               rd_perr,
  input logic               rd_repaired,
  input logic               rd_pop,
  input logic               rd_invalidate,
  input logic               abort,
  input logic [ENTRY_W-1:0] head,
  input logic [COUNT_W-1:0] count,
  input logic [STATE_ENTRIES-1:0] complete
);

  // Occupancy
  a_count_max : assert property (@(posedge clk) disable iff (!rst_n)
    count <= COUNT_W'(STATE_ENTRIES))
  else $error("state buffer holds %0d entries", $sampled(count));

  a_avail_rule : assert property (@(posedge clk) disable iff (!rst_n)
    rd_avail == ((count != '0) && complete[head]))
  else $error("avail disagrees with the head entry");

  a_reset_empty : assert property (@(posedge clk)
    !rst_n |=> count == '0 && !rd_rvalid)
  else $error("state buffer not empty after reset");

  a_abort_empty : assert property (@(posedge clk) disable iff (!rst_n)
    abort |=> count == '0 && !rd_avail)
  else $error("state buffer holds entries after an abort");

  // One port, the reader wins
  a_reader_wins : assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> !wr_ready)
  else $error("writer granted in a read cycle");

  a_full_refuses : assert property (@(posedge clk) disable iff (!rst_n)
    wr_ready && !wr_redo |-> count < COUNT_W'(STATE_ENTRIES))
  else $error("new entry written while all entries are taken");

  // Writer holds a refused word unless it drops the entry
  a_write_held : assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && !wr_ready |=> (wr_valid && $stable(wr_addr) && $stable(wr_data) && $stable(wr_redo))
      || wr_drop)
  else $error("writer changed a refused word");

  a_write_range : assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> wr_addr < SADDR_W'(STATE_WORDS))
  else $error("write past the entry layout at word %0d", $sampled(wr_addr));

  a_commit_drop : assert property (@(posedge clk) disable iff (!rst_n)
    !(wr_commit && wr_drop))
  else $error("commit and drop together");

  // Redo goes only to an invalidated head entry
  a_redo_target : assert property (@(posedge clk) disable iff (!rst_n)
    (wr_valid || wr_commit) && wr_ready && wr_redo |-> count != '0 && !complete[head])
  else $error("redo write while the head entry is complete or absent");

  // Reader rules
  a_read_avail : assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> rd_avail)
  else $error("read while no entry is available");

  a_read_range : assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> rd_addr < SADDR_W'(STATE_WORDS))
  else $error("read past the entry layout at word %0d", $sampled(rd_addr));

  a_pop_entry : assert property (@(posedge clk) disable iff (!rst_n)
    rd_pop |-> count != '0 && !rd_invalidate)
  else $error("pop without an entry, or with invalidate");

  a_invalidate_entry : assert property (@(posedge clk) disable iff (!rst_n)
    rd_invalidate |-> rd_avail)
  else $error("invalidate without a complete head entry");

  // Fixed read latency
  a_read_latency : assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> ##2 rd_rvalid)
  else $error("read data late");

  a_no_stray_data : assert property (@(posedge clk) disable iff (!rst_n)
    rd_rvalid |-> $past(rd_en, 2))
  else $error("read data without a read");

  a_perr_with_data : assert property (@(posedge clk) disable iff (!rst_n)
    rd_perr |-> rd_rvalid)
  else $error("parity error without read data");

  a_repaired_with_perr : assert property (@(posedge clk) disable iff (!rst_n)
    rd_repaired |-> rd_perr)
  else $error("repaired word without a parity error");

endmodule

bind tdm_state_buf tdm_state_buf_checker u_state_buf_checker (
  .clk(clk),
  .rst_n(rst_n),
  .wr_valid(state_wr.valid),
  .wr_addr(state_wr.addr),
  .wr_data(state_wr.data),
  .wr_commit(state_wr.commit),
  .wr_redo(state_wr.redo),
  .wr_drop(state_wr.drop),
  .wr_ready(state_wr.ready),
  .rd_avail(state_rd.avail),
  .rd_en(state_rd.rd_en),
  .rd_addr(state_rd.rd_addr),
  .rd_rvalid(state_rd.rvalid),
  .rd_perr(state_rd.perr),
  .rd_repaired(state_rd.repaired),
  .rd_pop(state_rd.pop),
  .rd_invalidate(state_rd.invalidate),
  .abort(ctl.abort),
  .head(head),
  .count(count),
  .complete(complete)
);
