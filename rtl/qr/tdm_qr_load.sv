// QR channel load and column scaling

module tdm_qr_load
  import tdm_pkg::*;
#(
  localparam int unsigned ANT_W = $clog2(NUM_ANT),
  localparam int unsigned PAIR_W = $clog2(MAX_LAYERS / 2)
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       start,
  input  logic                       clear,
  input  logic [     CH_ENTRY_W-1:0] entry,
  input  logic [        LAYER_W-1:0] layers,
  input  tdm_mod_e [MAX_LAYERS-1:0]  mods,
  tdm_chan_rd_if.requester           chan_rd,
  output logic                       word_valid,
  output logic [          ANT_W-1:0] word_antenna,
  output logic [         PAIR_W-1:0] word_pair,
  output tdm_cval_t [1:0]            word_data,
  output logic                       nvar_valid,
  output logic [         NVAR_W-1:0] nvar,
  output logic                       parity_error,
  output logic                       done,
  output logic                       idle
);

  localparam int unsigned WORDS = CH_BEATS;
  localparam int unsigned INDEX_W = $clog2(WORDS + 1);
  localparam int unsigned NVAR_ADDR = CH_BEATS - 1;
  localparam int unsigned OUTSTANDING_W = INDEX_W + 1;
  localparam int unsigned PROD_W = IN_W + 17;
  localparam int unsigned SCALE_SHIFT = 14;
  localparam int unsigned FACTOR_W = 16;
  localparam int unsigned PRODUCTS = 4;
  localparam logic signed [PROD_W-1:0] SCALE_ROUND = PROD_W'(1 << (SCALE_SHIFT - 1));

  typedef logic signed [PROD_W-1:0] product_t;

  // Products kept as a sum and a carry word, added at PROD_W bits in the next stage
  typedef struct packed {
    logic [PROD_W-1:0] sum;
    logic [PROD_W-1:0] carry;
  } save_t;

  function automatic product_t join_parts(input save_t parts);
    return product_t'(parts.sum + parts.carry);
  endfunction

  // The noise variance is read first so that its square root overlaps the matrix
  function automatic logic [CH_ADDR_W-1:0] word_address(input logic [INDEX_W-1:0] index);
    return (index == '0) ? CH_ADDR_W'(NVAR_ADDR) : CH_ADDR_W'(index - 1'b1);
  endfunction

  logic issuing;
  logic stopping;
  logic receiving;
  logic [INDEX_W-1:0] issue_index;
  logic [INDEX_W-1:0] receive_index;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic granted;
  logic returned;
  logic [CH_ADDR_W-1:0] receive_address;

  assign chan_rd.req = issuing;
  assign chan_rd.addr = word_address(issue_index);
  assign granted = issuing && chan_rd.gnt;
  assign returned = chan_rd.rvalid;
  assign receive_address = word_address(receive_index);

  // Requests, held until granted even when the load is abandoned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      stopping <= 1'b0;
      issue_index <= '0;
    end else if (start) begin
      issuing <= 1'b1;
      stopping <= 1'b0;
      issue_index <= '0;
    end else begin
      if (granted) begin
        issue_index <= issue_index + 1'b1;
      end
      if (granted && (issue_index == INDEX_W'(WORDS - 1) || stopping || clear)) begin
        issuing <= 1'b0;
      end
      stopping <= issuing && !granted && (stopping || clear);
    end
  end

  // Entry of the request
  logic [CH_ENTRY_W-1:0] entry_reg;

  always_ff @(posedge clk) begin
    if (start) begin
      entry_reg <= entry;
    end
  end

  assign chan_rd.entry = entry_reg;

  // Count the words in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(granted) - OUTSTANDING_W'(returned);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      receiving <= 1'b0;
      receive_index <= '0;
    end else if (start) begin
      receiving <= 1'b1;
      receive_index <= '0;
    end else if (clear) begin
      receiving <= 1'b0;
    end else if (returned && receiving) begin
      receive_index <= receive_index + 1'b1;
      if (receive_index == INDEX_W'(WORDS - 1)) begin
        receiving <= 1'b0;
      end
    end
  end

  // Register each word with its scales
  logic accept;
  logic hold_valid;
  logic hold_last;
  logic [ANT_W-1:0] hold_antenna;
  logic [PAIR_W-1:0] hold_pair;
  logic [1:0] hold_used;
  tdm_c16_t [1:0] hold_sample;
  logic [1:0][15:0] hold_factor;
  logic [LAYER_W-1:0] layers_reg;
  tdm_mod_e [MAX_LAYERS-1:0] mods_reg;
  logic [1:0][15:0] factor;
  tdm_c16_t [1:0] sample;
  logic [PAIR_W-1:0] pair;

  always_ff @(posedge clk) begin
    if (start) begin
      layers_reg <= layers;
      mods_reg <= mods;
    end
  end

  assign accept = returned && receiving && !clear;
  assign sample = chan_rd.rdata;
  assign pair = receive_address[PAIR_W-1:0];

  // Look up the scales of the next word ahead, so that they wait in a register with the word. The
  // scales are read from the registered modulations alone, to keep the start of a PRB off this path.
  // The first word of a load is the noise variance, which takes no scale, and every later word
  // arrives at least a cycle after the modulations are registered. The clear is left out too, because
  // no word is accepted after it until the next start.
  logic [INDEX_W-1:0] next_index;
  logic [PAIR_W-1:0] next_pair;

  assign next_index = (returned && receiving) ? receive_index + 1'b1 : receive_index;
  assign next_pair = word_address(next_index)[PAIR_W-1:0];

  always_ff @(posedge clk) begin
    factor[0] <= mod_scale(mods_reg[2*next_pair]);
    factor[1] <= mod_scale(mods_reg[2*next_pair+1]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_valid <= 1'b0;
      hold_last <= 1'b0;
      nvar_valid <= 1'b0;
      parity_error <= 1'b0;
    end else begin
      hold_valid <= accept && receive_address != CH_ADDR_W'(NVAR_ADDR);
      hold_last <= accept && receive_index == INDEX_W'(WORDS - 1);
      nvar_valid <= accept && receive_address == CH_ADDR_W'(NVAR_ADDR);
      parity_error <= accept && chan_rd.perr;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      hold_antenna <= receive_address[PAIR_W+:ANT_W];
      hold_pair <= pair;
      hold_used[0] <= {1'b0, pair, 1'b0} < (PAIR_W + 2)'(layers_reg);
      hold_used[1] <= {1'b0, pair, 1'b1} < (PAIR_W + 2)'(layers_reg);
      hold_sample <= sample;
      hold_factor <= factor;
      if (receive_address == CH_ADDR_W'(NVAR_ADDR)) begin
        nvar <= chan_rd.rdata[NVAR_W-1:0];
      end
    end
  end

  // Multiply by the layer scale, the scale taken as a signed operand one bit wider
  logic scale_valid;
  logic scale_last;
  logic [ANT_W-1:0] scale_antenna;
  logic [PAIR_W-1:0] scale_pair;
  logic [1:0] scale_used;
  logic [PRODUCTS-1:0][IN_W-1:0] scale_first;
  save_t [PRODUCTS-1:0] scale_product;
  save_t [PRODUCTS-1:0] scale_part;

  assign scale_first = hold_sample;

  for (genvar term = 0; term < PRODUCTS; term++) begin : g_product
    tdm_qr_product #(
      .FIRST_W (IN_W),
      .SECOND_W(FACTOR_W + 1),
      .SUM_W   (PROD_W)
    ) u_product (
      .first (scale_first[term]),
      .second({1'b0, hold_factor[term/2]}),
      .sum   (scale_product[term].sum),
      .carry (scale_product[term].carry)
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      scale_valid <= 1'b0;
      scale_last <= 1'b0;
    end else begin
      scale_valid <= hold_valid;
      scale_last <= hold_last;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid) begin
      scale_antenna <= hold_antenna;
      scale_pair <= hold_pair;
      scale_used <= hold_used;
    end
    scale_part <= scale_product;
  end

  // Round and clear the unused layers. No saturation is needed, because |h| c stays below 92,683.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      word_valid <= 1'b0;
      done <= 1'b0;
    end else begin
      word_valid <= scale_valid;
      done <= scale_last;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      word_antenna <= scale_antenna;
      word_pair <= scale_pair;
      for (int part = 0; part < 2; part++) begin
        if (scale_used[part]) begin
          word_data[part].re <= VAL_W'((join_parts(scale_part[2*part]) + SCALE_ROUND) >>> SCALE_SHIFT);
          word_data[part].im <= VAL_W'((join_parts(scale_part[2*part+1]) + SCALE_ROUND) >>> SCALE_SHIFT);
        end else begin
          word_data[part] <= '0;
        end
      end
    end
  end

  assign idle = !issuing && (outstanding == '0);

endmodule
