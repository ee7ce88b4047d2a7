// Reset of the tdm_ctl netlist from unknown values

module tdm_ctl_gate_reset_tb;
  import tdm_pkg::*;

  localparam int unsigned UNITS = 7;
  localparam int unsigned INFO_W = TAG_W + PRB_W;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;
  logic job_valid;
  logic [$bits(tdm_job_t)-1:0] job_data;
  logic record_ready;
  logic [UNITS-1:0][$bits(tdm_cfg_t)-1:0] cfg;
  logic [UNITS-1:0] abort_pulse;
  logic [UNITS-1:0][1:0] inject;
  logic [UNITS-1:0][JOB_QUEUE_DEPTH-1:0] ended;
  logic [JOB_QUEUE_DEPTH-1:0] queue_valid;
  logic [JOB_QUEUE_DEPTH*TAG_W-1:0] queue_tag;

  always #1 clk = !clk;

  tdm_ctl_tb_top dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (1'b0),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  ('0),
    .s_axil_awprot  ('0),
    .s_axil_wvalid  (1'b0),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   ('0),
    .s_axil_wstrb   ('0),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (1'b1),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (1'b0),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  ('0),
    .s_axil_arprot  ('0),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (1'b1),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .irq            (irq),
    .job_valid      (job_valid),
    .job_ready      (1'b0),
    .job_data       (job_data),
    .record_valid   (1'b0),
    .record_ready   (record_ready),
    .record_data    ('0),
    .cfg            (cfg),
    .abort_pulse    (abort_pulse),
    .inject         (inject),
    .ended          (ended),
    .queue_valid    (queue_valid),
    .queue_tag      (queue_tag),
    .event_hit      ('0),
    .event_info     ('0),
    .busy           ('0),
    .prb_done       ('0),
    .held_starts    ('0)
  );

  initial begin
    int unsigned unknown;
    unknown = 0;

    // Hold reset from the unknown start
    $display("gate reset: tdm_ctl held in reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Check the control outputs on every cycle after reset
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_bresp, s_axil_arready,
                      s_axil_rvalid, s_axil_rresp, irq, job_valid, record_ready, abort_pulse,
                      inject, ended, queue_valid})) begin
        $error("gate reset: unknown control output at %0t: aw %b w %b b %b/%b ar %b r %b/%b irq %b job %b record %b",
               $time, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_bresp, s_axil_arready,
               s_axil_rvalid, s_axil_rresp, irq, job_valid, record_ready);
        unknown++;
      end
    end
    $display("gate reset: tdm_ctl checked for %0d cycles, %0d with an unknown control output",
             CHECK_CYCLES, unknown);
    $finish;
  end

endmodule
