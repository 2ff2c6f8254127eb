// Re-encryption sequencer testbench port bundle
// The classes drive and read these through a virtual interface, which lint does not follow.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface reenc_seq_if (
    input logic clk
);
  import bm_pkg::*;

  int unsigned cycle;
  logic rst_n;
  cfg_t cfg;
  logic zeroize;

  // keys
  logic key_load;
  aes_key_t enc_key;
  aes_key_t mac_key;
  logic engine_zeroize;
  logic pad_key_ready;
  logic mac_key_ready;

  // MAC check stalls
  logic open_ready;
  logic tag_ready;

  // tracker side
  logic ovf_valid;
  page_addr_t ovf_page;
  logic ovf_ready;
  logic page_busy;
  logic block_valid;
  page_addr_t block_page;

  // metadata cache
  logic cache_req_valid;
  meta_req_t cache_req;
  logic cache_req_ready;
  logic cache_rsp_valid;
  meta_rsp_t cache_rsp;

  // memory port
  logic ar_valid;
  eng_cmd_t ar;
  logic ar_ready;
  logic r_valid;
  eng_r_t r;
  logic aw_valid;
  eng_cmd_t aw;
  logic aw_ready;
  logic w_valid;
  eng_w_t w;
  logic w_ready;
  logic b_valid;
  eng_b_t b;
  logic mac_hold;

  // control side
  logic busy;
  logic fault_valid;
  fault_t fault;
  logic clock_enable;
  logic [NUM_REENC_SLOTS-1:0] slot_active;
endinterface
