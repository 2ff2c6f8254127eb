// Pad engine port bundle
// The classes drive and read these through a virtual interface, which lint does not follow.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface pad_engine_if (
    input logic clk
);
  import bm_pkg::*;

  logic rst_n;
  logic key_load;
  aes_key_t key;
  logic zeroize;
  logic key_ready;
  logic req_valid;
  pad_req_t req;
  logic req_ready;
  logic rsp_valid;
  pad_rsp_t rsp;
  logic busy;
endinterface
