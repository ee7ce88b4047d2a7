// QR checker

module tdm_qr_checker
  import tdm_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  prb_valid,
  input logic                  prb_ready,
  input tdm_prb_info_t         prb_data,
  input logic                  recompute_valid,
  input logic                  recompute_ready,
  input tdm_prb_info_t         recompute_data,
  input logic                  chan_req,
  input logic [CH_ENTRY_W-1:0] chan_entry,
  input logic [ CH_ADDR_W-1:0] chan_addr,
  input logic                  chan_gnt,
  input logic                  out_valid,
  input logic                  out_ready,
  input tdm_qr_state_t         out_data,
  input logic                  busy,
  input logic [           1:0] root_pending,
  input logic                  flush,
  input logic                  commit,
  input logic [     SEQ_W-1:0] commit_seq,
  input logic                  keep,
  input logic                  requeue,
  input logic                  list_match,
  input logic                  list_keep,
  input logic [           2:0] list_count,
  input logic [           2:0] list_issued,
  input logic [JOB_QUEUE_DEPTH-1:0] ended
);

  // Handshakes
  tdm_stream_checker #(
    .WIDTH($bits(tdm_prb_info_t))
  ) u_prb_stream (
    .clk(clk),
    .rst_n(rst_n),
    .valid(prb_valid),
    .ready(prb_ready),
    .data(prb_data)
  );

  tdm_stream_checker #(
    .WIDTH($bits(tdm_prb_info_t))
  ) u_recompute_stream (
    .clk(clk),
    .rst_n(rst_n),
    .valid(recompute_valid),
    .ready(recompute_ready),
    .data(recompute_data)
  );

  // A flush withdraws the waiting result, so the result stream is checked here
  a_out_held : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !flush |=> out_valid && $stable(out_data))
  else $error("result withdrawn or changed while stalled");

  a_out_flushed : assert property (@(posedge clk) disable iff (!rst_n)
    flush |=> !out_valid)
  else $error("result still offered after a flush");

  a_out_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(out_valid) && !$isunknown(out_ready) && (!out_valid || !$isunknown(out_data)))
  else $error("result stream is unknown");

  a_out_reset : assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !(out_valid && out_ready))
  else $error("result taken during reset");

  // Replay list
  a_list_bound : assert property (@(posedge clk) disable iff (!rst_n)
    list_issued <= list_count && list_count <= 3'd4)
  else $error("replay list holds %0d entries, %0d issued", $sampled(list_count), $sampled(list_issued));

  a_commit_known : assert property (@(posedge clk) disable iff (!rst_n)
    commit && !list_match |-> ended[commit_seq])
  else $error("commit of a PRB that is not in the replay list");

  a_keep_known : assert property (@(posedge clk) disable iff (!rst_n)
    flush && keep |-> list_keep)
  else $error("flush keeps an entry that is not in the replay list");

  a_requeue_issued : assert property (@(posedge clk) disable iff (!rst_n)
    requeue |-> list_issued != '0)
  else $error("tdm_lll hands back a PRB that was never issued");

  a_flush_recompute : assert property (@(posedge clk) disable iff (!rst_n)
    flush |-> recompute_valid && recompute_ready)
  else $error("flush without a recompute");

  a_request_held : assert property (@(posedge clk) disable iff (!rst_n)
    chan_req && !chan_gnt |=> chan_req && $stable(chan_entry) && $stable(chan_addr))
  else $error("channel read request changed before its grant");

  a_request_range : assert property (@(posedge clk) disable iff (!rst_n)
    chan_req |-> chan_addr < CH_ADDR_W'(CH_BEATS))
  else $error("channel read past the PRB at word %0d", $sampled(chan_addr));

  a_one_root : assert property (@(posedge clk) disable iff (!rst_n)
    root_pending <= 2'd1)
  else $error("more than one root in flight");

  a_busy_read : assert property (@(posedge clk) disable iff (!rst_n)
    chan_req |-> busy)
  else $error("channel read while not busy");

  // Shape of every result
  logic shape_ok;
  logic erased;
  logic [MAX_LAYERS-1:0] seen;

  assign erased = out_data.info.flags.erased;

  always_comb begin
    shape_ok = 1'b1;
    seen = '0;
    for (int row = 0; row < MAX_LAYERS; row++) begin
      for (int col = 0; col < MAX_LAYERS; col++) begin
        if (col < row || LAYER_W'(row) >= out_data.info.job.layers
            || LAYER_W'(col) >= out_data.info.job.layers || erased) begin
          if (out_data.r[row][col] != '0) begin
            shape_ok = 1'b0;
          end
        end
      end
      if (LAYER_W'(row) < out_data.info.job.layers && !erased) begin
        if (out_data.r[row][row].im != '0 || out_data.r[row][row].re <= 0) begin
          shape_ok = 1'b0;
        end
        if (out_data.rcp[row].mant < RCP_MANT_W'(1 << 14) || out_data.rcp[row].mant > RCP_MANT_W'(1 << 15)) begin
          shape_ok = 1'b0;
        end
        if (LAYER_W'(out_data.perm[row]) >= out_data.info.job.layers || seen[out_data.perm[row]]) begin
          shape_ok = 1'b0;
        end
        seen[out_data.perm[row]] = 1'b1;
      end else begin
        if (out_data.perm[row] != '0 || out_data.rcp[row] != '0 || out_data.qh[row] != '0
            || out_data.s[row] != '0 || out_data.reg_c[row] != '0) begin
          shape_ok = 1'b0;
        end
      end
    end
    if (erased && (out_data.gain != '0 || out_data.info.flags.rank_def)) begin
      shape_ok = 1'b0;
    end
  end

  a_result_shape : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> shape_ok)
  else $error("PRB %0d result is not upper triangular with a positive real diagonal and a permutation",
              $sampled(out_data.info.prb));

  // Bounds that let R and Q^H go without saturation
  localparam logic signed [VAL_W-1:0] R_LIMIT = VAL_W'(92799);
  localparam logic signed [VAL_W-1:0] Q_LIMIT = VAL_W'(65541);

  function automatic logic beyond(input logic signed [VAL_W-1:0] value, input logic signed [VAL_W-1:0] limit);
    return (value > limit) || (value < -limit);
  endfunction

  logic bounds_ok;

  always_comb begin
    bounds_ok = 1'b1;
    for (int row = 0; row < MAX_LAYERS; row++) begin
      for (int col = 0; col < MAX_LAYERS; col++) begin
        if (beyond(out_data.r[row][col].re, R_LIMIT) || beyond(out_data.r[row][col].im, R_LIMIT)) begin
          bounds_ok = 1'b0;
        end
      end
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        if (beyond(out_data.qh[row][ant].re, Q_LIMIT) || beyond(out_data.qh[row][ant].im, Q_LIMIT)) begin
          bounds_ok = 1'b0;
        end
      end
    end
  end

  a_result_bounds : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> bounds_ok)
  else $error("PRB %0d has an entry of R or Q^H past the bound that lets it go unsaturated",
              $sampled(out_data.info.prb));

endmodule

bind tdm_qr tdm_qr_checker u_qr_checker (
  .clk(clk),
  .rst_n(rst_n),
  .prb_valid(prb_i.valid),
  .prb_ready(prb_i.ready),
  .prb_data(prb_data),
  .recompute_valid(recompute_i.valid),
  .recompute_ready(recompute_i.ready),
  .recompute_data(recompute_data),
  .chan_req(chan_rd.req),
  .chan_entry(chan_rd.entry),
  .chan_addr(chan_rd.addr),
  .chan_gnt(chan_rd.gnt),
  .out_valid(qr_o.valid),
  .out_ready(qr_o.ready),
  .out_data(out_data),
  .busy(ctl.busy),
  .root_pending(root_pending),
  .flush(pre.flush),
  .commit(pre.commit),
  .commit_seq(pre.commit_seq),
  .keep(pre.keep),
  .requeue(pre.requeue),
  .list_match(list_match),
  .list_keep(list_keep),
  .list_count(list_count),
  .list_issued(list_issued),
  .ended(ctl.ended)
);
