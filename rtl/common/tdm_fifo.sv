// Flop FIFO

module tdm_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter type T = logic [WIDTH-1:0],
  parameter int unsigned DEPTH = 4,
  parameter bit FWFT = 1'b1,
  parameter bit HEAD_REGISTER = 1'b0,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               in_valid,
  output logic               in_ready,
  input  T                   in_data,
  output logic               out_valid,
  input  logic               out_ready,
  output T                   out_data,
  output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LAST = DEPTH - 1;
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // Larger arrays belong in the RAM wrapper
  if (DEPTH * $bits(T) > FLOP_BITS_MAX) begin : g_too_large
    $error("tdm_fifo holds %0d bits, more than %0d in flops", DEPTH * $bits(T), FLOP_BITS_MAX);
  end
  if (DEPTH < 1) begin : g_too_small
    $error("tdm_fifo needs a depth of at least 1");
  end
  if (HEAD_REGISTER && !FWFT) begin : g_head_register_without_fwft
    $error("tdm_fifo keeps a head register only with FWFT");
  end

  T storage[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] next_read_ptr;
  logic [PTR_W-1:0] select_ptr;
  T selected;
  logic push;
  logic pop;

  assign in_ready = (count != COUNT_W'(DEPTH));
  assign out_valid = (count != '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign next_read_ptr = (read_ptr == PTR_W'(LAST)) ? '0 : read_ptr + 1'b1;

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PTR_W'(LAST)) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= next_read_ptr;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= in_data;
    end
  end

  // Stored word, with a select that never reads past the last entry when the depth is not a power of two
  if (DEPTH == (1 << PTR_W)) begin : g_index_read
    assign selected = storage[select_ptr];
  end else begin : g_select_read
    logic [$bits(T)-1:0] selected_bits;

    always_comb begin
      selected_bits = '0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        selected_bits = selected_bits | ({$bits(T) {select_ptr == PTR_W'(entry)}} & storage[entry]);
      end
    end

    assign selected = T'(selected_bits);
  end

  // Read side
  if (!FWFT) begin : g_registered
    T out_data_q;

    assign select_ptr = read_ptr;

    // Load the popped word
    always_ff @(posedge clk) begin
      if (pop) begin
        out_data_q <= selected;
      end
    end

    assign out_data = out_data_q;
  end else if (HEAD_REGISTER) begin : g_head_register
    T head_q;
    T held_word;
    T stepped_word;

    // The register holds the word at the read pointer, so a pop loads the word behind it and out_ready
    // only drives the last select. From a reset to the first push it keeps an old word, where the plain
    // head read shows entry 0, and out_valid is low throughout.
    assign select_ptr = next_read_ptr;

    // Keep the head, or take the word pushed into an empty FIFO
    assign held_word = (push && count == '0) ? in_data : head_q;

    // Take the next stored word, or the word pushed while the last one leaves
    assign stepped_word = (push && count == COUNT_W'(1)) ? in_data : selected;

    always_ff @(posedge clk) begin
      head_q <= pop ? stepped_word : held_word;
    end

    assign out_data = head_q;
  end else begin : g_fwft
    assign select_ptr = read_ptr;
    assign out_data = selected;
  end

endmodule
