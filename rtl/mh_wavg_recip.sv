module mh_wavg_recip
  import mh_pkg::*;
  import mh_wavg_table_pkg::*;
(
    input logic clk,

    input  logic [   RECIP_IN_W-1:0] value,
    output logic [      RECIP_W-1:0] recip,
    output logic [RECIP_ZEROS_W-1:0] zeros
);

  localparam int PRODUCT_W = RECIP_MANT_W + RECIP_SEED_W;
  localparam int ERROR_W = PRODUCT_W - 15;
  localparam int SCALED_W = RECIP_SEED_W + ERROR_W;
  localparam int MANT_LOW = RECIP_IN_W - RECIP_MANT_W;
  localparam int FRACTION_W = RECIP_MANT_W - 1;

  function automatic logic [RECIP_ZEROS_W-1:0] leading_zeros(logic [RECIP_IN_W-1:0] word);
    for (int bit_index = RECIP_IN_W - 1; bit_index >= 0; bit_index--) begin
      if (word[bit_index]) return RECIP_ZEROS_W'(RECIP_IN_W - 1 - bit_index);
    end
    return RECIP_ZEROS_W'(RECIP_IN_W);
  endfunction

  // normalize
  logic [RECIP_ZEROS_W-1:0] norm_zeros;
  logic [RECIP_MANT_W-1:0] norm_mant;
  logic [RECIP_IN_W-1:0] shifted;

  assign shifted = value << leading_zeros(value);

  always_ff @(posedge clk) begin
    norm_zeros <= leading_zeros(value);
    norm_mant  <= RECIP_MANT_W'(shifted >> MANT_LOW);
  end

  // seed
  logic [RECIP_ZEROS_W-1:0] seed_zeros;
  logic [ RECIP_MANT_W-1:0] seed_mant;
  logic [ RECIP_SEED_W-1:0] seed;

  always_ff @(posedge clk) begin
    seed_zeros <= norm_zeros;
    seed_mant <= norm_mant;
    seed <= RECIP_SEED[norm_mant[FRACTION_W-1-:RECIP_SEED_INDEX_W]];
  end

  // newton step, y = y0 (2 - m y0)
  logic [RECIP_ZEROS_W-1:0] product_zeros;
  logic [RECIP_SEED_W-1:0] product_seed;
  logic [PRODUCT_W-1:0] product;

  always_ff @(posedge clk) begin
    product_zeros <= seed_zeros;
    product_seed <= seed;
    product <= seed_mant * seed;
  end

  logic [RECIP_ZEROS_W-1:0] error_zeros;
  logic [RECIP_SEED_W-1:0] error_seed;
  logic [ERROR_W-1:0] error;
  logic [PRODUCT_W:0] two_minus;

  // the product is always below 2^33, so the difference is positive
  assign two_minus = {1'b1, PRODUCT_W'(0)} - {1'b0, product};

  always_ff @(posedge clk) begin
    error_zeros <= product_zeros;
    error_seed <= product_seed;
    error <= ERROR_W'(two_minus >> 16);
  end

  logic [SCALED_W-1:0] scaled;

  assign scaled = error_seed * error;

  always_ff @(posedge clk) begin
    zeros <= error_zeros;
    recip <= RECIP_W'(scaled >> 16);
  end

endmodule
