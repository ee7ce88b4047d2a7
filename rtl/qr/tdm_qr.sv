// Sorted QR decomposition

module tdm_qr
  import tdm_pkg::*;
(
  input  logic             clk,
  input  logic             rst_n,
  tdm_stream_if.dst        prb_i,
  tdm_stream_if.dst        recompute_i,
  tdm_chan_rd_if.requester chan_rd,
  tdm_stream_if.src        qr_o,
  tdm_pre_if.qr            pre,
  tdm_ctl_if.unit          ctl
);

  localparam int unsigned ROWS = NUM_ANT + MAX_LAYERS;
  localparam int unsigned COL_W = $clog2(MAX_LAYERS);
  localparam int unsigned NORM_W = 40;
  localparam int unsigned ROOT_IN_W = 48;
  localparam int unsigned ROOT_EXP_W = $clog2(ROOT_IN_W / 2 + 1);
  localparam int unsigned ROOT_NORM_W = 16;
  localparam int unsigned ACC_W = VAL_W + 4;
  localparam logic [NORM_W-1:0] NORM_FLOOR = 1 << 10;
  localparam int unsigned LIST_DEPTH = 4;
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DRAIN,
    ST_LOAD,
    ST_NORMS,
    ST_PIVOT,
    ST_ROOT,
    ST_UNIT,
    ST_SUM,
    ST_ROUND,
    ST_ISSUE,
    ST_SETTLE,
    ST_FINISH
  } state_e;

  typedef tdm_cval_t [ROWS-1:0] column_t;
  typedef tdm_cval_t [NUM_ANT-1:0] half_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  function automatic logic signed [VAL_W-1:0] clamp(input acc_t value);
    if (value > ACC_W'((1 << (VAL_W - 1)) - 1)) begin
      return VAL_W'((1 << (VAL_W - 1)) - 1);
    end else if (value < -ACC_W'(1 << (VAL_W - 1))) begin
      return VAL_W'(-(1 << (VAL_W - 1)));
    end
    return VAL_W'(value);
  endfunction

  // Stream views
  tdm_prb_info_t prb_data;
  tdm_prb_info_t recompute_data;
  tdm_qr_state_t out_data;

  assign prb_data = tdm_prb_info_t'(prb_i.data);
  assign recompute_data = tdm_prb_info_t'(recompute_i.data);

  // Control state
  state_e state;
  tdm_prb_info_t info;
  logic redo;
  logic parity_seen;
  logic rank_def;
  logic loaded;
  logic projecting;
  logic [COL_W-1:0] step;
  logic [COL_W-1:0] norm_index;
  logic [MAX_LAYERS-1:0] picked;
  logic [MAX_LAYERS-1:0] issue_mask;
  logic [MAX_LAYERS-1:0] layer_mask;
  logic [MAX_LAYERS-1:0][PERM_W-1:0] perm;
  logic [1:0] root_pending;
  logic out_valid;

  // Working matrix, antenna rows and noise rows of every column
  half_t antenna_rows[MAX_LAYERS];
  half_t noise_rows[MAX_LAYERS];

  // Pivot and unit column
  logic best_valid;
  logic [COL_W-1:0] best_col;
  logic [NORM_W-1:0] best_norm;
  logic [NORM_W-1:0] best_value;
  logic best_low;
  column_t unit;
  logic unit_ready;
  logic [VAL_W-1:0] diag_value;
  tdm_rcp_t rcp_value;

  // Results by step
  logic [MAX_LAYERS-1:0][VAL_W-1:0] diag;
  tdm_rcp_t [MAX_LAYERS-1:0] rcp;
  tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0] qh_work;
  tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r_work;
  tdm_cval_t [MAX_LAYERS-1:0] s_work;
  acc_t acc_re;
  acc_t acc_im;
  logic term_valid;
  acc_t term_re;
  acc_t term_im;

  // Replay list
  tdm_prb_info_t list_info;
  logic list_dead;
  logic list_pending;
  logic list_full;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic list_match;
  logic list_keep;
  logic [LIST_COUNT_W-1:0] list_count;
  logic [LIST_COUNT_W-1:0] list_issued;
  /* verilator lint_on UNUSEDSIGNAL */
  logic list_push;

  // Submodule links
  logic take;
  logic take_recompute;
  logic take_replay;
  logic take_new;
  tdm_prb_info_t taken;
  logic [SEQ_W-1:0] offered_seq;
  logic taken_dead;
  logic abandon;
  logic finish_fire;
  logic erased;
  logic clear;
  logic load_start;
  logic load_word_valid;
  logic [$clog2(NUM_ANT)-1:0] load_antenna;
  logic [$clog2(MAX_LAYERS/2)-1:0] load_pair;
  tdm_cval_t [1:0] load_data;
  logic load_nvar_valid;
  logic [NVAR_W-1:0] nvar;
  logic load_parity;
  logic load_done;
  logic load_idle;
  logic root_in_valid;
  logic [ROOT_IN_W-1:0] root_in_value;
  logic root_in_tag;
  logic root_out_valid;
  logic [RCP_MANT_W-1:0] root_out_mant;
  logic [ROOT_EXP_W-1:0] root_out_exp;
  logic [ROOT_NORM_W-1:0] root_out_norm;
  logic root_out_tag;
  logic noise_start;
  logic noise_row_valid;
  logic [COL_W-1:0] noise_row_index;
  logic signed [VAL_W-1:0] noise_row_value;
  logic [MAX_LAYERS-1:0][REG_W-1:0] noise_reg;
  tdm_gain_t noise_gain;
  logic noise_done;
  logic issue_valid;
  logic [COL_W-1:0] issue_col;
  logic inject_valid;
  logic [COL_W-1:0] update_col;
  logic r_valid;
  logic [COL_W-1:0] r_col;
  tdm_cval_t r_value;
  logic write_valid;
  logic [COL_W-1:0] write_col;
  column_t write_data;
  logic norm_valid;
  logic [COL_W-1:0] norm_col;
  logic [NORM_W-1:0] norm_value;
  logic column_busy;

  // Pick the next PRB, a recompute first, then the PRBs to redo, then new ones. Only a recompute
  // is taken while tdm_lll may still hand back the PRB that it kept reducing through a flush.
  assign take_recompute = recompute_i.valid && recompute_i.ready;
  assign take_replay = rst_n && (state == ST_IDLE) && !recompute_i.valid && list_pending
                       && !pre.hold;
  assign take_new = prb_i.valid && prb_i.ready;
  assign take = take_recompute || take_replay || take_new;
  assign recompute_i.ready = rst_n && (state == ST_IDLE);
  assign prb_i.ready = rst_n && (state == ST_IDLE) && !recompute_i.valid && !list_pending && !list_full
                       && !pre.hold;

  always_comb begin
    if (take_recompute) begin
      taken = recompute_data;
    end else if (take_replay) begin
      taken = list_info;
    end else begin
      taken = prb_data;
    end
  end

  // A replayed PRB has the end of its job looked up by the list, which keeps the job table off the
  // path from the list head
  assign offered_seq = take_recompute ? recompute_data.job.seq : prb_data.job.seq;
  assign taken_dead = take_replay ? list_dead : ctl.ended[offered_seq];

  // A recompute drops every result that has no state slot yet, here and in tdm_lll, apart from
  // an entry that tdm_lll has started to write
  assign pre.flush = take_recompute;
  assign list_push = take_new && !ctl.ended[prb_data.job.seq];

  tdm_qr_list #(
    .LIST_DEPTH(LIST_DEPTH)
  ) u_list (
    .clk(clk),
    .rst_n(rst_n),
    .push(list_push),
    .push_info(prb_data),
    .replay(take_replay),
    .flush(pre.flush),
    .commit(pre.commit),
    .keep(pre.keep),
    .keep_seq(pre.keep_seq),
    .keep_prb(pre.keep_prb),
    .requeue(pre.requeue),
    .commit_seq(pre.commit_seq),
    .commit_prb(pre.commit_prb),
    .ended(ctl.ended),
    .next_info(list_info),
    .next_dead(list_dead),
    .pending(list_pending),
    .full(list_full),
    .match(list_match),
    .keep_match(list_keep),
    .count(list_count),
    .issued(list_issued)
  );

  // Give up on ended jobs, and step aside for a recompute
  assign abandon = (state != ST_IDLE) && (state != ST_DRAIN)
                   && (ctl.ended[info.job.seq] || (recompute_i.valid && !redo));
  assign erased = info.flags.erased || parity_seen;
  assign finish_fire = (state == ST_FINISH) && !abandon && (!out_valid || qr_o.ready);
  assign clear = abandon || take;
  assign load_start = take && !taken_dead && !taken.flags.erased;

  for (genvar col = 0; col < MAX_LAYERS; col++) begin : g_layer_mask
    assign layer_mask[col] = (LAYER_W'(col) < info.job.layers);
  end

  // Sequence one PRB
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      redo <= 1'b0;
      parity_seen <= 1'b0;
      rank_def <= 1'b0;
      loaded <= 1'b0;
      projecting <= 1'b0;
      step <= '0;
      norm_index <= '0;
      picked <= '0;
      issue_mask <= '0;
    end else begin
      if (take) begin
        redo <= take_recompute;
        parity_seen <= 1'b0;
        rank_def <= 1'b0;
        loaded <= 1'b0;
        projecting <= 1'b0;
        step <= '0;
        norm_index <= '0;
        picked <= '0;
        if (taken_dead) begin
          state <= ST_IDLE;
        end else if (taken.flags.erased) begin
          state <= ST_FINISH;
        end else begin
          state <= ST_LOAD;
        end
      end else if (abandon) begin
        state <= ST_DRAIN;
      end else begin
        if (load_parity) begin
          parity_seen <= 1'b1;
        end
        if (load_done) begin
          loaded <= 1'b1;
        end

        case (state)
          ST_DRAIN: begin
            if (load_idle && !column_busy && root_pending == '0) begin
              state <= ST_IDLE;
            end
          end
          ST_LOAD: begin
            if (loaded && noise_done) begin
              state <= (parity_seen || load_parity) ? ST_FINISH : ST_NORMS;
            end
          end
          ST_NORMS: begin
            norm_index <= norm_index + 1'b1;
            if (LAYER_W'(norm_index) == info.job.layers - 1'b1) begin
              state <= ST_SETTLE;
            end
          end
          ST_PIVOT: begin
            perm[step] <= best_col;
            picked[best_col] <= 1'b1;
            if (best_low) begin
              rank_def <= 1'b1;
            end
            state <= ST_ROOT;
          end
          ST_ROOT: begin
            if (root_out_valid && root_out_tag) begin
              state <= ST_UNIT;
            end
          end
          ST_UNIT: begin
            state <= ST_SUM;
          end
          ST_SUM: begin
            state <= ST_ROUND;
          end
          ST_ROUND: begin
            issue_mask <= layer_mask & ~picked;
            projecting <= 1'b1;
            state <= ((layer_mask & ~picked) != '0) ? ST_ISSUE : ST_SETTLE;
          end
          ST_ISSUE: begin
            issue_mask[issue_col] <= 1'b0;
            if ((issue_mask & ~(MAX_LAYERS'(1) << issue_col)) == '0) begin
              state <= ST_SETTLE;
            end
          end
          ST_SETTLE: begin
            if (!column_busy && !term_valid) begin
              if (!projecting) begin
                state <= ST_PIVOT;
              end else if (LAYER_W'(step) == info.job.layers - 1'b1) begin
                state <= ST_FINISH;
              end else begin
                step <= step + 1'b1;
                state <= ST_PIVOT;
              end
            end
          end
          ST_FINISH: begin
            if (finish_fire) begin
              state <= ST_IDLE;
            end
          end
          default: begin
            state <= ST_IDLE;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      info <= taken;
    end
  end

  // Channel words into the antenna rows
  tdm_qr_load u_load (
    .clk(clk),
    .rst_n(rst_n),
    .start(load_start),
    .clear(abandon),
    .entry(taken.chan_entry),
    .layers(taken.job.layers),
    .mods(taken.job.mods),
    .chan_rd(chan_rd),
    .word_valid(load_word_valid),
    .word_antenna(load_antenna),
    .word_pair(load_pair),
    .word_data(load_data),
    .nvar_valid(load_nvar_valid),
    .nvar(nvar),
    .parity_error(load_parity),
    .done(load_done),
    .idle(load_idle)
  );

  // One root pipeline serves sigma and every pivot
  assign root_in_valid = load_nvar_valid || (state == ST_PIVOT && !abandon);
  assign root_in_tag = (state == ST_PIVOT);

  always_comb begin
    if (state == ST_PIVOT) begin
      root_in_value = ROOT_IN_W'(best_value);
    end else if (nvar == '0) begin
      root_in_value = ROOT_IN_W'(1);
    end else begin
      root_in_value = ROOT_IN_W'(nvar);
    end
  end

  tdm_rsqrt #(
    .IN_W(ROOT_IN_W),
    .TAG_W(1)
  ) u_root (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(root_in_valid),
    .in_value(root_in_value),
    .in_tag(root_in_tag),
    .out_valid(root_out_valid),
    .out_mant(root_out_mant),
    .out_exp(root_out_exp),
    .out_norm(root_out_norm),
    .out_tag(root_out_tag)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_pending <= '0;
    end else begin
      root_pending <= root_pending + 2'(root_in_valid) - 2'(root_out_valid);
    end
  end

  // Noise rows, regularization and gain
  assign noise_start = root_out_valid && !root_out_tag && (state == ST_LOAD);

  tdm_qr_noise #(
    .EXP_W(ROOT_EXP_W)
  ) u_noise (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .start(noise_start),
    .mant(root_out_mant),
    .exp(root_out_exp),
    .nvar(nvar),
    .layers(info.job.layers),
    .mods(info.job.mods),
    .llr_scale(info.job.llr_scale),
    .row_valid(noise_row_valid),
    .row_index(noise_row_index),
    .row_value(noise_row_value),
    .reg_c(noise_reg),
    .gain(noise_gain),
    .done(noise_done)
  );

  // Working matrix writes
  always_ff @(posedge clk) begin
    for (int col = 0; col < MAX_LAYERS; col++) begin
      if (take) begin
        noise_rows[col] <= '0;
      end else if (write_valid && write_col == COL_W'(col)) begin
        antenna_rows[col] <= write_data[NUM_ANT-1:0];
        noise_rows[col] <= write_data[ROWS-1:NUM_ANT];
      end else begin
        if (load_word_valid && load_pair == ($bits(load_pair))'(col / 2)) begin
          antenna_rows[col][load_antenna] <= load_data[col%2];
        end
        if (noise_row_valid && noise_row_index == COL_W'(col)) begin
          noise_rows[col][col].re <= noise_row_value;
        end
      end
    end
  end

  // Smallest norm, the lowest column on a tie
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_valid <= 1'b0;
    end else if ((state == ST_LOAD) || (state == ST_ROUND)) begin
      best_valid <= 1'b0;
    end else if (norm_valid && (!best_valid || norm_value < best_norm)) begin
      best_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid && (!best_valid || norm_value < best_norm)) begin
      best_col <= norm_col;
      best_norm <= norm_value;
      best_low <= (norm_value < NORM_FLOOR);
      best_value <= (norm_value < NORM_FLOOR) ? NORM_FLOOR : norm_value;
    end
  end

  // Pivot column, its root, the unit column and the diagonal
  tdm_qr_scale #(
    .EXP_W(ROOT_EXP_W)
  ) u_scale (
    .clk(clk),
    .pivot_load(state == ST_PIVOT),
    .pivot_data({noise_rows[best_col], antenna_rows[best_col]}),
    .root_load(state == ST_ROOT && root_out_valid && root_out_tag),
    .root_mant(root_out_mant),
    .root_exp(root_out_exp),
    .root_norm(root_out_norm),
    .round(state == ST_ROUND),
    .unit(unit),
    .diag(diag_value),
    .rcp(rcp_value)
  );

  // Keep the results of each step, the conjugate unit column as a row of Q^H
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_ready <= 1'b0;
    end else begin
      unit_ready <= (state == ST_ROUND);
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_ROUND) begin
      diag[step] <= diag_value;
      rcp[step] <= rcp_value;
    end
    if (unit_ready) begin
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        qh_work[step][ant].re <= unit[ant].re;
        qh_work[step][ant].im <= -unit[ant].im;
      end
    end
  end

  // Column pipeline
  assign issue_valid = (state == ST_ISSUE) && !abandon;
  assign inject_valid = (state == ST_NORMS) && !abandon;

  always_comb begin
    issue_col = '0;
    for (int col = MAX_LAYERS - 1; col >= 0; col--) begin
      if (issue_mask[col]) begin
        issue_col = COL_W'(col);
      end
    end
  end

  tdm_qr_column u_column (
    .clk(clk),
    .rst_n(rst_n),
    .clear(abandon),
    .unit(unit),
    .issue_valid(issue_valid),
    .issue_col(issue_col),
    .issue_data({noise_rows[issue_col], antenna_rows[issue_col]}),
    .inject_valid(inject_valid),
    .inject_col(norm_index),
    .inject_data({noise_rows[norm_index], antenna_rows[norm_index]}),
    .update_col(update_col),
    .update_data({noise_rows[update_col], antenna_rows[update_col]}),
    .r_valid(r_valid),
    .r_col(r_col),
    .r_value(r_value),
    .write_valid(write_valid),
    .write_col(write_col),
    .write_data(write_data),
    .norm_valid(norm_valid),
    .norm_col(norm_col),
    .norm_value(norm_value),
    .busy(column_busy)
  );

  // Keep each projection and sum the row of R for the shift vector
  always_ff @(posedge clk) begin
    if (r_valid) begin
      r_work[step][r_col] <= r_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abandon) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    term_re <= acc_t'(r_value.re) - acc_t'(r_value.im);
    term_im <= acc_t'(r_value.re) + acc_t'(r_value.im);
    if (state == ST_ROUND) begin
      acc_re <= acc_t'({1'b0, diag_value});
      acc_im <= acc_t'({1'b0, diag_value});
    end else if (term_valid) begin
      acc_re <= acc_re + term_re;
      acc_im <= acc_im + term_im;
    end
    if (state == ST_SETTLE && projecting && !column_busy && !term_valid) begin
      s_work[step].re <= clamp(acc_re);
      s_work[step].im <= clamp(acc_im);
    end
  end

  // Assemble the result in sorted order
  tdm_qr_state_t result;

  always_comb begin
    result = '0;
    result.info = info;
    result.info.recompute = info.recompute || redo;
    result.info.flags.recomputed = info.flags.recomputed || redo;
    result.info.flags.erased = erased;
    result.info.flags.rank_def = rank_def && !erased;
    if (!erased) begin
      result.gain = noise_gain;
      for (int row = 0; row < MAX_LAYERS; row++) begin
        if (layer_mask[row]) begin
          result.perm[row] = perm[row];
          result.rcp[row] = rcp[row];
          result.qh[row] = qh_work[row];
          result.s[row] = s_work[row];
          result.reg_c[row] = noise_reg[perm[row]];
          result.r[row][row].re = diag[row];
          for (int col = 0; col < MAX_LAYERS; col++) begin
            if (col > row && layer_mask[col]) begin
              result.r[row][col] = r_work[row][perm[col]];
            end
          end
        end
      end
    end
  end

  // Result register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (finish_fire) begin
      out_valid <= 1'b1;
    end else if (qr_o.ready || pre.flush) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (finish_fire) begin
      out_data <= result;
    end
  end

  assign qr_o.valid = out_valid;
  assign qr_o.data = out_data;

  // Events and counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.event_hit <= '0;
      ctl.prb_done <= 1'b0;
    end else begin
      ctl.event_hit <= '0;
      ctl.event_hit[EV_PARITY_CH] <= load_parity && !parity_seen && (state == ST_LOAD);
      ctl.event_hit[EV_RANK_DEF] <= finish_fire && rank_def && !erased;
      ctl.prb_done <= finish_fire;
    end
  end

  always_ff @(posedge clk) begin
    ctl.event_info <= {info.job.tag, info.prb};
  end

  // A finished result that waits for tdm_lll does not count, because tdm_lll is busy then
  assign ctl.busy = ((state != ST_IDLE) && !((state == ST_FINISH) && !finish_fire && !abandon))
                  || list_pending;

endmodule
