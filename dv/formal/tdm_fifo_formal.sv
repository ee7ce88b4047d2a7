// FIFO proof harness

module tdm_fifo_formal #(
  parameter int unsigned DEPTH = 4,
  parameter bit FWFT = 1'b1,
  parameter bit HEAD_REGISTER = 1'b0,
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
    .FWFT(FWFT),
    .HEAD_REGISTER(HEAD_REGISTER)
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

  // Same ports as the plain head read, cycle for cycle
  if (HEAD_REGISTER) begin : g_plain
    localparam int unsigned SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic plain_in_ready;
    logic plain_out_valid;
    logic [STAMP_W-1:0] plain_out_data;
    logic [COUNT_W-1:0] plain_count;
    logic [SLOT_W-1:0] write_slot;
    logic [SLOT_W-1:0] read_slot;
    logic [DEPTH-1:0] written = '0;
    logic pushed;

    tdm_fifo #(
      .WIDTH(STAMP_W),
      .DEPTH(DEPTH),
      .FWFT(1'b1)
    ) u_plain (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(plain_in_ready),
      .in_data(sent),
      .out_valid(plain_out_valid),
      .out_ready(out_ready),
      .out_data(plain_out_data),
      .count(plain_count)
    );

    // Track the slots each side reads and writes
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_slot <= '0;
        read_slot <= '0;
        pushed <= 1'b0;
      end else begin
        if (push) begin
          write_slot <= (write_slot == SLOT_W'(DEPTH - 1)) ? '0 : write_slot + 1'b1;
          pushed <= 1'b1;
        end
        if (pop) begin
          read_slot <= (read_slot == SLOT_W'(DEPTH - 1)) ? '0 : read_slot + 1'b1;
        end
      end
    end

    // Storage is never reset, so a slot written out of reset holds the same word in both FIFOs. A push
    // in the first reset can write different slots, because the pointers start free.
    always_ff @(posedge clk) begin
      if (push && rst_n) begin
        written[write_slot] <= 1'b1;
      end
    end

    // The two storages start apart, so words are compared once the slot read was written. Before the
    // first push after a reset the plain read shows entry 0 and the register an older word.
    always_comb begin
      if (started && rst_n) begin
        assert (in_ready == plain_in_ready);
        assert (out_valid == plain_out_valid);
        assert (count == plain_count);
        if (pushed && written[read_slot]) begin
          assert (out_data == plain_out_data);
        end
      end
    end
  end

endmodule
