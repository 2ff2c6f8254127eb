// Key manager port, fail input and interrupt of the top-level testbench
// Lint cannot see the classes that drive and read these signals through virtual interfaces.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface bm_tb_key_if (
    input logic clk,
    input logic rst_n
);
  logic         key_valid;
  logic [127:0] key_enc;
  logic [127:0] key_mac;
  logic         key_ack;
  logic         fail;
  logic         irq;
endinterface
