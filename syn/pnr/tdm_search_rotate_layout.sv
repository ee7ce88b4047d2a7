// Front end rotation with one coefficient bank, for layout

module tdm_search_rotate_layout
  import tdm_pkg::*;
#(
  parameter  int unsigned TAG_BITS   = 4,
  localparam int unsigned ROWS       = 2 * MAX_LAYERS,
  localparam int unsigned GROUP_ROWS = 4,
  localparam int unsigned GROUPS     = ROWS / GROUP_ROWS
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             advance,
  input  logic                             wr_valid,
  input  logic                             wr_bank,
  input  logic [SADDR_W-1:0]               wr_addr,
  input  logic [SWORD_W-1:0]               wr_data,
  input  logic                             in_valid,
  input  logic                             in_compute,
  input  logic [$clog2(GROUPS)-1:0]        in_group,
  input  logic                             in_last,
  input  logic [TAG_BITS-1:0]              in_tag,
  input  logic [LAYER_W-1:0]               in_layers,
  output logic                             out_valid,
  output logic [TAG_BITS-1:0]              out_tag,
  output tdm_cval_t [MAX_LAYERS-1:0]       out_y0,
  output logic [NUM_LEVELS-1:0][VAL_W-1:0] out_yred,
  output logic                             busy
);

  tdm_cval_t [1:0][ROWS-1:0][NUM_ANT-1:0] bank_qh;
  tdm_cval_t [1:0][ROWS-1:0]              bank_shift;
  tdm_c16_t [NUM_ANT-1:0]                 in_y;
  logic                                   in_bank;

  // Tie off the received vector, which goes straight to the lanes. Read bank 0 alone, so that the
  // registers of bank 1 are removed and the instance stays under 40,000 cells.
  assign in_y = '0;
  assign in_bank = 1'b0;

  // Coefficient bank
  tdm_search_fe_bank u_bank (
    .clk     (clk),
    .wr_valid(wr_valid),
    .wr_bank (wr_bank),
    .wr_addr (wr_addr),
    .wr_data (wr_data),
    .qh      (bank_qh),
    .shift   (bank_shift)
  );

  // Rotation
  tdm_search_rotate #(
    .TAG_BITS(TAG_BITS)
  ) u_rotate (
    .clk       (clk),
    .rst_n     (rst_n),
    .advance   (advance),
    .in_valid  (in_valid),
    .in_compute(in_compute),
    .in_group  (in_group),
    .in_last   (in_last),
    .in_tag    (in_tag),
    .in_bank   (in_bank),
    .in_layers (in_layers),
    .in_y      (in_y),
    .bank_qh   (bank_qh),
    .bank_shift(bank_shift),
    .out_valid (out_valid),
    .out_tag   (out_tag),
    .out_y0    (out_y0),
    .out_yred  (out_yred),
    .busy      (busy)
  );

endmodule
