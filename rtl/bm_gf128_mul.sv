// Two-stage GF(2^128) multiplier in GCM bit order.
// Blocks are held as AES holds them, so GCM bit 0 (the coefficient of x^0) is bit 127. The first
// stage forms the 255-bit carry-less product by Karatsuba and registers it, and the second
// reduces it modulo x^128 + x^7 + x^2 + x + 1 without another register, so the product is valid
// in the cycle after the operands.
module bm_gf128_mul (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  logic [127:0] a_i,
    input  logic [127:0] b_i,
    input  logic         clear_i,
    output logic         valid_o,
    output logic [127:0] product_o
);

  localparam int unsigned WIDTH = 128;
  localparam int unsigned WIDE_W = 2 * WIDTH - 1;
  localparam int unsigned FOLD_W = WIDTH + 6;

  // Carry-less products, bit i the coefficient of x^i. Four levels of Karatsuba over 8-bit
  // schoolbook products take about two thirds of the area of the plain 128 x 128 product.
  function automatic logic [14:0] clmul8(logic [7:0] a, logic [7:0] b);
    logic [14:0] product;
    product = '0;
    for (int i = 0; i < 8; i++) begin
      product ^= (15'(a) << i) & {15{b[i]}};
    end
    return product;
  endfunction

  function automatic logic [30:0] clmul16(logic [15:0] a, logic [15:0] b);
    logic [14:0] low;
    logic [14:0] high;
    logic [14:0] middle;
    low = clmul8(a[7:0], b[7:0]);
    high = clmul8(a[15:8], b[15:8]);
    middle = clmul8(a[7:0] ^ a[15:8], b[7:0] ^ b[15:8]) ^ low ^ high;
    return (31'(high) << 16) ^ (31'(middle) << 8) ^ 31'(low);
  endfunction

  function automatic logic [62:0] clmul32(logic [31:0] a, logic [31:0] b);
    logic [30:0] low;
    logic [30:0] high;
    logic [30:0] middle;
    low = clmul16(a[15:0], b[15:0]);
    high = clmul16(a[31:16], b[31:16]);
    middle = clmul16(a[15:0] ^ a[31:16], b[15:0] ^ b[31:16]) ^ low ^ high;
    return (63'(high) << 32) ^ (63'(middle) << 16) ^ 63'(low);
  endfunction

  function automatic logic [126:0] clmul64(logic [63:0] a, logic [63:0] b);
    logic [62:0] low;
    logic [62:0] high;
    logic [62:0] middle;
    low = clmul32(a[31:0], b[31:0]);
    high = clmul32(a[63:32], b[63:32]);
    middle = clmul32(a[31:0] ^ a[63:32], b[31:0] ^ b[63:32]) ^ low ^ high;
    return (127'(high) << 64) ^ (127'(middle) << 32) ^ 127'(low);
  endfunction

  function automatic logic [WIDE_W-1:0] clmul128(logic [WIDTH-1:0] a, logic [WIDTH-1:0] b);
    logic [126:0] low;
    logic [126:0] high;
    logic [126:0] middle;
    low = clmul64(a[63:0], b[63:0]);
    high = clmul64(a[127:64], b[127:64]);
    middle = clmul64(a[63:0] ^ a[127:64], b[63:0] ^ b[127:64]) ^ low ^ high;
    return (WIDE_W'(high) << 128) ^ (WIDE_W'(middle) << 64) ^ WIDE_W'(low);
  endfunction

  function automatic logic [WIDTH-1:0] reflect(logic [WIDTH-1:0] value);
    logic [WIDTH-1:0] reflected;
    for (int i = 0; i < WIDTH; i++) begin
      reflected[i] = value[WIDTH-1-i];
    end
    return reflected;
  endfunction

  // x^128 folds onto x^7 + x^2 + x + 1, and the six bits that the first fold pushes past x^127
  // fold a second time.
  function automatic logic [WIDTH-1:0] reduce(logic [WIDE_W-1:0] wide);
    logic [FOLD_W-1:0] high;
    logic [FOLD_W-1:0] fold;
    logic [ WIDTH-1:0] over;
    high = FOLD_W'(wide[WIDE_W-1:WIDTH]);
    fold = high ^ (high << 1) ^ (high << 2) ^ (high << 7);
    over = WIDTH'(fold[FOLD_W-1:WIDTH]);
    return wide[WIDTH-1:0] ^ fold[WIDTH-1:0] ^ over ^ (over << 1) ^ (over << 2) ^ (over << 7);
  endfunction

  logic valid_q;
  logic [WIDE_W-1:0] wide_q;

  // Stage 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (valid_i || valid_q || clear_i) begin
      valid_q <= valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      wide_q <= '0;
    end else if (valid_i) begin
      wide_q <= clmul128(reflect(a_i), reflect(b_i));
    end
  end

  // Stage 2
  assign valid_o   = valid_q;
  assign product_o = reflect(reduce(wide_q));

endmodule
