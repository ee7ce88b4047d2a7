// tdm_lll invariants

module tdm_lll_checker
  import tdm_pkg::*;
(
  input logic                                        clk,
  input logic                                        rst_n,
  input logic                                        result_take,
  input logic [LAYER_W-1:0]                          job_layers,
  input logic [DELTA_W-1:0]                          job_delta,
  input logic                                        lll_en,
  input logic                                        erased,
  input logic                                        core_capped,
  input logic                                        core_overflow,
  input logic                                        core_residual,
  input tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0]  core_r_red,
  input tdm_cint_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0]  core_t,
  input tdm_cint_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0]  core_t_inv,
  input tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0]     core_qh_red,
  input tdm_cval_t [MAX_LAYERS-1:0]                  core_s_red,
  input tdm_rcp_t [MAX_LAYERS-1:0]                   core_rcp_red,
  input logic                                        writer_midload,
  input logic                                        midloaded,
  input logic                                        qr_valid,
  input logic                                        qr_ready,
  input logic                                        wr_valid,
  input logic                                        wr_ready,
  input logic [SADDR_W-1:0]                          wr_addr,
  input logic [SWORD_W-1:0]                          wr_data,
  input logic                                        wr_commit,
  input logic                                        wr_redo,
  input logic                                        wr_drop,
  input logic                                        flush,
  input logic                                        commit,
  input logic                                        keep,
  input logic                                        engine_keep,
  input logic                                        held_valid,
  input logic                                        held_redo,
  input logic                                        writer_busy,
  input logic                                        writer_waiting,
  input logic                                        writer_ended
);

  localparam logic signed [VAL_W-1:0] VAL_MAX = {1'b0, {(VAL_W - 1){1'b1}}};

  logic reduced;
  logic [LAYER_W-1:0] size;

  assign size = job_layers;
  assign reduced = lll_en && !erased;

  // T times T^-1 over the used layers
  function automatic logic inverse_ok(input tdm_cint_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] t,
                                      input tdm_cint_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] t_inv,
                                      input int layers);
    for (int row = 0; row < layers; row++) begin
      for (int col = 0; col < layers; col++) begin
        longint sum_re;
        longint sum_im;
        sum_re = 0;
        sum_im = 0;
        for (int mid = 0; mid < layers; mid++) begin
          sum_re += longint'(t[row][mid].re) * longint'(t_inv[mid][col].re)
                    - longint'(t[row][mid].im) * longint'(t_inv[mid][col].im);
          sum_im += longint'(t[row][mid].re) * longint'(t_inv[mid][col].im)
                    + longint'(t[row][mid].im) * longint'(t_inv[mid][col].re);
        end
        if (sum_re != ((row == col) ? 1 : 0) || sum_im != 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Upper triangular with a real positive diagonal
  function automatic logic triangular_ok(input tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r,
                                         input int layers);
    for (int row = 0; row < layers; row++) begin
      if (r[row][row].im != 0 || r[row][row].re <= 0) begin
        return 1'b0;
      end
      for (int col = 0; col < row; col++) begin
        if (r[row][col].re != 0 || r[row][col].im != 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Size reduction to one half, with one LSB for the rounding of the written values. A
  // diagonal at the output limit is skipped, because its written value is saturated.
  function automatic logic size_reduced_ok(input tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r,
                                           input int layers);
    for (int col = 1; col < layers; col++) begin
      for (int row = 0; row < col; row++) begin
        longint bound;
        longint part_re;
        longint part_im;
        bound = longint'(r[row][row].re) + 1;
        part_re = 2 * longint'(r[row][col].re);
        part_im = 2 * longint'(r[row][col].im);
        if (r[row][row].re != VAL_MAX
            && (part_re > bound || -part_re > bound || part_im > bound || -part_im > bound)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Lovasz condition at delta, with the same allowance
  function automatic logic lovasz_ok(input tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r,
                                     input int layers,
                                     input int delta);
    for (int p = 1; p < layers; p++) begin
      longint a_re;
      longint a_im;
      longint b;
      longint c;
      longint lhs;
      longint rhs;
      a_re = longint'(r[p-1][p].re);
      a_im = longint'(r[p-1][p].im);
      b = longint'(r[p-1][p-1].re);
      c = longint'(r[p][p].re);
      lhs = 65 * 100 * (a_re * a_re + a_im * a_im + c * c) + 64 * 100 * 8 * (b + c + 8);
      rhs = 64 * longint'(delta) * b * b;
      if (lhs < rhs) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_t_inverse : assert property (@(posedge clk) disable iff (!rst_n)
    result_take |-> inverse_ok(core_t, core_t_inv, int'(size)))
  else $error("T times T^-1 is not the identity");

  a_triangular : assert property (@(posedge clk) disable iff (!rst_n)
    result_take && !erased |-> triangular_ok(core_r_red, int'(size)))
  else $error("R_red is not upper triangular with a real positive diagonal");

  // A capped PRB still runs the final pass. A PRB in which one correction left a part above
  // one half is excluded, and the unit testbench reports such PRBs.
  a_size_reduced : assert property (@(posedge clk) disable iff (!rst_n)
    result_take && reduced && !core_overflow && !core_residual |-> size_reduced_ok(core_r_red, int'(size)))
  else $error("R_red is not size reduced to one half");

  a_lovasz : assert property (@(posedge clk) disable iff (!rst_n)
    result_take && reduced && !core_capped && !core_overflow
    |-> lovasz_ok(core_r_red, int'(size), int'(job_delta)))
  else $error("R_red fails the Lovasz condition");

  a_flag_only_when_reducing : assert property (@(posedge clk) disable iff (!rst_n)
    result_take && !reduced |-> !core_capped && !core_overflow)
  else $error("flagged a PRB that was not reduced");

  // Entry words are held until taken, except that a flush withdraws them, and so does the end
  // of the job of a redo entry
  a_wr_held : assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && !wr_ready && !flush && !(wr_redo && writer_ended)
    |=> wr_valid && $stable({wr_addr, wr_data, wr_commit, wr_redo, wr_drop}))
  else $error("entry word withdrawn or changed while stalled");

  a_redo_ended : assert property (@(posedge clk) disable iff (!rst_n)
    writer_busy && wr_redo && writer_ended && !wr_drop && !(wr_valid && wr_ready && wr_commit)
    |=> wr_drop && !wr_valid)
  else $error("redo entry of an ended job not dropped without a word");

  a_wr_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(wr_valid) && !$isunknown(wr_ready) && !$isunknown(wr_drop)
    && (!wr_valid || !$isunknown({wr_addr, wr_data, wr_commit, wr_redo})))
  else $error("entry write port is unknown");

  a_wr_reset : assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !(wr_valid && wr_ready))
  else $error("entry word taken during reset");

  // A flush leaves nothing held and the writer drops its entry in the next cycle, unless they are kept
  a_flush_empty : assert property (@(posedge clk) disable iff (!rst_n)
    flush && !engine_keep |=> !held_valid && !result_take)
  else $error("PRB still held after a flush");

  a_flush_drop : assert property (@(posedge clk) disable iff (!rst_n)
    flush && writer_busy && !keep && !wr_drop && !(wr_valid && wr_ready && wr_commit) |=> wr_drop)
  else $error("entry being written is not dropped after a flush");

  a_flush_keep : assert property (@(posedge clk) disable iff (!rst_n)
    flush && keep |=> writer_busy && !wr_drop)
  else $error("kept entry dropped after a flush");

  a_keep_new : assert property (@(posedge clk) disable iff (!rst_n)
    keep |-> writer_busy && !wr_redo && !(wr_valid && wr_ready && wr_commit))
  else $error("keep reported for a redo entry or a finished one");

  a_commit_report : assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> wr_valid && wr_ready && wr_commit && !wr_redo)
  else $error("commit reported without a committed new entry");

  a_qr_ready_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(qr_ready))
  else $error("qr_i ready is unknown");

  a_qr_valid_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(qr_valid))
  else $error("qr_i valid is unknown");

  // A redo entry waits for its reduced words only while its PRB is held, and takes them there
  a_wait_held : assert property (@(posedge clk) disable iff (!rst_n)
    writer_waiting |-> held_valid && held_redo && !wr_valid)
  else $error("redo entry waits without its PRB");

  // The middle pass of a redo entry copies the rotated words, which must not change after it
  a_rotated_final : assert property (@(posedge clk) disable iff (!rst_n)
    writer_midload || (midloaded && held_valid)
    |=> !held_valid || $stable({core_qh_red, core_s_red, core_rcp_red}))
  else $error("rotated words changed after the middle pass of a redo entry began");

  a_redo_split : assert property (@(posedge clk) disable iff (!rst_n)
    result_take && held_redo |-> writer_waiting)
  else $error("redo result taken before the words that the reduction leaves alone");

  // Commit only with the last word, which for a redo entry is the last word of its late pass
  a_commit_last : assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && wr_commit
    |-> wr_addr == (wr_redo ? SADDR_W'(SA_RCP_RED - 1) : SADDR_W'(STATE_WORDS - 1)) && !wr_drop)
  else $error("commit not on the last word");

  // Count the words of the entry being written, so that an entry commits with all of them
  logic [SADDR_W-1:0] entry_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_words <= '0;
    end else if (wr_drop && (!wr_valid || wr_ready)) begin
      entry_words <= '0;
    end else if (wr_valid && wr_ready) begin
      entry_words <= wr_commit ? '0 : entry_words + 1'b1;
    end
  end

  a_commit_whole : assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && wr_ready && wr_commit |-> entry_words == SADDR_W'(STATE_WORDS - 1))
  else $error("entry committed before all its words were written");

endmodule

bind tdm_lll tdm_lll_checker u_lll_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .result_take   (result_take),
  .job_layers    (held.info.job.layers),
  .job_delta     (held.info.job.delta),
  .lll_en        (held.info.job.lll_en),
  .erased        (held.info.flags.erased),
  .core_capped   (core_capped),
  .core_overflow (core_overflow),
  .core_residual (core_residual),
  .core_r_red    (core_r_red),
  .core_t        (core_t),
  .core_t_inv    (core_t_inv),
  .core_qh_red   (core_qh_red),
  .core_s_red    (core_s_red),
  .core_rcp_red  (core_rcp_red),
  .writer_midload (writer_midload),
  .midloaded     (midloaded),
  .qr_valid      (qr_i.valid),
  .qr_ready      (qr_i.ready),
  .wr_valid      (state_wr.valid),
  .wr_ready      (state_wr.ready),
  .wr_addr       (state_wr.addr),
  .wr_data       (state_wr.data),
  .wr_commit     (state_wr.commit),
  .wr_redo       (state_wr.redo),
  .wr_drop       (state_wr.drop),
  .flush         (pre.flush),
  .commit        (pre.commit),
  .keep          (writer_keep),
  .engine_keep   (engine_keep),
  .held_valid    (held_valid),
  .held_redo     (held.info.recompute),
  .writer_busy   (!writer_idle),
  .writer_waiting (writer_waiting),
  .writer_ended  (writer_ended)
);
