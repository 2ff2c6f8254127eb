// Behavioural core of the ASAP7 fakeram macros
module bm_fakeram_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory_q[DEPTH];

  // rd_out changes only on a read, so a write leaves the last read data in place
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
      end else begin
        rd_out <= memory_q[addr_in];
      end
    end
  end

endmodule
