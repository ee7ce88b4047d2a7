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
  output logic                                           capped,
  output logic                                           overflow,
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
  localparam int unsigned MU_W = 16;
  localparam int unsigned MANT_S_W = RCP_MANT_W + 1;
  localparam int unsigned SR_PROD_W = WORK_W + MANT_S_W;
  localparam int unsigned MU_PROD_W = MU_W + WORK_W;
  localparam int unsigned MU_SUM_W = MU_PROD_W + 1;
  localparam int unsigned T_PROD_W = MU_W + TENT_W;
  localparam int unsigned T_SUM_W = T_PROD_W + 2;
  localparam int unsigned SQ_W = 2 * WORK_W;
  localparam int unsigned N2_W = 48;
  localparam int unsigned CMP_W = N2_W + 8;
  localparam int unsigned G_W = 18;
  localparam int unsigned COEF_PROD_W = WORK_W + MANT_S_W;
  localparam int unsigned ROT_PROD_W = G_W + WORK_W;
  localparam int unsigned ROT_SUM_W = ROT_PROD_W + 2;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned U_W = 17;
  localparam int unsigned V_W = WORK_W + U_W;
  localparam int unsigned LEAD_W = 6;
  localparam int unsigned IDX_W = 3;
  localparam int unsigned RSQRT_TAG_W = 2;
  localparam longint WORK_MAX = (longint'(1) <<< (WORK_W - 1)) - 1;
  localparam longint MU_MAX = (longint'(1) <<< (MU_W - 1)) - 1;
  localparam longint G_MAX = (longint'(1) <<< (G_W - 1)) - 1;
  localparam longint OUT_MAX = (longint'(1) <<< (VAL_W - 1)) - 1;

  typedef logic signed [WORK_W-1:0] work_t;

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

  // Working matrices
  work_t w_re [MAX_LAYERS][MAX_LAYERS];
  work_t w_im [MAX_LAYERS][MAX_LAYERS];
  work_t q_re [MAX_LAYERS][NUM_ANT];
  work_t q_im [MAX_LAYERS][NUM_ANT];
  work_t sv_re [MAX_LAYERS];
  work_t sv_im [MAX_LAYERS];
  logic signed [TENT_W-1:0] t_re [MAX_LAYERS][MAX_LAYERS];
  logic signed [TENT_W-1:0] t_im [MAX_LAYERS][MAX_LAYERS];
  logic signed [TENT_W-1:0] ti_re [MAX_LAYERS][MAX_LAYERS];
  logic signed [TENT_W-1:0] ti_im [MAX_LAYERS][MAX_LAYERS];
  tdm_rcp_t rc [MAX_LAYERS];

  // Job settings
  logic [LAYER_W-1:0] size;
  logic [DELTA_W-1:0] delta_q;
  logic [CAP_W-1:0] cap_q;
  logic [CAP_W-1:0] swap_count;

  // Loop indices
  logic [IDX_W-1:0] p_idx;
  logic [IDX_W-1:0] row_idx;
  logic [IDX_W-1:0] col_idx;

  // Size reduction
  work_t sr_x_re;
  work_t sr_x_im;
  logic [RCP_MANT_W-1:0] sr_mant;
  work_t col_w_re [MAX_LAYERS];
  work_t col_w_im [MAX_LAYERS];
  logic signed [TENT_W-1:0] col_t_re [MAX_LAYERS];
  logic signed [TENT_W-1:0] col_t_im [MAX_LAYERS];
  logic signed [TENT_W-1:0] row_ti_re [MAX_LAYERS];
  logic signed [TENT_W-1:0] row_ti_im [MAX_LAYERS];
  logic signed [SR_PROD_W-1:0] sr_prod_re;
  logic signed [SR_PROD_W-1:0] sr_prod_im;
  logic [5:0] sr_shift;
  logic signed [MU_W-1:0] mu_re;
  logic signed [MU_W-1:0] mu_im;
  logic signed [MU_W-1:0] mu_re_next;
  logic signed [MU_W-1:0] mu_im_next;
  logic signed [MU_PROD_W-1:0] mp_rr [MAX_LAYERS];
  logic signed [MU_PROD_W-1:0] mp_ii [MAX_LAYERS];
  logic signed [MU_PROD_W-1:0] mp_ri [MAX_LAYERS];
  logic signed [MU_PROD_W-1:0] mp_ir [MAX_LAYERS];
  logic signed [T_PROD_W-1:0] tp_rr [MAX_LAYERS];
  logic signed [T_PROD_W-1:0] tp_ii [MAX_LAYERS];
  logic signed [T_PROD_W-1:0] tp_ri [MAX_LAYERS];
  logic signed [T_PROD_W-1:0] tp_ir [MAX_LAYERS];
  logic signed [T_PROD_W-1:0] ip_rr [MAX_LAYERS];
  logic signed [T_PROD_W-1:0] ip_ii [MAX_LAYERS];
  logic signed [T_PROD_W-1:0] ip_ri [MAX_LAYERS];
  logic signed [T_PROD_W-1:0] ip_ir [MAX_LAYERS];
  logic signed [MU_SUM_W-1:0] ms_re [MAX_LAYERS];
  logic signed [MU_SUM_W-1:0] ms_im [MAX_LAYERS];
  logic signed [T_SUM_W-1:0] tn_re [MAX_LAYERS];
  logic signed [T_SUM_W-1:0] tn_im [MAX_LAYERS];
  logic signed [T_SUM_W-1:0] in_re [MAX_LAYERS];
  logic signed [T_SUM_W-1:0] in_im [MAX_LAYERS];
  logic entry_overflow;

  // Lovasz test
  work_t a_re;
  work_t a_im;
  work_t b_val;
  work_t c_val;
  logic [SQ_W-1:0] sq_are;
  logic [SQ_W-1:0] sq_aim;
  logic [SQ_W-1:0] sq_b;
  logic [SQ_W-1:0] sq_c;
  logic [N2_W-1:0] n2;
  logic [N2_W-1:0] b2;
  logic [CMP_W-1:0] lhs;
  logic [CMP_W-1:0] rhs;

  // Rotation
  logic [RSQRT_TAG_W-1:0] issue_tag;
  logic rsqrt_valid;
  logic [RCP_MANT_W-1:0] rsqrt_mant;
  logic [EXP_W-1:0] rsqrt_exp;
  logic [RCP_MANT_W-1:0] rsqrt_norm;
  logic [RSQRT_TAG_W-1:0] rsqrt_tag;
  logic [RCP_MANT_W-1:0] rot_mant;
  logic [EXP_W-1:0] rot_exp;
  logic [RCP_MANT_W-1:0] rot_norm;
  logic [2*RCP_MANT_W-1:0] pn;
  logic signed [COEF_PROD_W-1:0] pa_re;
  logic signed [COEF_PROD_W-1:0] pa_im;
  logic signed [COEF_PROD_W-1:0] pc;
  work_t n_val;
  logic signed [G_W-1:0] ga_re;
  logic signed [G_W-1:0] ga_im;
  logic signed [G_W-1:0] gc;
  logic [2*RCP_MANT_W-1:0] u_prod;
  logic [U_W-1:0] u_val;
  logic [V_W-1:0] v_prod;
  logic [LEAD_W-1:0] v_lead;
  logic [LEAD_W-1:0] v_lead_next;
  logic signed [ROT_PROD_W-1:0] rp [MAX_LAYERS][12];
  work_t rot_x_re [MAX_LAYERS];
  work_t rot_x_im [MAX_LAYERS];
  work_t rot_y_re [MAX_LAYERS];
  work_t rot_y_im [MAX_LAYERS];
  work_t rot_top_re [MAX_LAYERS];
  work_t rot_top_im [MAX_LAYERS];
  work_t rot_bot_re [MAX_LAYERS];
  work_t rot_bot_im [MAX_LAYERS];

  // Saturate to the working width
  function automatic work_t sat_work(input logic signed [ROT_SUM_W+1:0] value);
    if (value > (ROT_SUM_W + 2)'(WORK_MAX)) begin
      return WORK_W'(WORK_MAX);
    end else if (value < -(ROT_SUM_W + 2)'(WORK_MAX) - (ROT_SUM_W + 2)'(1)) begin
      return WORK_W'(-WORK_MAX - 1);
    end
    return value[WORK_W-1:0];
  endfunction

  // Round at a variable position, ties up
  function automatic logic signed [SR_PROD_W-1:0] round_shift(input logic signed [SR_PROD_W-1:0] value,
                                                              input logic [5:0] shift);
    logic signed [SR_PROD_W:0] biased;
    biased = (SR_PROD_W + 1)'(value) + ((SR_PROD_W + 1)'(1) <<< (shift - 6'd1));
    return SR_PROD_W'(biased >>> shift);
  endfunction

  function automatic logic signed [MU_W-1:0] sat_mu(input logic signed [SR_PROD_W-1:0] value);
    if (value > SR_PROD_W'(MU_MAX)) begin
      return MU_W'(MU_MAX);
    end else if (value < -SR_PROD_W'(MU_MAX) - SR_PROD_W'(1)) begin
      return MU_W'(-MU_MAX - 1);
    end
    return value[MU_W-1:0];
  endfunction

  function automatic logic signed [G_W-1:0] sat_g(input logic signed [COEF_PROD_W-1:0] value);
    if (value > COEF_PROD_W'(G_MAX)) begin
      return G_W'(G_MAX);
    end else if (value < -COEF_PROD_W'(G_MAX) - COEF_PROD_W'(1)) begin
      return G_W'(-G_MAX - 1);
    end
    return value[G_W-1:0];
  endfunction

  function automatic logic entry_outside(input logic signed [T_SUM_W-1:0] value);
    return value > T_SUM_W'(127) || value < -T_SUM_W'(128);
  endfunction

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

  // Shared reciprocal square root. It starts on every Lovasz test, before the outcome is
  // known, to shorten a swap. The tag tells the current result from an older one.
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

  // Coefficient of the size-reduction step
  always_comb begin
    mu_re_next = sat_mu(round_shift(sr_prod_re, sr_shift));
    mu_im_next = sat_mu(round_shift(sr_prod_im, sr_shift));
  end

  // Column and row updates of the size-reduction step
  always_comb begin
    entry_overflow = 1'b0;
    for (int lane = 0; lane < MAX_LAYERS; lane++) begin
      tn_re[lane] = T_SUM_W'(t_re[lane][col_idx]) - (T_SUM_W'(tp_rr[lane]) - T_SUM_W'(tp_ii[lane]));
      tn_im[lane] = T_SUM_W'(t_im[lane][col_idx]) - (T_SUM_W'(tp_ri[lane]) + T_SUM_W'(tp_ir[lane]));
      in_re[lane] = T_SUM_W'(ti_re[row_idx][lane]) + (T_SUM_W'(ip_rr[lane]) - T_SUM_W'(ip_ii[lane]));
      in_im[lane] = T_SUM_W'(ti_im[row_idx][lane]) + (T_SUM_W'(ip_ri[lane]) + T_SUM_W'(ip_ir[lane]));
      if (entry_outside(tn_re[lane]) || entry_outside(tn_im[lane]) || entry_outside(in_re[lane])
          || entry_outside(in_im[lane])) begin
        entry_overflow = 1'b1;
      end
    end
  end

  // Rotated rows from the registered products
  always_comb begin
    for (int lane = 0; lane < MAX_LAYERS; lane++) begin
      rot_top_re[lane] = sat_work(((ROT_SUM_W + 2)'(rp[lane][0]) + (ROT_SUM_W + 2)'(rp[lane][1])
                                   + (ROT_SUM_W + 2)'(rp[lane][4]) + (ROT_SUM_W + 2)'(1 << 15)) >>> 16);
      rot_top_im[lane] = sat_work(((ROT_SUM_W + 2)'(rp[lane][2]) - (ROT_SUM_W + 2)'(rp[lane][3])
                                   + (ROT_SUM_W + 2)'(rp[lane][5]) + (ROT_SUM_W + 2)'(1 << 15)) >>> 16);
      rot_bot_re[lane] = sat_work(((ROT_SUM_W + 2)'(rp[lane][6]) - (ROT_SUM_W + 2)'(rp[lane][8])
                                   + (ROT_SUM_W + 2)'(rp[lane][9]) + (ROT_SUM_W + 2)'(1 << 15)) >>> 16);
      rot_bot_im[lane] = sat_work(((ROT_SUM_W + 2)'(rp[lane][7]) - (ROT_SUM_W + 2)'(rp[lane][10])
                                   - (ROT_SUM_W + 2)'(rp[lane][11]) + (ROT_SUM_W + 2)'(1 << 15)) >>> 16);
    end
  end

  // Leading one of the reciprocal product
  always_comb begin
    v_lead_next = '0;
    for (int bit_index = 0; bit_index < V_W; bit_index++) begin
      if (v_prod[bit_index]) begin
        v_lead_next = LEAD_W'(bit_index);
      end
    end
  end

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      final_phase <= 1'b0;
      capped <= 1'b0;
      overflow <= 1'b0;
      swap_count <= '0;
      issue_tag <= '0;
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
            capped <= 1'b0;
            overflow <= 1'b0;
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
          if (mu_re_next == '0 && mu_im_next == '0) begin
            state <= final_phase ? ST_SR_UPD : ST_TEST_SEL;
          end else begin
            state <= ST_SR_PROD;
          end
        end

        ST_SR_PROD: state <= ST_SR_SUM;

        ST_SR_SUM: state <= ST_SR_UPD;

        ST_SR_UPD: begin
          if (entry_overflow && (mu_re != '0 || mu_im != '0)) begin
            overflow <= 1'b1;
            state <= ST_DONE;
          end else if (!final_phase) begin
            state <= ST_TEST_SEL;
          end else if (row_idx != '0) begin
            state <= ST_SR_SEL;
          end else if (LAYER_W'(col_idx) + LAYER_W'(1) < size) begin
            state <= ST_SR_SEL;
          end else begin
            state <= ST_DONE;
          end
        end

        ST_TEST_SEL: state <= ST_TEST_SQ;

        ST_TEST_SQ: state <= ST_TEST_SUM;

        ST_TEST_SUM: state <= ST_TEST_SCALE;

        ST_TEST_SCALE: begin
          issue_tag <= issue_tag + RSQRT_TAG_W'(1);
          state <= ST_TEST_CMP;
        end

        ST_TEST_CMP: begin
          if (lhs >= rhs) begin
            if (LAYER_W'(p_idx) + LAYER_W'(1) < size) begin
              state <= ST_SR_SEL;
            end else begin
              final_phase <= 1'b1;
              state <= ST_SR_SEL;
            end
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
          if (rsqrt_valid && rsqrt_tag == issue_tag - RSQRT_TAG_W'(1)) begin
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
        if (final_phase) begin
          if (row_idx != '0) begin
            row_idx <= row_idx - IDX_W'(1);
          end else begin
            row_idx <= col_idx;
            col_idx <= col_idx + IDX_W'(1);
          end
        end
      end

      ST_TEST_CMP: begin
        if (lhs >= rhs && LAYER_W'(p_idx) + LAYER_W'(1) < size) begin
          p_idx <= p_idx + IDX_W'(1);
          row_idx <= p_idx;
          col_idx <= p_idx + IDX_W'(1);
        end else if (lhs >= rhs || swap_count == cap_q) begin
          row_idx <= '0;
          col_idx <= IDX_W'(1);
        end
      end

      ST_ROT_END: begin
        if (p_idx > IDX_W'(1)) begin
          p_idx <= p_idx - IDX_W'(1);
          row_idx <= p_idx - IDX_W'(2);
          col_idx <= p_idx - IDX_W'(1);
        end else begin
          row_idx <= '0;
          col_idx <= IDX_W'(1);
        end
      end

      default: ;
    endcase
    end
  end

  // Size-reduction datapath
  always_ff @(posedge clk) begin
    case (state)
      ST_SR_SEL: begin
        sr_x_re <= w_re[row_idx][col_idx];
        sr_x_im <= w_im[row_idx][col_idx];
        sr_mant <= rc[row_idx].mant;
        sr_shift <= 6'(7'sd31 + rc[row_idx].shift);
      end

      ST_SR_MUL: begin
        sr_prod_re <= SR_PROD_W'(sr_x_re) * SR_PROD_W'(signed'({1'b0, sr_mant}));
        sr_prod_im <= SR_PROD_W'(sr_x_im) * SR_PROD_W'(signed'({1'b0, sr_mant}));
      end

      ST_SR_MU: begin
        mu_re <= mu_re_next;
        mu_im <= mu_im_next;
        for (int lane = 0; lane < MAX_LAYERS; lane++) begin
          col_w_re[lane] <= w_re[lane][row_idx];
          col_w_im[lane] <= w_im[lane][row_idx];
          col_t_re[lane] <= t_re[lane][row_idx];
          col_t_im[lane] <= t_im[lane][row_idx];
          row_ti_re[lane] <= ti_re[col_idx][lane];
          row_ti_im[lane] <= ti_im[col_idx][lane];
        end
      end

      ST_SR_PROD: begin
        for (int lane = 0; lane < MAX_LAYERS; lane++) begin
          mp_rr[lane] <= MU_PROD_W'(mu_re) * MU_PROD_W'(col_w_re[lane]);
          mp_ii[lane] <= MU_PROD_W'(mu_im) * MU_PROD_W'(col_w_im[lane]);
          mp_ri[lane] <= MU_PROD_W'(mu_re) * MU_PROD_W'(col_w_im[lane]);
          mp_ir[lane] <= MU_PROD_W'(mu_im) * MU_PROD_W'(col_w_re[lane]);
          tp_rr[lane] <= T_PROD_W'(mu_re) * T_PROD_W'(col_t_re[lane]);
          tp_ii[lane] <= T_PROD_W'(mu_im) * T_PROD_W'(col_t_im[lane]);
          tp_ri[lane] <= T_PROD_W'(mu_re) * T_PROD_W'(col_t_im[lane]);
          tp_ir[lane] <= T_PROD_W'(mu_im) * T_PROD_W'(col_t_re[lane]);
          ip_rr[lane] <= T_PROD_W'(mu_re) * T_PROD_W'(row_ti_re[lane]);
          ip_ii[lane] <= T_PROD_W'(mu_im) * T_PROD_W'(row_ti_im[lane]);
          ip_ri[lane] <= T_PROD_W'(mu_re) * T_PROD_W'(row_ti_im[lane]);
          ip_ir[lane] <= T_PROD_W'(mu_im) * T_PROD_W'(row_ti_re[lane]);
        end
      end

      ST_SR_SUM: begin
        for (int lane = 0; lane < MAX_LAYERS; lane++) begin
          ms_re[lane] <= MU_SUM_W'(w_re[lane][col_idx]) - (MU_SUM_W'(mp_rr[lane]) - MU_SUM_W'(mp_ii[lane]));
          ms_im[lane] <= MU_SUM_W'(w_im[lane][col_idx]) - (MU_SUM_W'(mp_ri[lane]) + MU_SUM_W'(mp_ir[lane]));
        end
      end

      default: ;
    endcase
  end

  // Lovasz test datapath
  always_ff @(posedge clk) begin
    case (state)
      ST_TEST_SEL: begin
        a_re <= w_re[p_idx-IDX_W'(1)][p_idx];
        a_im <= w_im[p_idx-IDX_W'(1)][p_idx];
        b_val <= w_re[p_idx-IDX_W'(1)][p_idx-IDX_W'(1)];
        c_val <= w_re[p_idx][p_idx];
      end

      ST_TEST_SQ: begin
        sq_are <= SQ_W'(a_re * a_re);
        sq_aim <= SQ_W'(a_im * a_im);
        sq_b <= SQ_W'(b_val * b_val);
        sq_c <= SQ_W'(c_val * c_val);
      end

      ST_TEST_SUM: begin
        n2 <= N2_W'(sq_are) + N2_W'(sq_aim) + N2_W'(sq_c);
        b2 <= N2_W'(sq_b);
      end

      ST_TEST_SCALE: begin
        lhs <= (CMP_W'(n2) << 6) + (CMP_W'(n2) << 5) + (CMP_W'(n2) << 2);
        rhs <= CMP_W'(b2) * CMP_W'(delta_q);
      end

      default: ;
    endcase
  end

  // Rotation coefficients and reciprocals
  always_ff @(posedge clk) begin
    case (state)
      ST_SWAP_XCHG: begin
        u_prod <= (2 * RCP_MANT_W)'(rc[p_idx-IDX_W'(1)].mant) * (2 * RCP_MANT_W)'(rc[p_idx].mant);
      end

      ST_SWAP_WAIT: begin
        u_val <= U_W'((u_prod + (2 * RCP_MANT_W)'(1 << 13)) >> 14);
        rot_mant <= rsqrt_mant;
        rot_exp <= rsqrt_exp;
        rot_norm <= rsqrt_norm;
      end

      ST_COEF_MUL: begin
        pn <= (2 * RCP_MANT_W)'(rot_norm) * (2 * RCP_MANT_W)'(rot_mant);
        pa_re <= COEF_PROD_W'(a_re) * COEF_PROD_W'(signed'({1'b0, rot_mant}));
        pa_im <= COEF_PROD_W'(a_im) * COEF_PROD_W'(signed'({1'b0, rot_mant}));
        pc <= COEF_PROD_W'(c_val) * COEF_PROD_W'(signed'({1'b0, rot_mant}));
      end

      ST_COEF_RND: begin
        n_val <= WORK_W'((pn + (2 * RCP_MANT_W)'(1 << (28 - rot_exp))) >> (29 - rot_exp));
        ga_re <= sat_g((pa_re + (COEF_PROD_W'(1) <<< (rot_exp - 2))) >>> (rot_exp - 1));
        ga_im <= sat_g((pa_im + (COEF_PROD_W'(1) <<< (rot_exp - 2))) >>> (rot_exp - 1));
        gc <= sat_g((pc + (COEF_PROD_W'(1) <<< (rot_exp - 2))) >>> (rot_exp - 1));
      end

      ST_ROT_R: begin
        v_prod <= V_W'(unsigned'(n_val)) * V_W'(u_val);
      end

      ST_ROT_Q: begin
        v_lead <= v_lead_next;
      end

      default: ;
    endcase
  end

  // Operands of the next rotation pass, registered ahead of the products
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < MAX_LAYERS; lane++) begin
      case (state)
        ST_COEF_RND: begin
          rot_x_re[lane] <= w_re[p_idx-IDX_W'(1)][lane];
          rot_x_im[lane] <= w_im[p_idx-IDX_W'(1)][lane];
          rot_y_re[lane] <= w_re[p_idx][lane];
          rot_y_im[lane] <= w_im[p_idx][lane];
        end
        ST_ROT_R: begin
          rot_x_re[lane] <= q_re[p_idx-IDX_W'(1)][lane];
          rot_x_im[lane] <= q_im[p_idx-IDX_W'(1)][lane];
          rot_y_re[lane] <= q_re[p_idx][lane];
          rot_y_im[lane] <= q_im[p_idx][lane];
        end
        ST_ROT_Q: begin
          rot_x_re[lane] <= (lane == 0) ? sv_re[p_idx-IDX_W'(1)] : '0;
          rot_x_im[lane] <= (lane == 0) ? sv_im[p_idx-IDX_W'(1)] : '0;
          rot_y_re[lane] <= (lane == 0) ? sv_re[p_idx] : '0;
          rot_y_im[lane] <= (lane == 0) ? sv_im[p_idx] : '0;
        end
        default: ;
      endcase
    end
  end

  // Rotation products, one pass per target
  always_ff @(posedge clk) begin
    if (state == ST_ROT_R || state == ST_ROT_Q || state == ST_ROT_S) begin
      for (int lane = 0; lane < MAX_LAYERS; lane++) begin
        rp[lane][0] <= ROT_PROD_W'(ga_re) * ROT_PROD_W'(rot_x_re[lane]);
        rp[lane][1] <= ROT_PROD_W'(ga_im) * ROT_PROD_W'(rot_x_im[lane]);
        rp[lane][2] <= ROT_PROD_W'(ga_re) * ROT_PROD_W'(rot_x_im[lane]);
        rp[lane][3] <= ROT_PROD_W'(ga_im) * ROT_PROD_W'(rot_x_re[lane]);
        rp[lane][4] <= ROT_PROD_W'(gc) * ROT_PROD_W'(rot_y_re[lane]);
        rp[lane][5] <= ROT_PROD_W'(gc) * ROT_PROD_W'(rot_y_im[lane]);
        rp[lane][6] <= ROT_PROD_W'(gc) * ROT_PROD_W'(rot_x_re[lane]);
        rp[lane][7] <= ROT_PROD_W'(gc) * ROT_PROD_W'(rot_x_im[lane]);
        rp[lane][8] <= ROT_PROD_W'(ga_re) * ROT_PROD_W'(rot_y_re[lane]);
        rp[lane][9] <= ROT_PROD_W'(ga_im) * ROT_PROD_W'(rot_y_im[lane]);
        rp[lane][10] <= ROT_PROD_W'(ga_re) * ROT_PROD_W'(rot_y_im[lane]);
        rp[lane][11] <= ROT_PROD_W'(ga_im) * ROT_PROD_W'(rot_y_re[lane]);
      end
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
        if (!entry_overflow && (mu_re != '0 || mu_im != '0)) begin
          for (int lane = 0; lane < MAX_LAYERS; lane++) begin
            if (lane <= int'(row_idx)) begin
              w_re[lane][col_idx] <= sat_work((ROT_SUM_W + 2)'(ms_re[lane]));
              w_im[lane][col_idx] <= sat_work((ROT_SUM_W + 2)'(ms_im[lane]));
            end
            t_re[lane][col_idx] <= TENT_W'(tn_re[lane]);
            t_im[lane][col_idx] <= TENT_W'(tn_im[lane]);
            ti_re[row_idx][lane] <= TENT_W'(in_re[lane]);
            ti_im[row_idx][lane] <= TENT_W'(in_im[lane]);
          end
        end
      end

      ST_SWAP_XCHG: begin
        for (int row = 0; row < MAX_LAYERS; row++) begin
          w_re[row][p_idx-IDX_W'(1)] <= w_re[row][p_idx];
          w_im[row][p_idx-IDX_W'(1)] <= w_im[row][p_idx];
          w_re[row][p_idx] <= w_re[row][p_idx-IDX_W'(1)];
          w_im[row][p_idx] <= w_im[row][p_idx-IDX_W'(1)];
          t_re[row][p_idx-IDX_W'(1)] <= t_re[row][p_idx];
          t_im[row][p_idx-IDX_W'(1)] <= t_im[row][p_idx];
          t_re[row][p_idx] <= t_re[row][p_idx-IDX_W'(1)];
          t_im[row][p_idx] <= t_im[row][p_idx-IDX_W'(1)];
          ti_re[p_idx-IDX_W'(1)][row] <= ti_re[p_idx][row];
          ti_im[p_idx-IDX_W'(1)][row] <= ti_im[p_idx][row];
          ti_re[p_idx][row] <= ti_re[p_idx-IDX_W'(1)][row];
          ti_im[p_idx][row] <= ti_im[p_idx-IDX_W'(1)][row];
        end
      end

      // Write rows of R_red, with the exact new diagonal in the pivot column
      ST_ROT_Q: begin
        for (int lane = 0; lane < MAX_LAYERS; lane++) begin
          if (lane == int'(p_idx) - 1) begin
            w_re[p_idx-IDX_W'(1)][lane] <= n_val;
            w_im[p_idx-IDX_W'(1)][lane] <= '0;
            w_re[p_idx][lane] <= '0;
            w_im[p_idx][lane] <= '0;
          end else begin
            w_re[p_idx-IDX_W'(1)][lane] <= rot_top_re[lane];
            w_im[p_idx-IDX_W'(1)][lane] <= rot_top_im[lane];
            w_re[p_idx][lane] <= rot_bot_re[lane];
            w_im[p_idx][lane] <= rot_bot_im[lane];
          end
        end
      end

      // Write rows of Qh_red and the reciprocals
      ST_ROT_S: begin
        for (int lane = 0; lane < NUM_ANT; lane++) begin
          q_re[p_idx-IDX_W'(1)][lane] <= rot_top_re[lane];
          q_im[p_idx-IDX_W'(1)][lane] <= rot_top_im[lane];
          q_re[p_idx][lane] <= rot_bot_re[lane];
          q_im[p_idx][lane] <= rot_bot_im[lane];
        end
        rc[p_idx-IDX_W'(1)].mant <= rot_mant;
        rc[p_idx-IDX_W'(1)].shift <= RCP_SHIFT_W'(rot_exp) - RCP_SHIFT_W'(16);
        rc[p_idx].mant <= RCP_MANT_W'((v_prod + (V_W'(1) << (v_lead - LEAD_W'(15)))) >> (v_lead - LEAD_W'(14)));
        rc[p_idx].shift <= RCP_SHIFT_W'(31) + rc[p_idx-IDX_W'(1)].shift + rc[p_idx].shift
                           - RCP_SHIFT_W'(v_lead);
      end

      ST_ROT_END: begin
        sv_re[p_idx-IDX_W'(1)] <= rot_top_re[0];
        sv_im[p_idx-IDX_W'(1)] <= rot_top_im[0];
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
  assign swaps = swap_count;

endmodule
