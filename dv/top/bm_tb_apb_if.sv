// APB4 register bus of the top-level testbench
// Lint cannot see the classes that drive and read these signals through virtual interfaces.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface bm_tb_apb_if (
    input logic clk,
    input logic rst_n
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface
