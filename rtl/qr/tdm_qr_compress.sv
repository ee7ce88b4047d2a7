// QR four-to-two compressor

module tdm_qr_compress #(
  parameter int unsigned WIDTH = 36
) (
  input  logic [3:0][WIDTH-1:0] word,
  input  logic [1:0]            carry_in,
  output logic [WIDTH-1:0]      sum,
  output logic [WIDTH-1:0]      carry
);

  logic [WIDTH-1:0] first_sum;
  logic [WIDTH-1:0] first_carry;

  // Add three words without carrying, then the fourth. Each carry word has bit 0 free, where one
  // carry_in bit is placed.
  assign first_sum = word[0] ^ word[1] ^ word[2];
  assign first_carry = {(word[0][WIDTH-2:0] & word[1][WIDTH-2:0]) | (word[0][WIDTH-2:0] & word[2][WIDTH-2:0])
                        | (word[1][WIDTH-2:0] & word[2][WIDTH-2:0]), carry_in[0]};

  assign sum = first_sum ^ first_carry ^ word[3];
  assign carry = {(first_sum[WIDTH-2:0] & first_carry[WIDTH-2:0]) | (first_sum[WIDTH-2:0] & word[3][WIDTH-2:0])
                  | (first_carry[WIDTH-2:0] & word[3][WIDTH-2:0]), carry_in[1]};

endmodule
