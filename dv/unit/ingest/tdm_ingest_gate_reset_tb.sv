// Reset of the tdm_ingest netlist from unknown values

module tdm_ingest_gate_reset_tb;
  import tdm_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_axis_ch_tready;
  logic s_axis_re_tready;
  logic job_ready;
  logic prb_valid;
  logic [$bits(tdm_prb_info_t)-1:0] prb_data;
  logic chan_gnt;
  logic chan_rvalid;
  logic [AXIS_IN_DATA_W-1:0] chan_rdata;
  logic chan_perr;
  logic free_ready;
  logic re_valid;
  logic [$bits(tdm_re_t)-1:0] re_data;
  logic [NUM_EVENTS-1:0] event_hit;
  logic [TAG_W+PRB_W-1:0] event_info;
  logic busy;
  logic prb_done;
  logic [$clog2(JOB_QUEUE_DEPTH+1)-1:0] held_starts;

  always #1 clk = !clk;

  tdm_ingest_tb_top dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_ch_tvalid (1'b0),
    .s_axis_ch_tready (s_axis_ch_tready),
    .s_axis_ch_tdata  ('0),
    .s_axis_ch_tuser  ('0),
    .s_axis_ch_tlast  (1'b0),
    .s_axis_re_tvalid (1'b0),
    .s_axis_re_tready (s_axis_re_tready),
    .s_axis_re_tdata  ('0),
    .s_axis_re_tuser  ('0),
    .s_axis_re_tlast  (1'b0),
    .job_valid        (1'b0),
    .job_ready        (job_ready),
    .job_data         ('0),
    .prb_valid        (prb_valid),
    .prb_ready        (1'b1),
    .prb_data         (prb_data),
    .chan_req         (1'b0),
    .chan_entry       ('0),
    .chan_addr        ('0),
    .chan_gnt         (chan_gnt),
    .chan_rvalid      (chan_rvalid),
    .chan_rdata       (chan_rdata),
    .chan_perr        (chan_perr),
    .free_valid       (1'b0),
    .free_ready       (free_ready),
    .free_data        ('0),
    .re_valid         (re_valid),
    .re_ready         (1'b1),
    .re_data          (re_data),
    .ctl_abort        (1'b0),
    .inject           ('0),
    .ended            ('0),
    .queue_valid      ('0),
    .queue_tag        ('0),
    .event_hit        (event_hit),
    .event_info       (event_info),
    .busy             (busy),
    .prb_done         (prb_done),
    .held_starts      (held_starts)
  );

  initial begin
    int unsigned unknown;
    unknown = 0;

    // Hold reset from the unknown start
    $display("gate reset: tdm_ingest held in reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Check the control outputs on every cycle after reset
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown({s_axis_ch_tready, s_axis_re_tready, job_ready, prb_valid, chan_gnt, chan_rvalid,
                      chan_perr, free_ready, re_valid, event_hit, busy, prb_done, held_starts})) begin
        $error("gate reset: unknown control output at %0t: ch %b re %b job %b prb %b gnt %b rvalid %b perr %b free %b re_valid %b events %b busy %b done %b held %b",
               $time, s_axis_ch_tready, s_axis_re_tready, job_ready, prb_valid, chan_gnt, chan_rvalid,
               chan_perr, free_ready, re_valid, event_hit, busy, prb_done, held_starts);
        unknown++;
      end
    end
    $display("gate reset: tdm_ingest checked for %0d cycles, %0d with an unknown control output",
             CHECK_CYCLES, unknown);
    $finish;
  end

endmodule
