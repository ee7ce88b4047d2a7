// One-port RAM wrapper

module tdm_ram_sp #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned MACRO_DEPTH = 256,
  parameter int unsigned MACRO_WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [ WIDTH-1:0] wdata,
  output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_BITS_MAX = 4096;
`ifdef TDM_RAM_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif

  // Arrays of up to FLOP_BITS_MAX bits stay in flops in every build
  localparam bit USE_MACROS = MACROS_ENABLED && (DEPTH * WIDTH > FLOP_BITS_MAX);

  if (!USE_MACROS) begin : g_model
    logic [WIDTH-1:0] storage[DEPTH];
    logic [WIDTH-1:0] word;

    // Read select that never passes the last word when the depth is not a power of two
    if (DEPTH == (1 << ADDR_W)) begin : g_index_read
      assign word = storage[addr];
    end else begin : g_select_read
      always_comb begin
        word = '0;
        for (int unsigned index = 0; index < DEPTH; index++) begin
          word = word | ({WIDTH{addr == ADDR_W'(index)}} & storage[index]);
        end
      end
    end

    // Write, or read with one cycle of latency
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          storage[addr] <= wdata;
        end else begin
          rdata <= word;
        end
      end
    end

  end else begin : g_macros
    tdm_ram_sp_tiles #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO_DEPTH(MACRO_DEPTH),
      .MACRO_WIDTH(MACRO_WIDTH)
    ) u_tiles (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
    );
  end

endmodule
