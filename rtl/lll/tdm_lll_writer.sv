// State entry writer

module tdm_lll_writer
  import tdm_pkg::*;
(
  input  logic                                          clk,
  input  logic                                          rst_n,

  input  logic                                          load,
  input  logic                                          preload,
  input  logic                                          midload,
  input  tdm_state_hdr_t                                hdr_in,
  input  logic                                          erased_in,
  input  logic                                          redo_in,
  input  logic                                          recompute_capped_in,
  input  tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0]    r_in,
  input  tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0]       qh_in,
  input  tdm_cval_t [MAX_LAYERS-1:0]                    s_in,
  input  logic [MAX_LAYERS-1:0][REG_W-1:0]              reg_in,
  input  tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0]    r_red_in,
  input  tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0]       qh_red_in,
  input  tdm_cval_t [MAX_LAYERS-1:0]                    s_red_in,
  input  tdm_rcp_t [MAX_LAYERS-1:0]                     rcp_red_in,
  input  tdm_cint_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0]    t_in,
  input  logic [JOB_QUEUE_DEPTH-1:0]                    ended,
  input  logic                                          flush,

  output logic                                          idle,
  output logic                                          waiting,
  output logic                                          ended_entry,
  output logic                                          committed,
  output logic                                          commit_now,
  output logic                                          keep,
  output logic [SEQ_W-1:0]                              entry_seq,
  output logic [PRB_W-1:0]                              entry_prb,

  output logic                                          wr_valid,
  output logic [SADDR_W-1:0]                            wr_addr,
  output logic [SWORD_W-1:0]                            wr_data,
  output logic                                          wr_commit,
  output logic                                          wr_redo,
  output logic                                          wr_drop,
  input  logic                                          wr_ready
);

  localparam int unsigned GROUP_W = SADDR_W - 3;
  localparam int unsigned HDR_PAD = HDR_WORDS * SWORD_W;
  localparam logic [SADDR_W-1:0] LAST_ADDR = SADDR_W'(STATE_WORDS - 1);
  localparam logic [SADDR_W-1:0] LAST_EARLY_ADDR = SADDR_W'(SA_QH - 1);
  localparam logic [SADDR_W-1:0] LAST_MIDDLE_ADDR = SADDR_W'(SA_RCP_RED + 7);
  localparam logic [SADDR_W-1:0] LAST_LATE_ADDR = SADDR_W'(SA_RCP_RED - 1);
  localparam logic [SADDR_W-1:0] HDR_SPARE_ADDR = SADDR_W'(SA_HDR + HDR_WORDS);

  // The recompute cap flag is kept in the first header bit above tdm_state_hdr_t, which the
  // header copy of the state buffer also protects
  localparam int unsigned RECOMPUTE_CAPPED_BIT = $bits(tdm_state_hdr_t);

  typedef enum logic [1:0] {
    WS_IDLE,
    WS_SEND,
    WS_WAIT
  } wstate_e;

  wstate_e state;
  logic [SADDR_W-1:0] next_addr;
  logic sent_any;
  logic dropping;
  logic [SEQ_W-1:0] seq;
  logic [PRB_W-1:0] prb;
  logic killed;
  logic transferred;
  logic advance;
  logic [SWORD_W-1:0] next_word;

  // Split redo entry: the early pass sends the words that the reduction does not change, and
  // the middle pass those that the final size reduction does not change
  logic early;
  logic middle;
  logic late;
  logic last_of_pass;
  logic [SADDR_W-1:0] step_addr;
  logic [SADDR_W-1:0] following_addr;

  // Entry contents
  logic [HDR_PAD-1:0] hdr_bits;
  logic erased;
  tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r_q;
  tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0] qh_q;
  tdm_cval_t [MAX_LAYERS-1:0] s_q;
  logic [MAX_LAYERS-1:0][REG_W-1:0] reg_q;
  tdm_cval_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r_red_q;
  tdm_cval_t [MAX_LAYERS-1:0][NUM_ANT-1:0] qh_red_q;
  tdm_cval_t [MAX_LAYERS-1:0] s_red_q;
  tdm_rcp_t [MAX_LAYERS-1:0] rcp_red_q;
  tdm_cint_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] t_q;

  always_ff @(posedge clk) begin
    if (load || preload) begin
      erased <= erased_in;
      seq <= hdr_in.info.job.seq;
      prb <= hdr_in.info.prb;
      r_q <= r_in;
      qh_q <= qh_in;
      s_q <= s_in;
      reg_q <= reg_in;
    end
    if (load || midload) begin
      qh_red_q <= qh_red_in;
      s_red_q <= s_red_in;
      rcp_red_q <= rcp_red_in;
    end
    if (load) begin
      hdr_bits <= HDR_PAD'(hdr_in) | (HDR_PAD'(recompute_capped_in) << RECOMPUTE_CAPPED_BIT);
      r_red_q <= r_red_in;
      t_q <= t_in;
    end
  end

  // Word at an entry offset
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
        next_word = r_q[3'(group - GROUP_W'(SA_R / 8))][index];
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

  // Pick the next address of the pass. The early pass takes the groups of Qh, s, R and reg and
  // the unused words after the header and after reg, the middle pass those of Qh_red, s_red and
  // rcp_red, and the late pass of a split entry the header, R_red and T. The unused words go in
  // the early pass because the late pass waits for the end of the reduction. The early pass
  // starts at a word that the front end reads, so that a parity flip armed for the next word
  // written is found.
  function automatic logic early_group(input logic [GROUP_W-1:0] group);
    return (group >= GROUP_W'(SA_QH / 8) && group < GROUP_W'(SA_QHRED / 8))
        || (group >= GROUP_W'(SA_R / 8) && group < GROUP_W'(SA_RRED / 8))
        || group == GROUP_W'(SA_REG / 8)
        || group == GROUP_W'(HDR_SPARE_ADDR / 8);
  endfunction

  always_comb begin
    logic [GROUP_W-1:0] group;
    step_addr = next_addr + SADDR_W'(1);
    group = step_addr[SADDR_W-1:3];
    following_addr = step_addr;
    if (early) begin
      if (step_addr == SADDR_W'(STATE_WORDS)) begin
        following_addr = HDR_SPARE_ADDR;
      end else if (group < GROUP_W'(SA_R / 8) && !early_group(group)) begin
        following_addr = SADDR_W'(SA_R);
      end else if (group >= GROUP_W'(SA_RRED / 8) && group < GROUP_W'(SA_REG / 8)) begin
        following_addr = SADDR_W'(SA_REG);
      end
    end else if (middle) begin
      if (group == GROUP_W'(SA_R / 8)) begin
        following_addr = SADDR_W'(SA_RCP_RED);
      end
    end else if (late) begin
      if (group == GROUP_W'(HDR_SPARE_ADDR / 8)) begin
        following_addr = SADDR_W'(SA_RRED);
      end
    end
  end

  assign killed = ended[seq];
  assign transferred = wr_valid && wr_ready;
  assign advance = !wr_valid || wr_ready;

  // Word sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WS_IDLE;
      wr_valid <= 1'b0;
      wr_commit <= 1'b0;
      wr_drop <= 1'b0;
      wr_redo <= 1'b0;
      wr_addr <= '0;
      wr_data <= '0;
      next_addr <= '0;
      sent_any <= 1'b0;
      dropping <= 1'b0;
      committed <= 1'b0;
      early <= 1'b0;
      middle <= 1'b0;
      late <= 1'b0;
      last_of_pass <= 1'b0;
    end else begin
      committed <= 1'b0;
      case (state)
        WS_IDLE: begin
          last_of_pass <= 1'b0;

          // Start a redo entry with its early pass while the engine still reduces it
          if (preload) begin
            state <= WS_SEND;
            next_addr <= SADDR_W'(SA_QH);
            sent_any <= 1'b0;
            dropping <= 1'b0;
            wr_redo <= 1'b1;
            early <= 1'b1;
            middle <= 1'b0;
            late <= 1'b0;
          end else if (load) begin
            state <= WS_SEND;
            next_addr <= '0;
            sent_any <= 1'b0;
            dropping <= 1'b0;
            wr_redo <= redo_in;
            early <= 1'b0;
            middle <= 1'b0;
            late <= 1'b0;
          end
        end

        // Wait for the reduced result of a split redo entry
        WS_WAIT: begin
          if (flush || killed) begin
            dropping <= 1'b1;
            wr_drop <= 1'b1;
            state <= WS_SEND;
          end else if (midload) begin
            next_addr <= SADDR_W'(SA_QHRED);
            early <= 1'b0;
            middle <= 1'b1;
            state <= WS_SEND;
          end else if (load) begin
            next_addr <= '0;
            early <= 1'b0;
            middle <= 1'b0;
            late <= 1'b1;
            state <= WS_SEND;
          end
        end

        WS_SEND: begin
          sent_any <= sent_any || transferred;
          if ((transferred && (wr_commit || wr_drop)) || (wr_drop && !wr_valid)) begin
            wr_valid <= 1'b0;
            wr_commit <= 1'b0;
            wr_drop <= 1'b0;
            committed <= wr_commit;
            state <= WS_IDLE;
          end else if ((flush && !keep) || (killed && wr_redo)) begin
            // Withdraw any word and drop the entry without a word, because a full buffer may
            // never be ready for it. The buffer takes a drop in any cycle. A redo entry of an
            // ended job is dropped in the same way, because an abort may have freed the head
            // entry that its words go to.
            dropping <= 1'b1;
            wr_valid <= 1'b0;
            wr_commit <= 1'b0;
            wr_drop <= 1'b1;
          end else if (advance) begin
            if (killed || dropping) begin
              // Abandon the entry, with a drop word only if part of it reached the buffer
              dropping <= 1'b1;
              if (sent_any || transferred) begin
                wr_valid <= 1'b1;
                wr_drop <= 1'b1;
                wr_commit <= 1'b0;
                wr_addr <= '0;
                wr_data <= '0;
              end else begin
                wr_valid <= 1'b0;
                state <= WS_IDLE;
              end
            end else if (transferred && last_of_pass) begin
              wr_valid <= 1'b0;
              last_of_pass <= 1'b0;
              state <= WS_WAIT;
            end else begin
              wr_valid <= 1'b1;
              wr_addr <= next_addr;
              wr_data <= next_word;
              wr_commit <= late ? (next_addr == LAST_LATE_ADDR)
                                : (!early && next_addr == LAST_ADDR);
              last_of_pass <= (early && next_addr == LAST_EARLY_ADDR)
                         || (middle && next_addr == LAST_MIDDLE_ADDR);
              next_addr <= following_addr;
            end
          end
        end

        default: state <= WS_IDLE;
      endcase
    end
  end

  // Finish a new entry through a flush once the buffer has taken a word of it. The entry then
  // has its slot, because only this writer allocates entries, so it cannot block the recompute.
  assign keep = (state == WS_SEND) && !wr_redo && !dropping && !wr_drop && !killed
             && (sent_any || transferred) && !(transferred && wr_commit);

  assign idle = state == WS_IDLE;
  assign ended_entry = killed;
  assign waiting = state == WS_WAIT;
  assign commit_now = transferred && wr_commit;
  assign entry_seq = seq;
  assign entry_prb = prb;

endmodule
