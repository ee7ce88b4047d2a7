// FIFO checker

module tdm_fifo_checker #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  parameter bit FWFT = 1'b1,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               in_valid,
  input logic               in_ready,
  input logic [  WIDTH-1:0] in_data,
  input logic               out_valid,
  input logic               out_ready,
  input logic [  WIDTH-1:0] out_data,
  input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Bounds
  a_count_max : assert property (@(posedge clk) disable iff (!rst_n)
    int'(count) <= int'(DEPTH))
  else $error("count %0d exceeds depth %0d", $sampled(count), DEPTH);

  a_no_push_full : assert property (@(posedge clk) disable iff (!rst_n)
    push |-> count < COUNT_W'(DEPTH))
  else $error("push while full");

  a_no_pop_empty : assert property (@(posedge clk) disable iff (!rst_n)
    pop |-> count != '0)
  else $error("pop while empty");

  // Flags follow the count
  a_ready_count : assert property (@(posedge clk) disable iff (!rst_n)
    in_ready == (count != COUNT_W'(DEPTH)))
  else $error("in_ready disagrees with count");

  a_valid_count : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid == (count != '0))
  else $error("out_valid disagrees with count");

  // Count moves by the transfers of the cycle before
  a_count_step : assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> count == $past(count) + COUNT_W'($past(push)) - COUNT_W'($past(pop)))
  else $error("count does not follow push and pop");

  // Reset empties the FIFO
  a_reset_empty : assert property (@(posedge clk)
    !rst_n |=> count == '0)
  else $error("count not cleared by reset");

  // Output handshake, where the head word is shown directly
  if (FWFT) begin : g_fwft
    tdm_stream_checker #(
      .WIDTH(WIDTH),
      .CHECK_RESET(1'b0)
    ) u_out_stream (
      .clk(clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data(out_data)
    );
  end

  // Order of words
  tdm_order_checker #(
    .WIDTH(WIDTH),
    .COUNT_W(COUNT_W),
    .REGISTERED_OUT(!FWFT)
  ) u_order (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .in_data(in_data),
    .pop(pop),
    .out_data(out_data),
    .count(count)
  );

endmodule

bind tdm_fifo tdm_fifo_checker #(
  .WIDTH($bits(T)),
  .DEPTH(DEPTH),
  .FWFT(FWFT)
) u_fifo_checker (
  .clk(clk),
  .rst_n(rst_n),
  .in_valid(in_valid),
  .in_ready(in_ready),
  .in_data(in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data(out_data),
  .count(count)
);
