// Control unit port bundle
// The classes drive and read these through a virtual interface, which lint does not follow.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface ctrl_if (
    input logic clk
);
  import bm_pkg::*;

  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  logic key_valid;
  aes_key_t key_enc;
  aes_key_t key_mac;
  logic key_ack;

  logic fail;
  logic irq;

  cfg_t cfg;
  logic accept;
  logic trk_idle;
  logic eng_idle;
  logic flush;
  logic trk_wipe;
  logic trk_wiping;

  logic pad_key_load;
  aes_key_t pad_key;
  logic mac_key_load;
  aes_key_t mac_key;
  logic zeroize;
  logic pad_key_ready;
  logic mac_key_ready;

  logic [NUM_FAULT_SRCS-1:0] fault_valid;
  fault_t fault[NUM_FAULT_SRCS];
  logic [1:0] decrypted_lines;
  logic [1:0] validated_lines;
  logic [NUM_BUSY_SRCS-1:0] busy;
  logic fail_out;

  // Counter preset, carried out by the testbench module
  logic preset_request;
  logic [41:0] preset_decrypted;
  logic [41:0] preset_validated;
endinterface
