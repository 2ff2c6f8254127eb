// AXI4 bundle shared by the upstream master and the memory model
// Lint cannot see the classes that drive and read these signals through virtual interfaces.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface bm_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  logic         awvalid;
  logic         awready;
  logic [  7:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [  3:0] awqos;

  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;

  logic         bvalid;
  logic         bready;
  logic [  7:0] bid;
  logic [  1:0] bresp;

  logic         arvalid;
  logic         arready;
  logic [  7:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic [  3:0] arqos;

  logic         rvalid;
  logic         rready;
  logic [  7:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
endinterface
