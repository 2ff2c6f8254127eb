// Pad share and engine port bundle
// The classes drive and read these through a virtual interface, which lint does not follow.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface pad_share_if (
    input logic clk
);
  import bm_pkg::*;

  localparam int unsigned NUM_SOURCES = 2;

  int unsigned cycle;
  logic rst_n;
  logic key_load;
  aes_key_t key;
  logic zeroize;
  logic key_ready;

  // sources: tracker, then sequencer
  logic [NUM_SOURCES-1:0] req_valid;
  pad_req_t req[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] req_ready;

  logic rsp_valid;
  pad_rsp_t rsp;
  logic busy;
endinterface
