// MAC engine port bundle
// The classes drive and read these through a virtual interface, which lint does not follow.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface mac_engine_if (
    input logic clk
);
  import bm_pkg::*;

  int unsigned cycle;
  logic rst_n;

  logic key_load;
  aes_key_t key;
  logic zeroize;
  logic key_ready;

  logic open_valid;
  chk_slot_t open_slot;
  logic mask_valid;
  mac_chk_req_t mask;
  logic mask_ready;
  logic tag_valid;
  chk_slot_t tag_slot;
  tag_t tag;
  logic rbeat_valid;
  chk_slot_t rbeat_slot;
  logic [BEAT_W-1:0] rbeat_index;
  block_t rbeat_data;
  logic result_valid;
  chk_slot_t result_slot;
  logic result_match;

  logic gen_valid;
  mac_gen_beat_t gen_beat;
  logic gen_ready;
  logic rsp_valid;
  mac_gen_rsp_t rsp;

  logic hold;
  logic busy;
endinterface
