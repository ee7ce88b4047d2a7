// FIFO proof harness

module tdm_fifo_formal #(
  parameter int unsigned DEPTH = 4,
  parameter bit FWFT = 1'b1,
  parameter int unsigned STAMP_W = 6
) (
  input logic clk,
  input logic rst_n,
  input logic in_valid,
  input logic out_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic in_ready;
  logic out_valid;
  logic [STAMP_W-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic [STAMP_W-1:0] sent;
  logic [STAMP_W-1:0] expected;
  logic [STAMP_W-1:0] held;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign held = sent - expected;

  tdm_fifo #(
    .WIDTH(STAMP_W),
    .DEPTH(DEPTH),
    .FWFT(FWFT)
  ) u_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(sent),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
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

  // Full and empty rules against the words held
  always_comb begin
    if (started && rst_n) begin
      assert (held <= STAMP_W'(DEPTH));
      assert (32'(count) == 32'(held));
      assert (in_ready == (held != STAMP_W'(DEPTH)));
      assert (out_valid == (held != '0));
    end
  end

  // Words leave in order, each exactly once
  if (FWFT) begin : g_head
    always_comb begin
      if (started && rst_n && pop) begin
        assert (out_data == expected);
      end
    end
  end else begin : g_registered
    logic shown_valid;
    logic [STAMP_W-1:0] shown;

    // Remember the word each transfer took
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shown_valid <= 1'b0;
      end else if (pop) begin
        shown_valid <= 1'b1;
        shown <= expected;
      end
    end

    always_comb begin
      if (started && rst_n && shown_valid) begin
        assert (out_data == shown);
      end
    end
  end

endmodule
