// Reset of the tdm_top netlist from unknown values

module tdm_top_gate_reset_tb;
  import tdm_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned READ_LIMIT = 64;

  // Addresses and values of the register map header
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 'h000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STATUS = 'h004;
  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h5444_4D01;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic s_axil_rvalid;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axis_ch_tready;
  logic s_axis_re_tready;
  logic m_axis_llr_tvalid;
  logic [AXIS_OUT_DATA_W-1:0] m_axis_llr_tdata;
  logic [AXIS_OUT_KEEP_W-1:0] m_axis_llr_tkeep;
  logic [AXIS_OUT_USER_W-1:0] m_axis_llr_tuser;
  logic m_axis_llr_tlast;
  logic irq;
  int unsigned failures = 0;

  always #1 clk = !clk;

  tdm_top dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_awvalid    (1'b0),
    .s_axil_awready    (s_axil_awready),
    .s_axil_awaddr     ('0),
    .s_axil_awprot     ('0),
    .s_axil_wvalid     (1'b0),
    .s_axil_wready     (s_axil_wready),
    .s_axil_wdata      ('0),
    .s_axil_wstrb      ('0),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (1'b1),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_arprot     ('0),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (1'b1),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .s_axis_ch_tvalid  (1'b0),
    .s_axis_ch_tready  (s_axis_ch_tready),
    .s_axis_ch_tdata   ('0),
    .s_axis_ch_tuser   ('0),
    .s_axis_ch_tlast   (1'b0),
    .s_axis_re_tvalid  (1'b0),
    .s_axis_re_tready  (s_axis_re_tready),
    .s_axis_re_tdata   ('0),
    .s_axis_re_tuser   ('0),
    .s_axis_re_tlast   (1'b0),
    .m_axis_llr_tvalid (m_axis_llr_tvalid),
    .m_axis_llr_tready (1'b1),
    .m_axis_llr_tdata  (m_axis_llr_tdata),
    .m_axis_llr_tkeep  (m_axis_llr_tkeep),
    .m_axis_llr_tuser  (m_axis_llr_tuser),
    .m_axis_llr_tlast  (m_axis_llr_tlast),
    .irq               (irq)
  );

  // Read one register and wait for its response
  task automatic read_register(input logic [AXIL_ADDR_W-1:0] address, output logic [AXIL_DATA_W-1:0] data,
                               output logic [1:0] response);
    int unsigned cycles;
    @(negedge clk);
    s_axil_araddr = address;
    s_axil_arvalid = 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (s_axil_arready !== 1'b1 && cycles < READ_LIMIT);
    #0.5 s_axil_arvalid = 1'b0;
    while (s_axil_rvalid !== 1'b1 && cycles < READ_LIMIT) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= READ_LIMIT) begin
      $error("gate reset: no read response from address %h within %0d cycles", address, READ_LIMIT);
      failures++;
    end
    data = s_axil_rdata;
    response = s_axil_rresp;
    @(posedge clk);
  endtask

  initial begin
    int unsigned unknown;
    logic [AXIL_DATA_W-1:0] data;
    logic [1:0] response;
    unknown = 0;

    // Hold reset from the unknown start
    $display("gate reset: tdm_top held in reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Check the control outputs on every cycle after reset
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                      s_axis_ch_tready, s_axis_re_tready, m_axis_llr_tvalid, m_axis_llr_tlast, irq})) begin
        $error("gate reset: unknown control output at %0t: aw %b w %b b %b ar %b r %b ch %b re %b llr %b last %b irq %b",
               $time, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
               s_axis_ch_tready, s_axis_re_tready, m_axis_llr_tvalid, m_axis_llr_tlast, irq);
        unknown++;
      end
    end
    failures += unknown;
    $display("gate reset: control outputs after reset, %0d of %0d cycles with an unknown one", unknown,
             CHECK_CYCLES);

    // Read the identity and status registers
    read_register(ADDR_ID, data, response);
    $display("gate reset: ID reads %h, response %b", data, response);
    if (data !== ID_VALUE || response !== 2'b00) begin
      $error("gate reset: ID reads %h with response %b, expected %h", data, response, ID_VALUE);
      failures++;
    end
    read_register(ADDR_STATUS, data, response);
    $display("gate reset: STATUS reads %h, response %b", data, response);
    if ($isunknown(data) || data[0] !== 1'b1 || response !== 2'b00) begin
      $error("gate reset: STATUS reads %h with response %b, expected it known and idle", data, response);
      failures++;
    end

    $display("gate reset: tdm_top checked for %0d cycles and two reads, %0d failures", CHECK_CYCLES,
             failures);
    $finish;
  end

endmodule
