// Context queue proof harness

module tdm_search_ctx_formal #(
  parameter int unsigned DEPTH = 16
) (
  input logic clk,
  input logic rst_n,
  input logic in_valid,
  input logic out_ready,
  input logic pick
);

  localparam int unsigned HELD_MAX = DEPTH + 1;
  localparam int unsigned HELD_W = $clog2(HELD_MAX + 2);

  logic in_ready;
  logic out_valid;
  logic out_data;
  logic [HELD_W-1:0] held;
  logic [HELD_W-1:0] ahead;
  logic tracking;
  logic mark;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign mark = pick && !tracking;

  tdm_search_ctx #(
    .WIDTH(1),
    .DEPTH(DEPTH)
  ) u_ctx (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(mark),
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

  // Mark one word, chosen freely, and count the words ahead of it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      tracking <= 1'b0;
      ahead <= '0;
    end else begin
      held <= held + HELD_W'(push) - HELD_W'(pop);
      if (push && mark) begin
        tracking <= 1'b1;
        ahead <= held - HELD_W'(pop);
      end else if (pop && tracking && ahead == '0) begin
        tracking <= 1'b0;
      end else if (pop && tracking) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // Check order, loss, duplicates, the bound and the head refill
  logic past_empty_head;

  always_ff @(posedge clk) begin
    past_empty_head <= rst_n && held != '0 && !out_valid;
  end

  always_comb begin
    if (started && rst_n) begin
      if (pop) begin
        assert (held != '0);
        assert (out_data == (tracking && ahead == '0));
      end
      assert (!out_valid || held != '0);
      assert (held <= HELD_W'(HELD_MAX));
      assert (!past_empty_head || out_valid);
      if (tracking) begin
        assert (ahead < held);
      end
    end
  end

  // Invariants that make the checks inductive: pointers, count and the place of the mark
  localparam int unsigned PTR_W = $clog2(DEPTH);

  always_comb begin
    if (started && rst_n) begin
      assert (u_ctx.stored <= ($clog2(DEPTH + 1))'(DEPTH));
      assert (u_ctx.write_ptr == PTR_W'(u_ctx.read_ptr + PTR_W'(u_ctx.stored)));
      assert (32'(held) == 32'(u_ctx.stored) + 32'(u_ctx.head_valid));
      if (u_ctx.head_valid) begin
        assert (out_data == (tracking && ahead == '0));
      end
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (32'(PTR_W'(PTR_W'(entry) - u_ctx.read_ptr)) < 32'(u_ctx.stored)) begin
          assert (u_ctx.u_ram.g_model.storage[entry]
                  == (tracking && 32'(ahead) == 32'(PTR_W'(PTR_W'(entry) - u_ctx.read_ptr))
                                                + 32'(u_ctx.head_valid)));
        end
      end
    end
  end

endmodule
