// Metadata cache unit testbench signals
interface meta_cache_if (
    input logic clk
);
  import bm_pkg::*;

  logic rst_n;
  logic [NUM_META_CLIENTS-1:0] req_valid;
  meta_req_t req[NUM_META_CLIENTS];
  logic [NUM_META_CLIENTS-1:0] req_ready;
  logic [NUM_META_CLIENTS-1:0] rsp_valid;
  meta_rsp_t rsp[NUM_META_CLIENTS];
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
  logic flush;
  logic fail;
  logic idle;
  logic fault_valid;
  fault_t fault;
  logic verify_valid;
  line_addr_t verify_line;
  logic [2:0] verify_mshr;
  logic verify_ready;
  logic tree_fill_valid;
  eng_r_t tree_fill;
  logic tree_fill_ready;
  logic update_valid;
  line_addr_t update_line;
  logic [TREE_LEVEL_W-1:0] update_level;
  logic [EVICT_ENTRY_W-1:0] update_entry;
  logic update_ready;
  logic line_valid;
  logic [AXI_DATA_W-1:0] line_data;
  logic update_done;
  logic [EVICT_ENTRY_W-1:0] update_done_entry;
  logic update_keep;
  logic [META_PIN_SLOTS-1:0] held;
  logic evict_free;
endinterface
