// Clock gate for the proofs: the clock passes ungated
module bm_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  assign clk_o = clk_i;

  logic unused_enable;
  assign unused_enable = enable_i ^ test_enable_i;

endmodule
