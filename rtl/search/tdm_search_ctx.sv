// Token context queue

module tdm_search_ctx #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 16,
  localparam int unsigned PTR_W = $clog2(DEPTH),
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             in_valid,
  output logic             in_ready,
  input  logic [WIDTH-1:0] in_data,
  output logic             out_valid,
  input  logic             out_ready,
  output logic [WIDTH-1:0] out_data
);

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;
  logic head_valid;
  logic refill;
  logic read;
  logic write;
  logic pop;

  // The head is the RAM's read register. An empty head is refilled first. A head that is taken
  // is refilled in the same cycle unless a write wants the port, then one cycle later, so that
  // a token that arrives as another leaves is not held back.
  assign pop = head_valid && out_ready;
  assign refill = (stored != '0) && !head_valid;
  assign in_ready = !refill && (stored != COUNT_W'(DEPTH));
  assign write = in_valid && in_ready;
  assign read = refill || ((stored != '0) && pop && !write);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      head_valid <= 1'b0;
    end else begin
      if (write) begin
        write_ptr <= write_ptr + 1'b1;
        stored <= stored + 1'b1;
      end
      if (read) begin
        read_ptr <= read_ptr + 1'b1;
        stored <= stored - 1'b1;
        head_valid <= 1'b1;
      end else if (pop) begin
        head_valid <= 1'b0;
      end
    end
  end

  tdm_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .MACRO_DEPTH(64),
    .MACRO_WIDTH(256)
  ) u_ram (
    .clk(clk),
    .en(read || write),
    .we(write),
    .addr(read ? read_ptr : write_ptr),
    .wdata(in_data),
    .rdata(out_data)
  );

  assign out_valid = head_valid;

endmodule
