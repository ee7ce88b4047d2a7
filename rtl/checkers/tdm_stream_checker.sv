// Valid-ready handshake checker

module tdm_stream_checker #(
  parameter int unsigned WIDTH = 1,
  parameter bit CHECK_RESET = 1'b1
) (
  input logic             clk,
  input logic             rst_n,
  input logic             valid,
  input logic             ready,
  input logic [WIDTH-1:0] data
);

  // Stalled words stay offered and unchanged
  a_valid_held : assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready |=> valid)
  else $error("valid dropped before ready");

  a_data_stable : assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready |=> $stable(data))
  else $error("data changed while stalled");

  // Control is known out of reset
  a_valid_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(valid))
  else $error("valid is unknown");

  a_ready_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(ready))
  else $error("ready is unknown");

  a_data_known : assert property (@(posedge clk) disable iff (!rst_n)
    valid |-> !$isunknown(data))
  else $error("data is unknown while valid");

  // No transfer from the second cycle of reset on, once the registers behind the port are cleared
  if (CHECK_RESET) begin : g_reset
    a_idle_in_reset : assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> !(valid && ready))
    else $error("transfer during reset");
  end

endmodule
