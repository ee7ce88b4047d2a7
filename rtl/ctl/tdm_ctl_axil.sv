// AXI4-Lite register port

module tdm_ctl_axil
  import tdm_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,

  input  logic                     s_axil_awvalid,
  output logic                     s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_awaddr,
  input  logic                     s_axil_wvalid,
  output logic                     s_axil_wready,
  input  logic [AXIL_DATA_W-1:0]   s_axil_wdata,
  output logic                     s_axil_bvalid,
  input  logic                     s_axil_bready,
  output logic [1:0]               s_axil_bresp,
  input  logic                     s_axil_arvalid,
  output logic                     s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_araddr,
  output logic                     s_axil_rvalid,
  input  logic                     s_axil_rready,
  output logic [AXIL_DATA_W-1:0]   s_axil_rdata,
  output logic [1:0]               s_axil_rresp,

  output logic                     write_en,
  output logic [AXIL_ADDR_W-1:0]   write_addr,
  output logic [AXIL_DATA_W-1:0]   write_data,
  input  logic                     write_error,
  input  logic                     write_late,
  output logic                     read_en,
  output logic [AXIL_ADDR_W-1:0]   read_addr,
  input  logic [AXIL_DATA_W-1:0]   read_data,
  input  logic                     read_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic aw_held;
  logic w_held;
  logic b_pending;
  logic b_wait;
  logic r_pending;
  logic [1:0] b_resp;
  logic [1:0] r_resp;
  logic [AXIL_DATA_W-1:0] r_data;
  logic aw_take;
  logic w_take;

  // Ready outputs, low throughout reset
  assign s_axil_awready = rst_n && !aw_held && !b_pending && !b_wait;
  assign s_axil_wready = rst_n && !w_held && !b_pending && !b_wait;
  assign s_axil_arready = rst_n && !r_pending;
  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;

  // Commit once both halves are held
  assign write_en = aw_held && w_held;

  // Address and data holding
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      write_addr <= '0;
      write_data <= '0;
    end else begin
      if (aw_take) begin
        aw_held <= 1'b1;
        write_addr <= s_axil_awaddr;
      end else if (write_en) begin
        aw_held <= 1'b0;
      end
      if (w_take) begin
        w_held <= 1'b1;
        write_data <= s_axil_wdata;
      end else if (write_en) begin
        w_held <= 1'b0;
      end
    end
  end

  // Write response. A late write offers B one cycle later than the others.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_pending <= 1'b0;
      b_wait <= 1'b0;
      b_resp <= RESP_OKAY;
    end else if (write_en) begin
      b_pending <= !write_late;
      b_wait <= write_late;
      b_resp <= write_error ? RESP_SLVERR : RESP_OKAY;
    end else if (b_wait) begin
      b_pending <= 1'b1;
      b_wait <= 1'b0;
    end else if (s_axil_bready) begin
      b_pending <= 1'b0;
    end
  end

  assign s_axil_bvalid = rst_n && b_pending;
  assign s_axil_bresp = b_resp;

  // Read data sampled in the address cycle
  assign read_en = s_axil_arvalid && s_axil_arready;
  assign read_addr = s_axil_araddr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_pending <= 1'b0;
      r_resp <= RESP_OKAY;
      r_data <= '0;
    end else if (read_en) begin
      r_pending <= 1'b1;
      r_resp <= read_error ? RESP_SLVERR : RESP_OKAY;
      r_data <= read_error ? '0 : read_data;
    end else if (s_axil_rready) begin
      r_pending <= 1'b0;
    end
  end

  assign s_axil_rvalid = rst_n && r_pending;
  assign s_axil_rresp = r_resp;
  assign s_axil_rdata = r_data;

endmodule
