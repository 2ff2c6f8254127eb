// Formal stand-in for the two-port RAM: read data is free and nothing is stored
module bm_ram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 128
) (
    input  logic                     clk_i,
    input  logic                     read_enable_i,
    input  logic [$clog2(DEPTH)-1:0] read_addr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     write_enable_i,
    input  logic [$clog2(DEPTH)-1:0] write_addr_i,
    input  logic [        WIDTH-1:0] wdata_i
);

  // The harness script drives this wire from a free value on every cycle
  logic [WIDTH-1:0] free_data;

  assign rdata_o = free_data;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, read_enable_i, read_addr_i, write_enable_i, write_addr_i,
                           wdata_i};

endmodule
