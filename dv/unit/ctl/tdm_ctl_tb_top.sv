// tdm_ctl testbench top

module tdm_ctl_tb_top
  import tdm_pkg::*;
#(
  localparam int unsigned UNITS = 7,
  localparam int unsigned INFO_W = TAG_W + PRB_W
) (
  input  logic                                  clk,
  input  logic                                  rst_n,

  input  logic                                  s_axil_awvalid,
  output logic                                  s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]                s_axil_awaddr,
  input  logic [2:0]                            s_axil_awprot,
  input  logic                                  s_axil_wvalid,
  output logic                                  s_axil_wready,
  input  logic [AXIL_DATA_W-1:0]                s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0]              s_axil_wstrb,
  output logic                                  s_axil_bvalid,
  input  logic                                  s_axil_bready,
  output logic [1:0]                            s_axil_bresp,
  input  logic                                  s_axil_arvalid,
  output logic                                  s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]                s_axil_araddr,
  input  logic [2:0]                            s_axil_arprot,
  output logic                                  s_axil_rvalid,
  input  logic                                  s_axil_rready,
  output logic [AXIL_DATA_W-1:0]                s_axil_rdata,
  output logic [1:0]                            s_axil_rresp,
  output logic                                  irq,

  output logic                                  job_valid,
  input  logic                                  job_ready,
  output logic [$bits(tdm_job_t)-1:0]           job_data,
  input  logic                                  record_valid,
  output logic                                  record_ready,
  input  logic [$bits(tdm_record_t)-1:0]        record_data,

  output logic [UNITS-1:0][$bits(tdm_cfg_t)-1:0] cfg,
  output logic [UNITS-1:0]                      abort_pulse,
  output logic [UNITS-1:0][1:0]                 inject,
  output logic [UNITS-1:0][JOB_QUEUE_DEPTH-1:0] ended,
  output logic [JOB_QUEUE_DEPTH-1:0]            queue_valid,
  output logic [JOB_QUEUE_DEPTH*TAG_W-1:0]      queue_tag,
  input  logic [UNITS-1:0][NUM_EVENTS-1:0]      event_hit,
  input  logic [UNITS-1:0][INFO_W-1:0]          event_info,
  input  logic [UNITS-1:0]                      busy,
  input  logic [UNITS-1:0]                      prb_done,
  input  logic [$clog2(JOB_QUEUE_DEPTH+1)-1:0]  held_starts
);

  tdm_stream_if #(.T(tdm_job_t)) job_link ();
  tdm_stream_if #(.T(tdm_record_t)) record_link ();
  tdm_ctl_if unit_ctl[UNITS] ();
  tdm_start_if start_link ();

  assign job_valid = job_link.valid;
  assign job_data = job_link.data;
  assign job_link.ready = job_ready;
  assign record_link.valid = record_valid;
  assign record_link.data = record_data;
  assign record_ready = record_link.ready;
  assign queue_valid = unit_ctl[0].queue_valid;
  assign queue_tag = unit_ctl[0].queue_tag;
  assign start_link.held_starts = held_starts;

  // Flat view of every sideband
  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    assign cfg[u] = unit_ctl[u].cfg;
    assign abort_pulse[u] = unit_ctl[u].abort;
    assign inject[u] = unit_ctl[u].inject;
    assign ended[u] = unit_ctl[u].ended;
    assign unit_ctl[u].event_hit = event_hit[u];
    assign unit_ctl[u].event_info = event_info[u];
    assign unit_ctl[u].busy = busy[u];
    assign unit_ctl[u].prb_done = prb_done[u];
  end

  tdm_ctl u_ctl (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awprot  (s_axil_awprot),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arprot  (s_axil_arprot),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .irq            (irq),
    .job_o          (job_link),
    .record_i       (record_link),
    .ingest_ctl     (unit_ctl[0]),
    .qr_ctl         (unit_ctl[1]),
    .lll_ctl        (unit_ctl[2]),
    .state_ctl      (unit_ctl[3]),
    .search_ctl     (unit_ctl[4]),
    .llr_ctl        (unit_ctl[5]),
    .out_ctl        (unit_ctl[6]),
    .ingest_start   (start_link)
  );

endmodule
