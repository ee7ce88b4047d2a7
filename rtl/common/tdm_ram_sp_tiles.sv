// RAM tiled from fakeram macros

module tdm_ram_sp_tiles #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 64,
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

  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_BITS = COLS * MACRO_WIDTH;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SLOTS = 1 << ROW_W;

  // Macro depths are powers of two, so the row is the upper address bits
  if (MACRO_DEPTH != (1 << MACRO_ADDR_W)) begin : g_bad_depth
    $error("macro depth %0d is not a power of two", MACRO_DEPTH);
  end

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] read_row;
  logic [ROW_BITS-1:0] wide_wdata;
  logic [ROW_SLOTS-1:0][ROW_BITS-1:0] row_rdata;
  logic [ROWS-1:0] unused_pad;

  // Split the address
  if (ROWS > 1) begin : g_rows
    assign macro_addr = addr[MACRO_ADDR_W-1:0];
    assign row = ROW_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
  end else begin : g_one_row
    assign macro_addr = MACRO_ADDR_W'(addr);
    assign row = '0;
  end

  // Pad the last column with zeros
  assign wide_wdata = ROW_BITS'(wdata);

  // Macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      tdm_ram_macro #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(MACRO_WIDTH)
      ) u_macro (
        .clk(clk),
        .ce(en && (row == ROW_W'(r))),
        .we(we),
        .addr(macro_addr),
        .wdata(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
        .rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

    if (ROW_BITS > WIDTH) begin : g_pad
      assign unused_pad[r] = ^row_rdata[r][ROW_BITS-1:WIDTH];
    end else begin : g_no_pad
      assign unused_pad[r] = 1'b0;
    end
  end

  // Tie off the row slots past the last row, so the read mux never indexes past its end
  for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_empty_row
    assign row_rdata[r] = '0;
  end

  // Remember the row of the last read
  if (ROWS > 1) begin : g_read_row
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end
  end else begin : g_one_read_row
    assign read_row = '0;
  end

  assign rdata = row_rdata[read_row][WIDTH-1:0];

endmodule
