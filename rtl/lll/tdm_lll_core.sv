// LLL reduction engine

module tdm_lll_core
  import tdm_pkg::*;
(
  input  logic                                           clk,
  input  logic                                           rst_n,

  input  logic                                           start,
  input  logic                                           abandon,
  input  logic                                           release_result,
  input  logic                                           enable,
  input  logic [LAYER_W-1:0]                             layers,
  input  logic [DELTA_W-1:0]                             delta,
  input  logic [CAP_W-1:0]                               cap,
  input  tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0]     r_in,
  input  tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0]        qh_in,
  input  tdm_cval_t [MAX_LAYERS-1:0]                     s_in,
  input  tdm_rcp_t [MAX_LAYERS-1:0]                      rcp_in,

  output logic                                           idle,
  output logic                                           done,
  output logic                                           final_pass,
  output logic                                           capped,
  output logic                                           overflow,
  output logic                                           residual,
  output logic [CAP_W-1:0]                               swaps,
  output logic [15:0]                                    cycles,
  output tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0]     r_red,
  output tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0]        qh_red,
  output tdm_cval_t [MAX_LAYERS-1:0]                     s_red,
  output tdm_rcp_t [MAX_LAYERS-1:0]                      rcp_red,
  output tdm_cint_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0]     t_out,
  output tdm_cint_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0]     t_inv_out
);

  // Working formats
  localparam int unsigned WORK_W = 24;
  localparam int unsigned EXTRA_FRAC = 4;
  localparam int unsigned N2_W = 2 * WORK_W;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned IDX_W = 3;
  localparam int unsigned RSQRT_TAG_W = 2;
  localparam longint OUT_MAX = (longint'(1) <<< (VAL_W - 1)) - 1;

  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [TENT_W-1:0] tent_t;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_SR_SEL,
    ST_SR_MUL,
    ST_SR_MU,
    ST_SR_PROD,
    ST_SR_SUM,
    ST_SR_UPD,
    ST_TEST_SEL,
    ST_TEST_SQ,
    ST_TEST_SUM,
    ST_TEST_SCALE,
    ST_TEST_CMP,
    ST_SWAP_XCHG,
    ST_SWAP_WAIT,
    ST_COEF_MUL,
    ST_COEF_RND,
    ST_ROT_R,
    ST_ROT_Q,
    ST_ROT_S,
    ST_ROT_END,
    ST_DONE
  } state_e;

  state_e state;
  logic final_phase;
  logic corrected;

  // Working matrices
  work_t w_re [MAX_LAYERS][MAX_LAYERS];
  work_t w_im [MAX_LAYERS][MAX_LAYERS];
  work_t q_re [MAX_LAYERS][NUM_ANT];
  work_t q_im [MAX_LAYERS][NUM_ANT];
  work_t sv_re [MAX_LAYERS];
  work_t sv_im [MAX_LAYERS];
  tent_t t_re [MAX_LAYERS][MAX_LAYERS];
  tent_t t_im [MAX_LAYERS][MAX_LAYERS];
  tent_t ti_re [MAX_LAYERS][MAX_LAYERS];
  tent_t ti_im [MAX_LAYERS][MAX_LAYERS];
  tdm_rcp_t rc [MAX_LAYERS];

  // Job settings
  logic [LAYER_W-1:0] size;
  logic [DELTA_W-1:0] delta_q;
  logic [CAP_W-1:0] cap_q;
  logic [CAP_W-1:0] swap_count;

  // Loop indices
  logic [IDX_W-1:0] p_idx;
  logic [IDX_W-1:0] p_prev;
  logic [IDX_W-1:0] row_idx;
  logic [IDX_W-1:0] col_idx;

  // Size reduction
  work_t sr_col_w_re [MAX_LAYERS];
  work_t sr_col_w_im [MAX_LAYERS];
  tent_t sr_col_t_re [MAX_LAYERS];
  tent_t sr_col_t_im [MAX_LAYERS];
  tent_t sr_row_ti_re [MAX_LAYERS];
  tent_t sr_row_ti_im [MAX_LAYERS];
  work_t sr_tgt_w_re [MAX_LAYERS];
  work_t sr_tgt_w_im [MAX_LAYERS];
  tent_t sr_tgt_t_re [MAX_LAYERS];
  tent_t sr_tgt_t_im [MAX_LAYERS];
  tent_t sr_tgt_ti_re [MAX_LAYERS];
  tent_t sr_tgt_ti_im [MAX_LAYERS];
  work_t sr_new_w_re [MAX_LAYERS];
  work_t sr_new_w_im [MAX_LAYERS];
  tent_t sr_new_t_re [MAX_LAYERS];
  tent_t sr_new_t_im [MAX_LAYERS];
  tent_t sr_new_ti_re [MAX_LAYERS];
  tent_t sr_new_ti_im [MAX_LAYERS];
  logic sr_mu_zero;
  logic sr_applied;
  logic sr_overflow;
  logic sr_needs_correction;
  logic sr_correct;
  logic sr_discard;

  // Lovasz test
  logic test_passes;
  logic [N2_W-1:0] n2;
  work_t a_re;
  work_t a_im;
  work_t c_val;
  tdm_rcp_t rcp_b;
  tdm_rcp_t rcp_c;

  // Reciprocal square root of n2, kept until the swap takes it
  logic [RSQRT_TAG_W-1:0] issue_tag;
  logic rsqrt_valid;
  logic [RCP_MANT_W-1:0] rsqrt_mant;
  logic [EXP_W-1:0] rsqrt_exp;
  logic [RCP_MANT_W-1:0] rsqrt_norm;
  logic [RSQRT_TAG_W-1:0] rsqrt_tag;
  logic root_match;
  logic root_ready;
  logic root_now;
  logic [RCP_MANT_W-1:0] root_kept_mant;
  logic [EXP_W-1:0] root_kept_exp;
  logic [RCP_MANT_W-1:0] root_kept_norm;
  logic [RCP_MANT_W-1:0] root_mant;
  logic [EXP_W-1:0] root_exp;
  logic [RCP_MANT_W-1:0] root_norm;

  // Rotation
  work_t rot_sel_x_re [MAX_LAYERS];
  work_t rot_sel_x_im [MAX_LAYERS];
  work_t rot_sel_y_re [MAX_LAYERS];
  work_t rot_sel_y_im [MAX_LAYERS];
  work_t n_val;
  tdm_rcp_t rcp_top;
  tdm_rcp_t rcp_bottom;
  work_t rot_top_re [MAX_LAYERS];
  work_t rot_top_im [MAX_LAYERS];
  work_t rot_bot_re [MAX_LAYERS];
  work_t rot_bot_im [MAX_LAYERS];

  // Round a working value to its output format
  function automatic logic signed [VAL_W-1:0] to_output(input work_t value);
    logic signed [WORK_W:0] rounded;
    rounded = ((WORK_W + 1)'(value) + (WORK_W + 1)'(1 << (EXTRA_FRAC - 1))) >>> EXTRA_FRAC;
    if (rounded > (WORK_W + 1)'(OUT_MAX)) begin
      return VAL_W'(OUT_MAX);
    end else if (rounded < -(WORK_W + 1)'(OUT_MAX) - (WORK_W + 1)'(1)) begin
      return VAL_W'(-OUT_MAX - 1);
    end
    return rounded[VAL_W-1:0];
  endfunction

  assign p_prev = p_idx - IDX_W'(1);

  // Select the operands of the size-reduction step
  always_comb begin
    for (int lane = 0; lane < MAX_LAYERS; lane++) begin
      sr_col_w_re[lane] = w_re[lane][row_idx];
      sr_col_w_im[lane] = w_im[lane][row_idx];
      sr_col_t_re[lane] = t_re[lane][row_idx];
      sr_col_t_im[lane] = t_im[lane][row_idx];
      sr_row_ti_re[lane] = ti_re[col_idx][lane];
      sr_row_ti_im[lane] = ti_im[col_idx][lane];
      sr_tgt_w_re[lane] = w_re[lane][col_idx];
      sr_tgt_w_im[lane] = w_im[lane][col_idx];
      sr_tgt_t_re[lane] = t_re[lane][col_idx];
      sr_tgt_t_im[lane] = t_im[lane][col_idx];
      sr_tgt_ti_re[lane] = ti_re[row_idx][lane];
      sr_tgt_ti_im[lane] = ti_im[row_idx][lane];
    end
  end

  // A step that overflows T is discarded, and so is everything after it
  assign sr_discard = sr_overflow && sr_applied;

  // Correct a pair of the final pass once, after its own step
  assign sr_correct = state == ST_SR_UPD && final_phase && !corrected && !sr_discard && sr_needs_correction;

  tdm_lll_sr #(
    .WORK_W (WORK_W)
  ) u_sr (
    .clk              (clk),
    .load_operand     (state == ST_SR_SEL),
    .multiply         (state == ST_SR_MUL),
    .round            (state == ST_SR_MU),
    .product          (state == ST_SR_PROD),
    .sum              (state == ST_SR_SUM),
    .correct          (sr_correct),
    .row              (row_idx),
    .sel_x_re         (w_re[row_idx][col_idx]),
    .sel_x_im         (w_im[row_idx][col_idx]),
    .sel_diag         (w_re[row_idx][row_idx]),
    .sel_rcp          (rc[row_idx]),
    .sel_col_w_re     (sr_col_w_re),
    .sel_col_w_im     (sr_col_w_im),
    .sel_col_t_re     (sr_col_t_re),
    .sel_col_t_im     (sr_col_t_im),
    .sel_row_ti_re    (sr_row_ti_re),
    .sel_row_ti_im    (sr_row_ti_im),
    .sel_tgt_w_re     (sr_tgt_w_re),
    .sel_tgt_w_im     (sr_tgt_w_im),
    .sel_tgt_t_re     (sr_tgt_t_re),
    .sel_tgt_t_im     (sr_tgt_t_im),
    .sel_tgt_ti_re    (sr_tgt_ti_re),
    .sel_tgt_ti_im    (sr_tgt_ti_im),
    .mu_zero          (sr_mu_zero),
    .mu_applied       (sr_applied),
    .overflow         (sr_overflow),
    .needs_correction (sr_needs_correction),
    .new_w_re         (sr_new_w_re),
    .new_w_im         (sr_new_w_im),
    .new_t_re         (sr_new_t_re),
    .new_t_im         (sr_new_t_im),
    .new_ti_re        (sr_new_ti_re),
    .new_ti_im        (sr_new_ti_im)
  );

  tdm_lll_lovasz #(
    .WORK_W (WORK_W)
  ) u_lovasz (
    .clk          (clk),
    .load_operand (state == ST_TEST_SEL),
    .square       (state == ST_TEST_SQ),
    .sum          (state == ST_TEST_SUM),
    .scale        (state == ST_TEST_SCALE),
    .delta        (delta_q),
    .sel_a_re     (w_re[p_prev][p_idx]),
    .sel_a_im     (w_im[p_prev][p_idx]),
    .sel_b        (w_re[p_prev][p_prev]),
    .sel_c        (w_re[p_idx][p_idx]),
    .sel_rcp_b    (rc[p_prev]),
    .sel_rcp_c    (rc[p_idx]),
    .passes       (test_passes),
    .n2           (n2),
    .a_re         (a_re),
    .a_im         (a_im),
    .c_val        (c_val),
    .rcp_b        (rcp_b),
    .rcp_c        (rcp_c)
  );

  // Shared reciprocal square root. It starts on every Lovasz test, before the outcome is
  // known, to shorten a swap. The tag tells the current result from an older one, so any
  // latency of the primitive works.
  tdm_rsqrt #(
    .IN_W  (N2_W),
    .TAG_W (RSQRT_TAG_W)
  ) u_rsqrt (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (state == ST_TEST_SCALE),
    .in_value  (n2),
    .in_tag    (issue_tag),
    .out_valid (rsqrt_valid),
    .out_mant  (rsqrt_mant),
    .out_exp   (rsqrt_exp),
    .out_norm  (rsqrt_norm),
    .out_tag   (rsqrt_tag)
  );

  // Count every issue, also one in the cycle of an abandon, so that a result left over from
  // an abandoned PRB never carries the tag of the next test
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_tag <= '0;
    end else if (state == ST_TEST_SCALE) begin
      issue_tag <= issue_tag + RSQRT_TAG_W'(1);
    end
  end

  // Keep the root of the current test until the swap takes it
  assign root_match = rsqrt_valid && rsqrt_tag == issue_tag - RSQRT_TAG_W'(1) && state != ST_TEST_SCALE;
  assign root_now = root_ready || root_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_ready <= 1'b0;
    end else if (state == ST_TEST_SCALE) begin
      root_ready <= 1'b0;
    end else if (root_match) begin
      root_ready <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (root_match) begin
      root_kept_mant <= rsqrt_mant;
      root_kept_exp <= rsqrt_exp;
      root_kept_norm <= rsqrt_norm;
    end
  end

  assign root_mant = root_ready ? root_kept_mant : rsqrt_mant;
  assign root_exp = root_ready ? root_kept_exp : rsqrt_exp;
  assign root_norm = root_ready ? root_kept_norm : rsqrt_norm;

  // Select the rows of the next rotation pass
  always_comb begin
    for (int lane = 0; lane < MAX_LAYERS; lane++) begin
      case (state)
        ST_ROT_R: begin
          rot_sel_x_re[lane] = q_re[p_prev][lane];
          rot_sel_x_im[lane] = q_im[p_prev][lane];
          rot_sel_y_re[lane] = q_re[p_idx][lane];
          rot_sel_y_im[lane] = q_im[p_idx][lane];
        end
        ST_ROT_Q: begin
          rot_sel_x_re[lane] = (lane == 0) ? sv_re[p_prev] : '0;
          rot_sel_x_im[lane] = (lane == 0) ? sv_im[p_prev] : '0;
          rot_sel_y_re[lane] = (lane == 0) ? sv_re[p_idx] : '0;
          rot_sel_y_im[lane] = (lane == 0) ? sv_im[p_idx] : '0;
        end
        default: begin
          rot_sel_x_re[lane] = w_re[p_prev][lane];
          rot_sel_x_im[lane] = w_im[p_prev][lane];
          rot_sel_y_re[lane] = w_re[p_idx][lane];
          rot_sel_y_im[lane] = w_im[p_idx][lane];
        end
      endcase
    end
  end

  tdm_lll_rot #(
    .WORK_W (WORK_W),
    .EXP_W  (EXP_W)
  ) u_rot (
    .clk            (clk),
    .exchange       (state == ST_SWAP_XCHG),
    .take_root      (state == ST_SWAP_WAIT && root_now),
    .coef_multiply  (state == ST_COEF_MUL),
    .coef_round     (state == ST_COEF_RND),
    .load_rows      (state == ST_COEF_RND || state == ST_ROT_R || state == ST_ROT_Q),
    .rotate         (state == ST_ROT_R || state == ST_ROT_Q || state == ST_ROT_S),
    .recip_multiply (state == ST_ROT_R),
    .lead_find      (state == ST_ROT_Q),
    .a_re           (a_re),
    .a_im           (a_im),
    .c_val          (c_val),
    .rcp_b          (rcp_b),
    .rcp_c          (rcp_c),
    .root_mant      (root_mant),
    .root_exp       (root_exp),
    .root_norm      (root_norm),
    .sel_x_re       (rot_sel_x_re),
    .sel_x_im       (rot_sel_x_im),
    .sel_y_re       (rot_sel_y_re),
    .sel_y_im       (rot_sel_y_im),
    .n_val          (n_val),
    .rcp_top        (rcp_top),
    .rcp_bottom     (rcp_bottom),
    .top_re         (rot_top_re),
    .top_im         (rot_top_im),
    .bottom_re      (rot_bot_re),
    .bottom_im      (rot_bot_im)
  );

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      final_phase <= 1'b0;
      corrected <= 1'b0;
      capped <= 1'b0;
      overflow <= 1'b0;
      residual <= 1'b0;
      swap_count <= '0;
      cycles <= '0;
    end else if (abandon) begin
      state <= ST_IDLE;
    end else begin
      if (state != ST_IDLE && state != ST_DONE && cycles != '1) begin
        cycles <= cycles + 16'd1;
      end

      case (state)
        ST_IDLE: begin
          if (start) begin
            final_phase <= 1'b0;
            corrected <= 1'b0;
            capped <= 1'b0;
            overflow <= 1'b0;
            residual <= 1'b0;
            swap_count <= '0;
            cycles <= 16'd1;
            if (enable && layers > LAYER_W'(1)) begin
              state <= ST_SR_SEL;
            end else begin
              state <= ST_DONE;
            end
          end
        end

        ST_SR_SEL: state <= ST_SR_MUL;

        ST_SR_MUL: state <= ST_SR_MU;

        ST_SR_MU: begin
          if (sr_mu_zero) begin
            state <= final_phase ? ST_SR_UPD : ST_TEST_SEL;
          end else begin
            state <= ST_SR_PROD;
          end
        end

        ST_SR_PROD: state <= ST_SR_SUM;

        ST_SR_SUM: state <= ST_SR_UPD;

        ST_SR_UPD: begin
          if (sr_discard) begin
            overflow <= 1'b1;
            state <= ST_DONE;
          end else if (!final_phase) begin
            state <= ST_TEST_SEL;
          end else if (sr_correct) begin
            corrected <= 1'b1;
            state <= ST_SR_PROD;
          end else begin
            if (corrected && sr_needs_correction) begin
              residual <= 1'b1;
            end
            corrected <= 1'b0;
            if (row_idx != '0 || LAYER_W'(col_idx) + LAYER_W'(1) < size) begin
              state <= ST_SR_SEL;
            end else begin
              state <= ST_DONE;
            end
          end
        end

        ST_TEST_SEL: state <= ST_TEST_SQ;

        ST_TEST_SQ: state <= ST_TEST_SUM;

        ST_TEST_SUM: state <= ST_TEST_SCALE;

        ST_TEST_SCALE: state <= ST_TEST_CMP;

        ST_TEST_CMP: begin
          if (test_passes) begin
            if (LAYER_W'(p_idx) + LAYER_W'(1) >= size) begin
              final_phase <= 1'b1;
            end
            state <= ST_SR_SEL;
          end else if (swap_count == cap_q) begin
            capped <= 1'b1;
            final_phase <= 1'b1;
            state <= ST_SR_SEL;
          end else begin
            state <= ST_SWAP_XCHG;
          end
        end

        ST_SWAP_XCHG: state <= ST_SWAP_WAIT;

        ST_SWAP_WAIT: begin
          if (root_now) begin
            state <= ST_COEF_MUL;
          end
        end

        ST_COEF_MUL: state <= ST_COEF_RND;

        ST_COEF_RND: state <= ST_ROT_R;

        ST_ROT_R: state <= ST_ROT_Q;

        ST_ROT_Q: state <= ST_ROT_S;

        ST_ROT_S: state <= ST_ROT_END;

        ST_ROT_END: begin
          swap_count <= swap_count + CAP_W'(1);
          state <= ST_SR_SEL;
        end

        ST_DONE: begin
          if (release_result) begin
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Indices of the next step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_idx <= IDX_W'(1);
      row_idx <= '0;
      col_idx <= IDX_W'(1);
    end else begin
      case (state)
        ST_IDLE: begin
          p_idx <= IDX_W'(1);
          row_idx <= '0;
          col_idx <= IDX_W'(1);
        end

        ST_SR_UPD: begin
          if (final_phase && !sr_correct) begin
            if (row_idx != '0) begin
              row_idx <= row_idx - IDX_W'(1);
            end else begin
              row_idx <= col_idx;
              col_idx <= col_idx + IDX_W'(1);
            end
          end
        end

        ST_TEST_CMP: begin
          if (test_passes && LAYER_W'(p_idx) + LAYER_W'(1) < size) begin
            p_idx <= p_idx + IDX_W'(1);
            row_idx <= p_idx;
            col_idx <= p_idx + IDX_W'(1);
          end else if (test_passes || swap_count == cap_q) begin
            row_idx <= '0;
            col_idx <= IDX_W'(1);
          end
        end

        ST_ROT_END: begin
          if (p_idx > IDX_W'(1)) begin
            p_idx <= p_prev;
            row_idx <= p_idx - IDX_W'(2);
            col_idx <= p_prev;
          end else begin
            row_idx <= '0;
            col_idx <= IDX_W'(1);
          end
        end

        default: ;
      endcase
    end
  end

  // Working state updates
  always_ff @(posedge clk) begin
    case (state)
      ST_IDLE: begin
        if (start) begin
          for (int row = 0; row < MAX_LAYERS; row++) begin
            for (int col = 0; col < MAX_LAYERS; col++) begin
              if (LAYER_W'(row) < layers && LAYER_W'(col) < layers) begin
                w_re[row][col] <= WORK_W'(r_in[row][col].re) <<< EXTRA_FRAC;
                w_im[row][col] <= WORK_W'(r_in[row][col].im) <<< EXTRA_FRAC;
              end else begin
                w_re[row][col] <= '0;
                w_im[row][col] <= '0;
              end
              t_re[row][col] <= (row == col && LAYER_W'(row) < layers) ? TENT_W'(1) : '0;
              t_im[row][col] <= '0;
              ti_re[row][col] <= (row == col && LAYER_W'(row) < layers) ? TENT_W'(1) : '0;
              ti_im[row][col] <= '0;
            end
            for (int ant = 0; ant < NUM_ANT; ant++) begin
              q_re[row][ant] <= (LAYER_W'(row) < layers) ? WORK_W'(qh_in[row][ant].re) <<< EXTRA_FRAC : '0;
              q_im[row][ant] <= (LAYER_W'(row) < layers) ? WORK_W'(qh_in[row][ant].im) <<< EXTRA_FRAC : '0;
            end
            sv_re[row] <= (LAYER_W'(row) < layers) ? WORK_W'(s_in[row].re) <<< EXTRA_FRAC : '0;
            sv_im[row] <= (LAYER_W'(row) < layers) ? WORK_W'(s_in[row].im) <<< EXTRA_FRAC : '0;
            rc[row] <= (LAYER_W'(row) < layers) ? rcp_in[row] : '0;
          end
          size <= layers;
          delta_q <= delta;
          cap_q <= cap;
        end
      end

      ST_SR_UPD: begin
        if (sr_applied && !sr_overflow) begin
          for (int lane = 0; lane < MAX_LAYERS; lane++) begin
            if (lane <= int'(row_idx)) begin
              w_re[lane][col_idx] <= sr_new_w_re[lane];
              w_im[lane][col_idx] <= sr_new_w_im[lane];
            end
            t_re[lane][col_idx] <= sr_new_t_re[lane];
            t_im[lane][col_idx] <= sr_new_t_im[lane];
            ti_re[row_idx][lane] <= sr_new_ti_re[lane];
            ti_im[row_idx][lane] <= sr_new_ti_im[lane];
          end
        end
      end

      ST_SWAP_XCHG: begin
        for (int row = 0; row < MAX_LAYERS; row++) begin
          w_re[row][p_prev] <= w_re[row][p_idx];
          w_im[row][p_prev] <= w_im[row][p_idx];
          w_re[row][p_idx] <= w_re[row][p_prev];
          w_im[row][p_idx] <= w_im[row][p_prev];
          t_re[row][p_prev] <= t_re[row][p_idx];
          t_im[row][p_prev] <= t_im[row][p_idx];
          t_re[row][p_idx] <= t_re[row][p_prev];
          t_im[row][p_idx] <= t_im[row][p_prev];
          ti_re[p_prev][row] <= ti_re[p_idx][row];
          ti_im[p_prev][row] <= ti_im[p_idx][row];
          ti_re[p_idx][row] <= ti_re[p_prev][row];
          ti_im[p_idx][row] <= ti_im[p_prev][row];
        end
      end

      // Write rows of R_red, with the exact new diagonal in the pivot column
      ST_ROT_Q: begin
        for (int lane = 0; lane < MAX_LAYERS; lane++) begin
          if (lane == int'(p_prev)) begin
            w_re[p_prev][lane] <= n_val;
            w_im[p_prev][lane] <= '0;
            w_re[p_idx][lane] <= '0;
            w_im[p_idx][lane] <= '0;
          end else begin
            w_re[p_prev][lane] <= rot_top_re[lane];
            w_im[p_prev][lane] <= rot_top_im[lane];
            w_re[p_idx][lane] <= rot_bot_re[lane];
            w_im[p_idx][lane] <= rot_bot_im[lane];
          end
        end
      end

      // Write rows of Qh_red and the reciprocals
      ST_ROT_S: begin
        for (int lane = 0; lane < NUM_ANT; lane++) begin
          q_re[p_prev][lane] <= rot_top_re[lane];
          q_im[p_prev][lane] <= rot_top_im[lane];
          q_re[p_idx][lane] <= rot_bot_re[lane];
          q_im[p_idx][lane] <= rot_bot_im[lane];
        end
        rc[p_prev] <= rcp_top;
        rc[p_idx] <= rcp_bottom;
      end

      ST_ROT_END: begin
        sv_re[p_prev] <= rot_top_re[0];
        sv_im[p_prev] <= rot_top_im[0];
        sv_re[p_idx] <= rot_bot_re[0];
        sv_im[p_idx] <= rot_bot_im[0];
      end

      default: ;
    endcase
  end

  // Results
  always_comb begin
    for (int row = 0; row < MAX_LAYERS; row++) begin
      for (int col = 0; col < MAX_LAYERS; col++) begin
        r_red[row][col].re = to_output(w_re[row][col]);
        r_red[row][col].im = to_output(w_im[row][col]);
        t_out[row][col].re = t_re[row][col];
        t_out[row][col].im = t_im[row][col];
        t_inv_out[row][col].re = ti_re[row][col];
        t_inv_out[row][col].im = ti_im[row][col];
      end
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        qh_red[row][ant].re = to_output(q_re[row][ant]);
        qh_red[row][ant].im = to_output(q_im[row][ant]);
      end
      s_red[row].re = to_output(sv_re[row]);
      s_red[row].im = to_output(sv_im[row]);
      rcp_red[row] = rc[row];
    end
  end

  assign idle = state == ST_IDLE;
  assign done = state == ST_DONE;
  assign final_pass = final_phase && state != ST_IDLE;
  assign swaps = swap_count;

endmodule
