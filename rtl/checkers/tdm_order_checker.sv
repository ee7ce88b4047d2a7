// Queue order checker

module tdm_order_checker #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned COUNT_W = 4,
  parameter bit REGISTERED_OUT = 1'b0
) (
  input logic               clk,
  input logic               rst_n,
  input logic               push,
  input logic [  WIDTH-1:0] in_data,
  input logic               pop,
  input logic [  WIDTH-1:0] out_data,
  input logic [COUNT_W-1:0] count
);

  logic tracking;
  logic [WIDTH-1:0] tracked_data;
  logic [COUNT_W-1:0] ahead;
  logic tracked_pop;

  assign tracked_pop = tracking && pop && (ahead == '0);

  // Follow one word at a time from push to pop, starting again as soon as it leaves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      ahead <= '0;
    end else if (push && (!tracking || tracked_pop)) begin
      tracking <= 1'b1;
      tracked_data <= in_data;
      ahead <= count - COUNT_W'(pop);
    end else if (tracked_pop) begin
      tracking <= 1'b0;
    end else if (tracking && pop) begin
      ahead <= ahead - 1'b1;
    end
  end

  // Words leave in order
  if (REGISTERED_OUT) begin : g_registered
    a_order : assert property (@(posedge clk) disable iff (!rst_n)
      tracked_pop |=> out_data == $past(tracked_data))
    else $error("word left out of order");
  end else begin : g_direct
    a_order : assert property (@(posedge clk) disable iff (!rst_n)
      tracked_pop |-> out_data == tracked_data)
    else $error("word left out of order");
  end

endmodule
