// AES forward S-box computed in the tower field GF(((2^2)^2)^2) instead of a 256-entry table.
// We map the byte into the tower basis, invert it there by reducing the GF(2^8) inverse to one
// GF(2^4) inverse, which in turn reduces to a GF(2^2) square, then map back and apply the affine
// transform. Zero has no inverse and comes out of the inversion as zero, as the S-box wants.
module bm_aes_sbox (
    input  logic [7:0] in_i,
    output logic [7:0] out_o
);

  // Tower field: GF(2^2) over x^2+x+1, GF(2^4) over y^2+y+PHI, GF(2^8) over z^2+z+LAMBDA
  localparam logic [1:0] PHI = 2'b10;
  localparam logic [3:0] LAMBDA = 4'b1000;

  // Bit maps, one row per output bit (row i gives bit i, its bit j picks input bit j).
  // ISO_MAP takes the AES polynomial basis to the tower basis and ISO_INV_MAP brings it back.
  localparam logic [7:0][7:0] ISO_MAP = {
    8'b10100000,
    8'b01111110,
    8'b01110010,
    8'b10100010,
    8'b11001010,
    8'b00100100,
    8'b11000010,
    8'b00000101
  };
  localparam logic [7:0][7:0] ISO_INV_MAP = {
    8'b11101110,
    8'b01111100,
    8'b01101110,
    8'b10100010,
    8'b00001010,
    8'b01101010,
    8'b10010000,
    8'b01101011
  };
  localparam logic [7:0][7:0] AFFINE_MAP = {
    8'b11111000,
    8'b01111100,
    8'b00111110,
    8'b00011111,
    8'b10001111,
    8'b11000111,
    8'b11100011,
    8'b11110001
  };
  localparam logic [7:0] AFFINE_CONST = 8'h63;

  function automatic logic [7:0] map_bits(logic [7:0][7:0] matrix, logic [7:0] value);
    logic [7:0] result;
    for (int i = 0; i < 8; i++) begin
      result[i] = ^(matrix[i] & value);
    end
    return result;
  endfunction

  // GF(2^2)
  function automatic logic [1:0] gf4_mul(logic [1:0] a, logic [1:0] b);
    logic high_product;
    high_product = a[1] & b[1];
    return {high_product ^ (a[1] & b[0]) ^ (a[0] & b[1]), high_product ^ (a[0] & b[0])};
  endfunction

  // Squaring is also the inverse in GF(2^2)
  function automatic logic [1:0] gf4_square(logic [1:0] a);
    return {a[1], a[1] ^ a[0]};
  endfunction

  // GF(2^4)
  function automatic logic [3:0] gf16_mul(logic [3:0] a, logic [3:0] b);
    logic [1:0] high_product;
    logic [1:0] low_product;
    logic [1:0] sum_product;
    high_product = gf4_mul(a[3:2], b[3:2]);
    low_product  = gf4_mul(a[1:0], b[1:0]);
    sum_product  = gf4_mul(a[3:2] ^ a[1:0], b[3:2] ^ b[1:0]);
    return {sum_product ^ low_product, gf4_mul(high_product, PHI) ^ low_product};
  endfunction

  function automatic logic [3:0] gf16_square(logic [3:0] a);
    logic [1:0] high_square;
    high_square = gf4_square(a[3:2]);
    return {high_square, gf4_mul(high_square, PHI) ^ gf4_square(a[1:0])};
  endfunction

  function automatic logic [3:0] gf16_inverse(logic [3:0] a);
    logic [1:0] norm;
    logic [1:0] norm_inverse;
    norm = gf4_mul(gf4_square(a[3:2]), PHI) ^ gf4_mul(a[3:2], a[1:0]) ^ gf4_square(a[1:0]);
    norm_inverse = gf4_square(norm);
    return {gf4_mul(a[3:2], norm_inverse), gf4_mul(a[3:2] ^ a[1:0], norm_inverse)};
  endfunction

  // GF(2^8) inversion
  logic [7:0] tower_in;
  logic [3:0] tower_high;
  logic [3:0] tower_low;
  logic [3:0] tower_high_term;
  logic [3:0] tower_cross_term;
  logic [3:0] tower_norm;
  logic [3:0] tower_norm_inverse;
  logic [7:0] tower_inverse;

  assign tower_in = map_bits(ISO_MAP, in_i);
  assign tower_high = tower_in[7:4];
  assign tower_low = tower_in[3:0];

  assign tower_high_term = gf16_mul(gf16_square(tower_high), LAMBDA);
  assign tower_cross_term = gf16_mul(tower_high, tower_low);
  assign tower_norm = tower_high_term ^ tower_cross_term ^ gf16_square(tower_low);
  assign tower_norm_inverse = gf16_inverse(tower_norm);

  assign tower_inverse = {
    gf16_mul(tower_high, tower_norm_inverse), gf16_mul(tower_high ^ tower_low, tower_norm_inverse)
  };

  // Back to the AES basis, then affine
  assign out_o = map_bits(AFFINE_MAP, map_bits(ISO_INV_MAP, tower_inverse)) ^ AFFINE_CONST;

endmodule
