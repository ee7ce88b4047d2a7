// Elastic buffer proof harness

module tdm_elastic_formal #(
  parameter int unsigned STAMP_W = 4
) (
  input logic clk,
  input logic rst_n,
  input logic in_valid,
  input logic out_ready
);

  logic in_ready;
  logic out_valid;
  logic [STAMP_W-1:0] out_data;
  logic [STAMP_W-1:0] sent;
  logic [STAMP_W-1:0] expected;
  logic [STAMP_W-1:0] held;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign held = sent - expected;

  tdm_elastic #(
    .WIDTH(STAMP_W)
  ) u_elastic (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(sent),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Stamp every word with its input index
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
      expected <= '0;
    end else begin
      if (push) begin
        sent <= sent + 1'b1;
      end
      if (pop) begin
        expected <= expected + 1'b1;
      end
    end
  end

  // Two entries, ready and valid from the words held
  always_comb begin
    if (started && rst_n) begin
      assert (held <= STAMP_W'(2));
      assert (in_ready == (held != STAMP_W'(2)));
      assert (out_valid == (held != '0));
      if (pop) begin
        assert (out_data == expected);
      end
    end
  end

  // One word per cycle while the output is taken
  logic past_taken;

  always_ff @(posedge clk) begin
    past_taken <= rst_n && out_ready;
  end

  always_comb begin
    if (started && rst_n && past_taken) begin
      assert (in_ready);
    end
  end

  // One cycle from input to output
  logic past_push;

  always_ff @(posedge clk) begin
    past_push <= rst_n && push;
  end

  always_comb begin
    if (started && rst_n && past_push) begin
      assert (out_valid);
    end
  end

endmodule
