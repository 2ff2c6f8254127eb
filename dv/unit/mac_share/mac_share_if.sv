// MAC share and engine port bundle
// The classes drive and read these through a virtual interface, which lint does not follow.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface mac_share_if (
    input logic clk
);
  import bm_pkg::*;

  localparam int unsigned NUM_SOURCES = 3;

  int unsigned cycle;
  int unsigned gate_closed_after_result;
  logic rst_n;

  logic key_load;
  aes_key_t key;
  logic zeroize;
  logic key_ready;

  // generation sources: tracker, tree engine, sequencer
  logic [NUM_SOURCES-1:0] gen_valid;
  mac_gen_beat_t gen_beat[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] gen_ready;
  logic [NUM_SOURCES-1:0] rsp_valid;
  mac_gen_rsp_t rsp[NUM_SOURCES];

  // check sources: tracker, then sequencer
  logic trk_open_valid;
  chk_slot_t trk_open_slot;
  logic trk_mask_valid;
  mac_chk_req_t trk_mask;
  logic trk_mask_ready;
  logic trk_tag_valid;
  chk_slot_t trk_tag_slot;
  tag_t trk_tag;
  logic seq_open_valid;
  chk_slot_t seq_open_slot;
  logic seq_open_ready;
  logic seq_mask_valid;
  mac_chk_req_t seq_mask;
  logic seq_mask_ready;
  logic seq_tag_valid;
  chk_slot_t seq_tag_slot;
  tag_t seq_tag;
  logic seq_tag_ready;

  logic rbeat_valid;
  chk_slot_t rbeat_slot;
  logic [BEAT_W-1:0] rbeat_index;
  block_t rbeat_data;
  logic result_valid;
  chk_slot_t result_slot;
  logic result_match;

  logic hold;
  logic busy;
endinterface
