// Elastic buffer checker

module tdm_elastic_checker #(
  parameter int unsigned WIDTH = 8
) (
  input logic             clk,
  input logic             rst_n,
  input logic             in_valid,
  input logic             in_ready,
  input logic [WIDTH-1:0] in_data,
  input logic             out_valid,
  input logic             out_ready,
  input logic [WIDTH-1:0] out_data,
  input logic             spare_valid
);

  logic push;
  logic pop;
  logic [1:0] count;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count = 2'(out_valid) + 2'(spare_valid);

  // The spare entry fills only behind a valid output
  a_spare_behind_out : assert property (@(posedge clk) disable iff (!rst_n)
    spare_valid |-> out_valid)
  else $error("spare entry full while the output is empty");

  // Ready comes from state alone
  a_ready_registered : assert property (@(posedge clk) disable iff (!rst_n)
    in_ready == !spare_valid)
  else $error("in_ready is not the spare entry's free flag");

  // Full throughput while the output is taken
  a_throughput : assert property (@(posedge clk) disable iff (!rst_n)
    out_ready |=> in_ready)
  else $error("input stalled although the output was taken");

  a_pass_on : assert property (@(posedge clk) disable iff (!rst_n)
    push |=> out_valid)
  else $error("accepted word not offered");

  // Output handshake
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

  // Order of words
  tdm_order_checker #(
    .WIDTH(WIDTH),
    .COUNT_W(2),
    .REGISTERED_OUT(1'b0)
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

bind tdm_elastic tdm_elastic_checker #(
  .WIDTH($bits(T))
) u_elastic_checker (
  .clk(clk),
  .rst_n(rst_n),
  .in_valid(in_valid),
  .in_ready(in_ready),
  .in_data(in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data(out_data),
  .spare_valid(spare_valid)
);
