// tdm_out checker

module tdm_out_checker
  import tdm_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic                       tvalid,
  input logic                       tready,
  input logic [AXIS_OUT_DATA_W-1:0] tdata,
  input logic [AXIS_OUT_KEEP_W-1:0] tkeep,
  input logic [AXIS_OUT_USER_W-1:0] tuser,
  input logic                       tlast,
  input logic                       record_valid,
  input logic                       record_ready,
  input tdm_record_t                record_data,
  input logic                       token_take,
  input logic                       token_marker,
  input logic                       token_last_of_job,
  input logic                       re_last
);

  localparam int unsigned HELD_W = 4;

  logic beat_take;
  logic re_end;
  logic [2:0] beat_index;
  logic re_aborted;
  logic [HELD_W-1:0] res_held;
  logic [HELD_W-1:0] records_held;
  logic [AXIS_OUT_DATA_W-1:0] keep_bits;

  assign beat_take = tvalid && tready;

  always_comb begin
    for (int b = 0; b < AXIS_OUT_KEEP_W; b++) begin
      keep_bits[8*b +: 8] = {8{tkeep[b]}};
    end
  end

  // Handshakes
  tdm_stream_checker #(
    .WIDTH (AXIS_OUT_DATA_W + AXIS_OUT_KEEP_W + AXIS_OUT_USER_W + 1)
  ) u_axis (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (tvalid),
    .ready (tready),
    .data  ({tdata, tkeep, tuser, tlast})
  );

  tdm_stream_checker #(
    .WIDTH ($bits(tdm_record_t))
  ) u_record (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (record_valid),
    .ready (record_ready),
    .data  (record_data)
  );

  // Nothing offered in reset
  a_low_in_reset : assert property (@(posedge clk)
    !rst_n |-> !tvalid && !tlast)
  else $error("tvalid or tlast high in reset");

  // Beat contents
  a_keep_low : assert property (@(posedge clk) disable iff (!rst_n)
    tvalid |-> tkeep != '0 && (tkeep & (tkeep + 1'b1)) == '0)
  else $error("tkeep is not a run of low bytes");

  a_unkept_zero : assert property (@(posedge clk) disable iff (!rst_n)
    tvalid |-> (tdata & ~keep_bits) == '0)
  else $error("byte outside tkeep is not zero");

  a_erased_zero : assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && tuser[1] |-> tdata == '0)
  else $error("erased RE carries LLR bytes");

  a_aborted_erased : assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && tuser[12] |-> tuser[1])
  else $error("aborted RE is not erased");

  a_reserved_user : assert property (@(posedge clk) disable iff (!rst_n)
    tvalid |-> tuser[31:30] == '0)
  else $error("reserved tuser bits set");

  // Every RE starts with a first beat and has at most four beats
  assign re_end = beat_take && re_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (re_end) begin
      beat_index <= '0;
    end else if (beat_take) begin
      beat_index <= beat_index + 1'b1;
    end
  end

  // The abort decision of an RE holds for all its beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_aborted <= 1'b0;
    end else if (beat_take && tuser[0]) begin
      re_aborted <= tuser[12];
    end
  end

  a_aborted_whole_re : assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && !tuser[0] |-> tuser[12] == re_aborted)
  else $error("abort flag changes inside an RE");

  a_first_beat : assert property (@(posedge clk) disable iff (!rst_n)
    tvalid |-> tuser[0] == (beat_index == '0))
  else $error("first-beat flag out of place");

  a_beats_max : assert property (@(posedge clk) disable iff (!rst_n)
    tvalid |-> beat_index < 3'd4)
  else $error("RE longer than four beats");

  a_short_keep_ends : assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && tkeep != '1 |-> re_last)
  else $error("partial beat inside an RE");

  a_last_ends_re : assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && (tlast || tuser[11]) |-> re_last)
  else $error("tlast or last-of-job inside an RE");

  // Nothing held beyond the two token registers, nothing lost
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_held <= '0;
      records_held <= '0;
    end else begin
      res_held <= res_held + HELD_W'(token_take && !token_marker) - HELD_W'(re_end);
      records_held <= records_held + HELD_W'(token_take && token_last_of_job)
                    - HELD_W'(record_valid && record_ready);
    end
  end

  a_res_held : assert property (@(posedge clk) disable iff (!rst_n)
    res_held <= HELD_W'(2))
  else $error("%0d REs held, more than the two token registers", res_held);

  a_records_held : assert property (@(posedge clk) disable iff (!rst_n)
    records_held <= HELD_W'(3))
  else $error("%0d completion records pending", records_held);

endmodule

bind tdm_out tdm_out_checker u_out_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .tvalid            (m_axis_llr_tvalid),
  .tready            (m_axis_llr_tready),
  .tdata             (m_axis_llr_tdata),
  .tkeep             (m_axis_llr_tkeep),
  .tuser             (m_axis_llr_tuser),
  .tlast             (m_axis_llr_tlast),
  .record_valid      (record_valid),
  .record_ready      (record_ready),
  .record_data       (record_data),
  .token_take        (cur_load),
  .token_marker      (token.flags.marker),
  .token_last_of_job (token.flags.last_of_job),
  .re_last           (out_re_end)
);
