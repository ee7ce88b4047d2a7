// Top-level cover points

module tdm_cover_top
  import tdm_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic                       ch_tvalid,
  input logic                       ch_tready,
  input logic                       ch_sop,
  input logic                       ch_soj,
  input logic [TAG_W-1:0]           ch_tag,
  input logic                       ch_tlast,
  input logic                       re_tvalid,
  input logic                       re_tready,
  input logic                       re_sop,
  input logic                       re_soj,
  input logic [TAG_W-1:0]           re_tag,
  input logic                       re_tlast,
  input logic                       out_tvalid,
  input logic                       out_tready,
  input logic [AXIS_OUT_USER_W-1:0] out_tuser,
  input logic                       out_tlast,
  input logic                       qr_valid,
  input logic                       qr_ready,
  input logic [LAYER_W-1:0]         qr_layers,
  input logic [MAX_LAYERS-1:0][PERM_W-1:0] qr_perm,
  input logic                       list_valid,
  input logic                       list_ready,
  input logic [C_W-1:0]             list_c,
  input logic [C_W-1:0]             list_c_eff,
  input logic [CAP_W-1:0]           lll_swaps,
  input logic                       record_valid,
  input logic                       record_ready,
  input tdm_status_e                record_status,
  input logic [15:0]                record_re_count
);


  // Output tuser bits
  localparam int unsigned U_FIRST = 0;
  localparam int unsigned U_ERASED = 1;
  localparam int unsigned U_TIGHTENED = 2;
  localparam int unsigned U_WATCHDOG = 3;
  localparam int unsigned U_CLIPPED = 4;
  localparam int unsigned U_RANK_DEF = 5;
  localparam int unsigned U_CAPPED = 6;
  localparam int unsigned U_RECOMPUTED = 7;
  localparam int unsigned U_PRB_ERASED = 8;
  localparam int unsigned U_JOB_FIRST = 10;
  localparam int unsigned U_JOB_LAST = 11;
  localparam int unsigned U_ABORTED = 12;

  logic ch_take;
  logic re_take;
  logic out_take;
  logic ch_inside;
  logic re_inside;
  logic [2:0] out_beats;
  logic out_in_job;
  logic [TAG_W-1:0] re_job_tag;
  logic re_job_seen;
  logic perm_sorted;
  logic [MAX_LAYERS-1:0] perm_moved;

  assign ch_take = ch_tvalid && ch_tready;
  assign re_take = re_tvalid && re_tready;
  assign out_take = out_tvalid && out_tready;

  // Packet state of the input streams, beat count of the output RE and job state of the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ch_inside <= 1'b0;
      re_inside <= 1'b0;
      out_beats <= '0;
      out_in_job <= 1'b0;
      re_job_tag <= '0;
      re_job_seen <= 1'b0;
    end else begin
      if (ch_take) begin
        ch_inside <= !ch_tlast;
      end
      if (re_take) begin
        re_inside <= !re_tlast;
        if (re_sop && re_soj) begin
          re_job_tag <= re_tag;
          re_job_seen <= 1'b1;
        end
      end
      if (out_take) begin
        out_beats <= out_tuser[U_FIRST] ? 3'd1 : out_beats + 3'd1;
        if (out_tuser[U_JOB_LAST]) begin
          out_in_job <= 1'b0;
        end else if (out_tuser[U_JOB_FIRST]) begin
          out_in_job <= 1'b1;
        end
      end
    end
  end

  // Layers that sorting moved
  always_comb begin
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      perm_moved[layer] = (LAYER_W'(layer) < qr_layers) && (qr_perm[layer] != PERM_W'(layer));
    end
    perm_sorted = |perm_moved;
  end

  // Input pauses and output backpressure
  c_ch_gap : cover property (@(posedge clk) disable iff (!rst_n) ch_inside && !ch_tvalid);
  c_re_gap : cover property (@(posedge clk) disable iff (!rst_n) re_inside && !re_tvalid);
  c_out_backpressure : cover property (@(posedge clk) disable iff (!rst_n) out_tvalid && !out_tready);

  // Output beats per RE, counted when the next RE starts
  c_re_beats_1 : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_tuser[U_FIRST] && out_beats == 3'd1);
  c_re_beats_2 : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_tuser[U_FIRST] && out_beats == 3'd2);
  c_re_beats_3 : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_tuser[U_FIRST] && out_beats == 3'd3);
  c_re_beats_4 : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_tuser[U_FIRST] && out_beats == 3'd4);

  // Channel stream already in a later job than the RE stream
  c_ch_ahead : cover property (@(posedge clk) disable iff (!rst_n)
    ch_take && ch_sop && ch_soj && re_job_seen && re_inside && ch_tag != re_job_tag);

  // Reset in the middle of traffic
  c_reset_in_output : cover property (@(posedge clk) rst_n && out_in_job ##1 !rst_n);
  c_reset_in_input : cover property (@(posedge clk) rst_n && (ch_inside || re_inside) ##1 !rst_n);

  // Preprocessing and search
  c_sorted_order : cover property (@(posedge clk) disable iff (!rst_n) qr_valid && qr_ready && perm_sorted);
  c_lll_swap : cover property (@(posedge clk) disable iff (!rst_n) lll_swaps != '0);
  c_c_eff_reduced : cover property (@(posedge clk) disable iff (!rst_n)
    list_valid && list_ready && list_c_eff < list_c);

  // Output flags
  c_re_erased : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_tuser[U_ERASED] && !out_tuser[U_ABORTED] && !out_tuser[U_PRB_ERASED]);
  c_re_aborted : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_tuser[U_ERASED] && out_tuser[U_ABORTED]);
  c_prb_cut : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_tlast && out_tuser[U_ABORTED]);
  c_re_tightened : cover property (@(posedge clk) disable iff (!rst_n) out_take && out_tuser[U_TIGHTENED]);
  c_re_watchdog : cover property (@(posedge clk) disable iff (!rst_n) out_take && out_tuser[U_WATCHDOG]);
  c_re_clipped : cover property (@(posedge clk) disable iff (!rst_n) out_take && out_tuser[U_CLIPPED]);
  c_prb_rank_def : cover property (@(posedge clk) disable iff (!rst_n) out_take && out_tuser[U_RANK_DEF]);
  c_prb_capped : cover property (@(posedge clk) disable iff (!rst_n) out_take && out_tuser[U_CAPPED]);
  c_prb_recomputed : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_tuser[U_RECOMPUTED] && !out_tuser[U_PRB_ERASED]);
  c_prb_erased : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_tuser[U_PRB_ERASED] && !out_tuser[U_ABORTED]);
  c_prb_recomputed_erased : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_tuser[U_RECOMPUTED] && out_tuser[U_PRB_ERASED]);

  // Completion records
  c_record_aborted : cover property (@(posedge clk) disable iff (!rst_n)
    record_valid && record_ready && record_status == STATUS_ABORTED && record_re_count != '0);
  c_record_flushed : cover property (@(posedge clk) disable iff (!rst_n)
    record_valid && record_ready && record_status == STATUS_ABORTED && record_re_count == '0);

endmodule

bind tdm_top tdm_cover_top u_cover_top (
  .clk              (clk),
  .rst_n            (rst_n),
  .ch_tvalid        (s_axis_ch_tvalid),
  .ch_tready        (s_axis_ch_tready),
  .ch_sop           (s_axis_ch_tuser[0]),
  .ch_soj           (s_axis_ch_tuser[1]),
  .ch_tag           (s_axis_ch_tuser[18:11]),
  .ch_tlast         (s_axis_ch_tlast),
  .re_tvalid        (s_axis_re_tvalid),
  .re_tready        (s_axis_re_tready),
  .re_sop           (s_axis_re_tuser[0]),
  .re_soj           (s_axis_re_tuser[1]),
  .re_tag           (s_axis_re_tuser[18:11]),
  .re_tlast         (s_axis_re_tlast),
  .out_tvalid       (m_axis_llr_tvalid),
  .out_tready       (m_axis_llr_tready),
  .out_tuser        (m_axis_llr_tuser),
  .out_tlast        (m_axis_llr_tlast),
  .qr_valid         (qr_link.valid),
  .qr_ready         (qr_link.ready),
  .qr_layers        (qr_link.data.info.job.layers),
  .qr_perm          (qr_link.data.perm),
  .list_valid       (u_search.root_link.valid),
  .list_ready       (u_search.root_link.ready),
  .list_c           (u_search.root_link.data.job.c),
  .list_c_eff       (u_search.root_link.data.c_eff),
  .lll_swaps        (u_lll.u_core.swaps),
  .record_valid     (record_link.valid),
  .record_ready     (record_link.ready),
  .record_status    (record_link.data.status),
  .record_re_count  (record_link.data.re_count)
);
