// Two-entry elastic buffer

module tdm_elastic #(
  parameter int unsigned WIDTH = 8,
  parameter type T = logic [WIDTH-1:0]
) (
  input  logic clk,
  input  logic rst_n,
  input  logic in_valid,
  output logic in_ready,
  input  T     in_data,
  output logic out_valid,
  input  logic out_ready,
  output T     out_data
);

  logic spare_valid;
  T spare_data;
  logic out_load;
  logic spare_load;

  // The spare entry catches the word accepted while the output stalls
  assign in_ready   = !spare_valid;
  assign out_load   = !out_valid || out_ready;
  assign spare_load = in_valid && in_ready && !out_load;

  // Valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else if (out_load) begin
      out_valid   <= spare_valid || in_valid;
      spare_valid <= 1'b0;
    end else if (spare_load) begin
      spare_valid <= 1'b1;
    end
  end

  // Data registers
  always_ff @(posedge clk) begin
    if (out_load) begin
      if (spare_valid) begin
        out_data <= spare_data;
      end else if (in_valid) begin
        out_data <= in_data;
      end
    end
    if (spare_load) begin
      spare_data <= in_data;
    end
  end

endmodule
