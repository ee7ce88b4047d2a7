// Reset of the tdm_out netlist from unknown values

module tdm_out_gate_reset_tb;
  import tdm_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic llr_ready;
  logic m_axis_llr_tvalid;
  logic [AXIS_OUT_DATA_W-1:0] m_axis_llr_tdata;
  logic [AXIS_OUT_KEEP_W-1:0] m_axis_llr_tkeep;
  logic [AXIS_OUT_USER_W-1:0] m_axis_llr_tuser;
  logic m_axis_llr_tlast;
  logic record_valid;
  logic [$bits(tdm_record_t)-1:0] record_data;
  logic busy;
  logic re_done;
  logic [NUM_EVENTS-1:0] event_hit;
  logic [TAG_W+PRB_W-1:0] event_info;

  always #1 clk = !clk;

  tdm_out_tb_top dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .llr_valid         (1'b0),
    .llr_ready         (llr_ready),
    .llr_data          ('0),
    .m_axis_llr_tvalid (m_axis_llr_tvalid),
    .m_axis_llr_tready (1'b1),
    .m_axis_llr_tdata  (m_axis_llr_tdata),
    .m_axis_llr_tkeep  (m_axis_llr_tkeep),
    .m_axis_llr_tuser  (m_axis_llr_tuser),
    .m_axis_llr_tlast  (m_axis_llr_tlast),
    .record_valid      (record_valid),
    .record_ready      (1'b1),
    .record_data       (record_data),
    .ended             ('0),
    .abort_pulse       (1'b0),
    .busy              (busy),
    .re_done           (re_done),
    .event_hit         (event_hit),
    .event_info        (event_info)
  );

  initial begin
    int unsigned unknown;
    unknown = 0;

    // Hold reset from the unknown start
    $display("gate reset: tdm_out held in reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Check the control outputs on every cycle after reset
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown({llr_ready, m_axis_llr_tvalid, m_axis_llr_tlast, record_valid, busy, re_done,
                      event_hit})) begin
        $error("gate reset: unknown control output at %0t: ready %b valid %b last %b record %b busy %b done %b events %b",
               $time, llr_ready, m_axis_llr_tvalid, m_axis_llr_tlast, record_valid, busy, re_done,
               event_hit);
        unknown++;
      end
    end
    $display("gate reset: tdm_out checked for %0d cycles, %0d with an unknown control output",
             CHECK_CYCLES, unknown);
    $finish;
  end

endmodule
