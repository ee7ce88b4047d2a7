// y0 side FIFO

module tdm_search_y0_fifo
  import tdm_pkg::*;
#(
  parameter int unsigned DEPTH = Y0_FIFO_DEPTH,
  localparam int unsigned WIDTH = $bits(tdm_y0_t),
  localparam int unsigned ADDR_W = $clog2(DEPTH),
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic          clk,
  input  logic          rst_n,
  input  logic          write,
  input  tdm_y0_t       write_data,
  output logic          full,
  tdm_stream_if.src     out,
  output logic          busy
);

  localparam int unsigned SKID = 2;

  logic [ADDR_W-1:0] write_ptr;
  logic [ADDR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;
  logic read_grant;
  logic read_pending;
  logic [WIDTH-1:0] ram_rdata;
  logic [1:0] skid_count;
  tdm_y0_t skid[SKID];
  logic skid_head;
  logic skid_tail;
  logic pop;

  // Writes own the one-port RAM, reads fill the skid buffer in the other cycles
  assign full = (stored == COUNT_W'(DEPTH));
  assign read_grant = !write && (stored != '0) && ((skid_count + 2'(read_pending)) < 2'(SKID));
  assign pop = out.valid && out.ready;

  tdm_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .MACRO_DEPTH(256),
    .MACRO_WIDTH(32)
  ) u_ram (
    .clk(clk),
    .en(read_grant || write),
    .we(write),
    .addr(write ? write_ptr : read_ptr),
    .wdata(write_data),
    .rdata(ram_rdata)
  );

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      if (write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read_grant) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored <= stored + COUNT_W'(write) - COUNT_W'(read_grant);
      read_pending <= read_grant;
    end
  end

  // Skid buffer behind the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_count <= '0;
      skid_head <= 1'b0;
      skid_tail <= 1'b0;
    end else begin
      if (read_pending) begin
        skid_tail <= !skid_tail;
      end
      if (pop) begin
        skid_head <= !skid_head;
      end
      skid_count <= skid_count + 2'(read_pending) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      skid[skid_tail] <= tdm_y0_t'(ram_rdata);
    end
  end

  assign out.valid = (skid_count != '0);
  assign out.data = skid[skid_head];
  assign busy = (stored != '0) || (skid_count != '0) || read_pending;

endmodule
