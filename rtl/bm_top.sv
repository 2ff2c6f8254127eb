// Blida-MEE top level. The request tracker owns the upstream AXI port and steers every protected
// line through the counter manager, the pad engine and the MAC engine. The metadata cache holds
// counter blocks and MAC lines and fills counter blocks only through the tree engine's walks. The
// sequencer re-encrypts a page on minor overflow, and the memory port merges all of their traffic
// onto the downstream AXI port. Control holds the registers, the keys and the mode.
module bm_top
  import bm_pkg::*;
#(
    parameter int unsigned META_CACHE_KB = 16,
    parameter int unsigned NUM_READ_TRACKERS = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Upstream AXI4 slave
    input  logic         s_axi_awvalid_i,
    output logic         s_axi_awready_o,
    input  logic [  5:0] s_axi_awid_i,
    input  logic [ 39:0] s_axi_awaddr_i,
    input  logic [  7:0] s_axi_awlen_i,
    input  logic [  2:0] s_axi_awsize_i,
    input  logic [  1:0] s_axi_awburst_i,
    input  logic         s_axi_awlock_i,
    input  logic [  3:0] s_axi_awcache_i,
    input  logic [  2:0] s_axi_awprot_i,
    input  logic [  3:0] s_axi_awqos_i,
    input  logic         s_axi_wvalid_i,
    output logic         s_axi_wready_o,
    input  logic [127:0] s_axi_wdata_i,
    input  logic [ 15:0] s_axi_wstrb_i,
    input  logic         s_axi_wlast_i,
    output logic         s_axi_bvalid_o,
    input  logic         s_axi_bready_i,
    output logic [  5:0] s_axi_bid_o,
    output logic [  1:0] s_axi_bresp_o,
    input  logic         s_axi_arvalid_i,
    output logic         s_axi_arready_o,
    input  logic [  5:0] s_axi_arid_i,
    input  logic [ 39:0] s_axi_araddr_i,
    input  logic [  7:0] s_axi_arlen_i,
    input  logic [  2:0] s_axi_arsize_i,
    input  logic [  1:0] s_axi_arburst_i,
    input  logic         s_axi_arlock_i,
    input  logic [  3:0] s_axi_arcache_i,
    input  logic [  2:0] s_axi_arprot_i,
    input  logic [  3:0] s_axi_arqos_i,
    output logic         s_axi_rvalid_o,
    input  logic         s_axi_rready_i,
    output logic [  5:0] s_axi_rid_o,
    output logic [127:0] s_axi_rdata_o,
    output logic [  1:0] s_axi_rresp_o,
    output logic         s_axi_rlast_o,

    // Downstream AXI4 master
    output logic         m_axi_awvalid_o,
    input  logic         m_axi_awready_i,
    output logic [  7:0] m_axi_awid_o,
    output logic [ 39:0] m_axi_awaddr_o,
    output logic [  7:0] m_axi_awlen_o,
    output logic [  2:0] m_axi_awsize_o,
    output logic [  1:0] m_axi_awburst_o,
    output logic         m_axi_awlock_o,
    output logic [  3:0] m_axi_awcache_o,
    output logic [  2:0] m_axi_awprot_o,
    output logic [  3:0] m_axi_awqos_o,
    output logic         m_axi_wvalid_o,
    input  logic         m_axi_wready_i,
    output logic [127:0] m_axi_wdata_o,
    output logic [ 15:0] m_axi_wstrb_o,
    output logic         m_axi_wlast_o,
    input  logic         m_axi_bvalid_i,
    output logic         m_axi_bready_o,
    input  logic [  7:0] m_axi_bid_i,
    input  logic [  1:0] m_axi_bresp_i,
    output logic         m_axi_arvalid_o,
    input  logic         m_axi_arready_i,
    output logic [  7:0] m_axi_arid_o,
    output logic [ 39:0] m_axi_araddr_o,
    output logic [  7:0] m_axi_arlen_o,
    output logic [  2:0] m_axi_arsize_o,
    output logic [  1:0] m_axi_arburst_o,
    output logic         m_axi_arlock_o,
    output logic [  3:0] m_axi_arcache_o,
    output logic [  2:0] m_axi_arprot_o,
    output logic [  3:0] m_axi_arqos_o,
    input  logic         m_axi_rvalid_i,
    output logic         m_axi_rready_o,
    input  logic [  7:0] m_axi_rid_i,
    input  logic [127:0] m_axi_rdata_i,
    input  logic [  1:0] m_axi_rresp_i,
    input  logic         m_axi_rlast_i,

    // APB4 registers
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // Key manager
    input  logic         key_valid_i,
    input  logic [127:0] key_enc_i,
    input  logic [127:0] key_mac_i,
    output logic         key_ack_o,

    // Security monitor and interrupt
    input  logic fail_i,
    output logic irq_o
);

  // Reset release
  logic rst_n;

  // Control
  cfg_t ctrl_cfg;
  logic ctrl_trk_accept;
  logic trk_ctrl_idle;
  logic eng_ctrl_idle;
  logic ctrl_flush;
  logic ctrl_trk_wipe;
  logic trk_ctrl_wiping;
  logic ctrl_pad_key_load;
  aes_key_t ctrl_pad_key;
  logic ctrl_mac_key_load;
  aes_key_t ctrl_mac_key;
  logic ctrl_zeroize;
  logic pad_ctrl_key_ready;
  logic mac_ctrl_key_ready;
  logic [NUM_FAULT_SRCS-1:0] src_ctrl_fault_valid;
  fault_t src_ctrl_fault[NUM_FAULT_SRCS];
  logic trk_ctrl_fault_valid;
  fault_t trk_ctrl_fault;
  logic [1:0] trk_ctrl_decrypted_lines;
  logic [1:0] src_ctrl_validated_lines;
  logic [NUM_BUSY_SRCS-1:0] unit_ctrl_busy;

  // Counter manager
  logic trk_ctr_valid;
  ctr_req_t trk_ctr_req;
  logic ctr_trk_ready;
  logic ctr_trk_valid;
  ctr_rsp_t ctr_trk_rsp;
  logic ctr_ctrl_busy;

  // Pad engine
  logic trk_pad_valid;
  pad_req_t trk_pad_req;
  logic pad_trk_ready;
  logic pad_rsp_valid;
  pad_rsp_t pad_rsp;
  logic pad_ctrl_busy;

  // MAC engine
  logic trk_mac_open_valid;
  chk_slot_t trk_mac_open_slot;
  logic trk_mac_mask_valid;
  mac_chk_req_t trk_mac_mask;
  logic mac_trk_mask_ready;
  logic trk_mac_tag_valid;
  chk_slot_t trk_mac_tag_slot;
  tag_t trk_mac_tag;
  logic mac_trk_result_valid;
  chk_slot_t mac_trk_result_slot;
  logic mac_trk_result_match;
  logic trk_mac_gen_valid;
  mac_gen_beat_t trk_mac_gen_beat;
  logic mac_trk_gen_ready;
  logic mac_trk_gen_valid;
  mac_gen_rsp_t mac_trk_gen_rsp;
  logic mac_mem_rready_hold;
  logic mac_ctrl_busy;

  // Metadata cache clients
  logic [NUM_META_CLIENTS-1:0] cli_cache_req_valid;
  meta_req_t cli_cache_req[NUM_META_CLIENTS];
  logic [NUM_META_CLIENTS-1:0] cache_cli_req_ready;
  logic [NUM_META_CLIENTS-1:0] cache_cli_rsp_valid;
  meta_rsp_t cache_cli_rsp[NUM_META_CLIENTS];
  logic cache_ctrl_idle;
  logic cache_ctrl_fault_valid;
  fault_t cache_ctrl_fault;

  // Memory port, tracker side
  logic trk_mem_ar_valid;
  dn_ar_t trk_mem_ar;
  logic mem_trk_ar_ready;
  logic mem_trk_ar_shown;
  logic mem_data_r_valid;
  dn_r_t mem_data_r;
  logic trk_mem_pass_rready;
  logic trk_mem_aw_valid;
  dn_aw_t trk_mem_aw;
  logic mem_trk_aw_ready;
  logic trk_mem_w_valid;
  dn_w_t trk_mem_w;
  logic mem_trk_w_ready;
  logic mem_trk_b_valid;
  dn_b_t mem_trk_b;

  // Memory port, engine side
  logic [NUM_ENG_SRCS-1:0] eng_mem_ar_valid;
  eng_cmd_t eng_mem_ar[NUM_ENG_SRCS];
  logic [NUM_ENG_SRCS-1:0] mem_eng_ar_ready;
  logic [NUM_ENG_SRCS-1:0] mem_eng_r_valid;
  eng_r_t mem_eng_r;
  logic [NUM_ENG_SRCS-1:0] eng_mem_aw_valid;
  eng_cmd_t eng_mem_aw[NUM_ENG_SRCS];
  logic [NUM_ENG_SRCS-1:0] mem_eng_aw_ready;
  logic [NUM_ENG_SRCS-1:0] eng_mem_w_valid;
  eng_w_t eng_mem_w[NUM_ENG_SRCS];
  logic [NUM_ENG_SRCS-1:0] mem_eng_w_ready;
  logic [NUM_ENG_SRCS-1:0] mem_eng_b_valid;
  eng_b_t mem_eng_b;
  logic mem_ctrl_eng_idle;

  // Engine sharing
  logic pad_req_valid;
  pad_req_t pad_req;
  logic pad_req_ready;
  logic mac_gen_beat_valid;
  mac_gen_beat_t mac_gen_beat;
  logic mac_gen_beat_ready;
  logic mac_gen_valid;
  mac_gen_rsp_t mac_gen_rsp;
  logic chk_mac_open_valid;
  chk_slot_t chk_mac_open_slot;
  logic chk_mac_mask_valid;
  mac_chk_req_t chk_mac_mask;
  logic mac_chk_mask_ready;
  logic chk_mac_tag_valid;
  chk_slot_t chk_mac_tag_slot;
  tag_t chk_mac_tag;
  logic mac_rbeat_valid;
  chk_slot_t mac_rbeat_slot;

  // Tree engine
  logic tree_ctrl_busy;
  logic tree_ctrl_fault_valid;
  fault_t tree_ctrl_fault;
  logic tree_mac_gen_valid;
  mac_gen_beat_t tree_mac_gen_beat;
  logic mac_tree_gen_ready;
  logic mac_tree_gen_valid;
  mac_gen_rsp_t mac_tree_gen_rsp;
  logic cache_tree_verify_valid;
  line_addr_t cache_tree_verify_line;
  logic [2:0] cache_tree_verify_mshr;
  logic tree_cache_verify_ready;
  logic tree_cache_fill_valid;
  eng_r_t tree_cache_fill;
  logic cache_tree_fill_ready;
  logic cache_tree_update_valid;
  line_addr_t cache_tree_update_line;
  logic [TREE_LEVEL_W-1:0] cache_tree_update_level;
  logic [EVICT_ENTRY_W-1:0] cache_tree_update_entry;
  logic [EVICT_ENTRY_W-1:0] tree_cache_update_entry;
  logic cache_tree_evict_free;
  logic tree_cache_verify_pass;
  logic [2:0] tree_cache_verify_pass_mshr;
  logic tree_cache_update_pass;
  logic [EVICT_ENTRY_W-1:0] tree_cache_update_pass_entry;
  logic tree_cache_walk_release;
  logic [NUM_MSHRS-1:0] cache_tree_verify_wait;
  line_addr_t [NUM_MSHRS-1:0] cache_tree_verify_wait_line;
  logic [NUM_EVICT_ENTRIES-1:0] cache_tree_update_wait;
  line_addr_t [NUM_EVICT_ENTRIES-1:0] cache_tree_update_wait_line;
  logic [NUM_EVICT_ENTRIES-1:0][TREE_LEVEL_W-1:0] cache_tree_update_wait_level;
  logic tree_cache_verify_prefer_valid;
  logic [2:0] tree_cache_verify_prefer_mshr;
  logic [NUM_EVICT_ENTRIES-1:0] tree_cache_update_prefer;
  logic tree_cache_update_hold;
  logic [1:0] tree_cache_update_slot;
  logic [META_PIN_SLOTS-1:0] cache_tree_held;
  logic [META_PIN_SLOTS-1:0] tree_cache_slot_release;
  logic tree_cache_update_ready;
  logic cache_tree_line_valid;
  logic [AXI_DATA_W-1:0] cache_tree_line_data;
  logic tree_cache_update_done;
  logic tree_cache_update_drop;

  // Re-encryption sequencer
  logic seq_ctrl_busy;
  logic seq_ctrl_fault_valid;
  fault_t seq_ctrl_fault;
  logic trk_seq_ovf_valid;
  page_addr_t trk_seq_ovf_page;
  logic seq_trk_ovf_ready;
  logic seq_trk_block_valid;
  page_addr_t seq_trk_block_page;
  logic trk_seq_page_busy;
  logic seq_pad_valid;
  pad_req_t seq_pad_req;
  logic pad_seq_ready;
  logic seq_mac_open_valid;
  chk_slot_t seq_mac_open_slot;
  logic mac_seq_open_ready;
  logic seq_mac_mask_valid;
  mac_chk_req_t seq_mac_mask;
  logic mac_seq_mask_ready;
  logic seq_mac_tag_valid;
  chk_slot_t seq_mac_tag_slot;
  tag_t seq_mac_tag;
  logic mac_seq_tag_ready;
  logic seq_mac_gen_valid;
  mac_gen_beat_t seq_mac_gen_beat;
  logic mac_seq_gen_ready;
  logic mac_seq_gen_valid;
  mac_gen_rsp_t mac_seq_gen_rsp;

  bm_ctrl u_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .key_valid_i         (key_valid_i),
      .key_enc_i           (key_enc_i),
      .key_mac_i           (key_mac_i),
      .key_ack_o           (key_ack_o),
      .fail_i              (fail_i),
      .irq_o               (irq_o),
      .ctrl_cfg_o          (ctrl_cfg),
      .ctrl_trk_accept_o   (ctrl_trk_accept),
      .trk_ctrl_idle_i     (trk_ctrl_idle),
      .eng_ctrl_idle_i     (eng_ctrl_idle),
      .ctrl_flush_o        (ctrl_flush),
      .ctrl_trk_wipe_o     (ctrl_trk_wipe),
      .trk_ctrl_wiping_i   (trk_ctrl_wiping),
      .ctrl_pad_key_load_o (ctrl_pad_key_load),
      .ctrl_pad_key_o      (ctrl_pad_key),
      .ctrl_mac_key_load_o (ctrl_mac_key_load),
      .ctrl_mac_key_o      (ctrl_mac_key),
      .ctrl_zeroize_o      (ctrl_zeroize),
      .pad_ctrl_key_ready_i(pad_ctrl_key_ready),
      .mac_ctrl_key_ready_i(mac_ctrl_key_ready),
      .src_ctrl_fault_valid_i(src_ctrl_fault_valid),
      .src_ctrl_fault_i(src_ctrl_fault),
      .trk_ctrl_decrypted_lines_i(trk_ctrl_decrypted_lines),
      .src_ctrl_validated_lines_i(src_ctrl_validated_lines),
      .unit_ctrl_busy_i(unit_ctrl_busy)
  );

  // Fault sources
  assign src_ctrl_fault_valid[FAULT_SRC_TRACKER] = trk_ctrl_fault_valid;
  assign src_ctrl_fault[FAULT_SRC_TRACKER] = trk_ctrl_fault;
  assign src_ctrl_fault_valid[FAULT_SRC_CACHE] = cache_ctrl_fault_valid;
  assign src_ctrl_fault[FAULT_SRC_CACHE] = cache_ctrl_fault;
  assign src_ctrl_fault_valid[FAULT_SRC_TREE] = tree_ctrl_fault_valid;
  assign src_ctrl_fault[FAULT_SRC_TREE] = tree_ctrl_fault;
  assign src_ctrl_fault_valid[FAULT_SRC_REENC] = seq_ctrl_fault_valid;
  assign src_ctrl_fault[FAULT_SRC_REENC] = seq_ctrl_fault;

  // Byte counters. Every tag comparison, re-encryption included, is a validated line. The
  // tracker reports the lines it decrypted for a read or for a merge that it kept.
  assign src_ctrl_validated_lines = {1'b0, mac_trk_result_valid};

  // Reset synchronizer, status gathering and the MAC read-beat select
  bm_top_glue u_top_glue (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .rst_no               (rst_n),
      .trk_ctrl_idle_i      (trk_ctrl_idle),
      .ctr_ctrl_busy_i      (ctr_ctrl_busy),
      .pad_ctrl_busy_i      (pad_ctrl_busy),
      .mac_ctrl_busy_i      (mac_ctrl_busy),
      .cache_ctrl_idle_i    (cache_ctrl_idle),
      .mem_ctrl_eng_idle_i  (mem_ctrl_eng_idle),
      .tree_ctrl_busy_i     (tree_ctrl_busy),
      .seq_ctrl_busy_i      (seq_ctrl_busy),
      .unit_ctrl_busy_o     (unit_ctrl_busy),
      .eng_ctrl_idle_o      (eng_ctrl_idle),
      .mem_data_r_valid_i   (mem_data_r_valid),
      .mem_data_r_pass_i    (mem_data_r.pass),
      .mem_data_r_slot_i    (mem_data_r.slot),
      .mem_seq_r_valid_i    (mem_eng_r_valid[ENG_SRC_REENC]),
      .mem_seq_r_index_i    (mem_eng_r.index[$clog2(NUM_REENC_SLOTS)-1:0]),
      .mem_mac_rbeat_valid_o(mac_rbeat_valid),
      .mem_mac_rbeat_slot_o (mac_rbeat_slot)
  );

  bm_req_tracker #(
      .NUM_READ_TRACKERS(NUM_READ_TRACKERS)
  ) u_req_tracker (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .s_axi_awvalid_i       (s_axi_awvalid_i),
      .s_axi_awready_o       (s_axi_awready_o),
      .s_axi_awid_i          (s_axi_awid_i),
      .s_axi_awaddr_i        (s_axi_awaddr_i),
      .s_axi_awlen_i         (s_axi_awlen_i),
      .s_axi_awsize_i        (s_axi_awsize_i),
      .s_axi_awburst_i       (s_axi_awburst_i),
      .s_axi_awlock_i        (s_axi_awlock_i),
      .s_axi_awcache_i       (s_axi_awcache_i),
      .s_axi_awprot_i        (s_axi_awprot_i),
      .s_axi_awqos_i         (s_axi_awqos_i),
      .s_axi_wvalid_i        (s_axi_wvalid_i),
      .s_axi_wready_o        (s_axi_wready_o),
      .s_axi_wdata_i         (s_axi_wdata_i),
      .s_axi_wstrb_i         (s_axi_wstrb_i),
      .s_axi_wlast_i         (s_axi_wlast_i),
      .s_axi_bvalid_o        (s_axi_bvalid_o),
      .s_axi_bready_i        (s_axi_bready_i),
      .s_axi_bid_o           (s_axi_bid_o),
      .s_axi_bresp_o         (s_axi_bresp_o),
      .s_axi_arvalid_i       (s_axi_arvalid_i),
      .s_axi_arready_o       (s_axi_arready_o),
      .s_axi_arid_i          (s_axi_arid_i),
      .s_axi_araddr_i        (s_axi_araddr_i),
      .s_axi_arlen_i         (s_axi_arlen_i),
      .s_axi_arsize_i        (s_axi_arsize_i),
      .s_axi_arburst_i       (s_axi_arburst_i),
      .s_axi_arlock_i        (s_axi_arlock_i),
      .s_axi_arcache_i       (s_axi_arcache_i),
      .s_axi_arprot_i        (s_axi_arprot_i),
      .s_axi_arqos_i         (s_axi_arqos_i),
      .s_axi_rvalid_o        (s_axi_rvalid_o),
      .s_axi_rready_i        (s_axi_rready_i),
      .s_axi_rid_o           (s_axi_rid_o),
      .s_axi_rdata_o         (s_axi_rdata_o),
      .s_axi_rresp_o         (s_axi_rresp_o),
      .s_axi_rlast_o         (s_axi_rlast_o),
      .cfg_i                 (ctrl_cfg),
      .ctrl_trk_accept_i     (ctrl_trk_accept),
      .trk_ctrl_idle_o       (trk_ctrl_idle),
      .ctrl_trk_wipe_i       (ctrl_trk_wipe),
      .trk_ctrl_wiping_o     (trk_ctrl_wiping),
      .trk_ctrl_fault_valid_o(trk_ctrl_fault_valid),
      .trk_ctrl_fault_o      (trk_ctrl_fault),
      .trk_ctrl_decrypted_lines_o(trk_ctrl_decrypted_lines),
      .trk_seq_ovf_valid_o   (trk_seq_ovf_valid),
      .trk_seq_ovf_page_o    (trk_seq_ovf_page),
      .seq_trk_ovf_ready_i   (seq_trk_ovf_ready),
      .seq_trk_block_valid_i (seq_trk_block_valid),
      .seq_trk_block_page_i  (seq_trk_block_page),
      .trk_seq_page_busy_o   (trk_seq_page_busy),
      .trk_ctr_valid_o       (trk_ctr_valid),
      .trk_ctr_req_o         (trk_ctr_req),
      .ctr_trk_ready_i       (ctr_trk_ready),
      .ctr_trk_valid_i       (ctr_trk_valid),
      .ctr_trk_rsp_i         (ctr_trk_rsp),
      .trk_pad_valid_o       (trk_pad_valid),
      .trk_pad_req_o         (trk_pad_req),
      .pad_trk_ready_i       (pad_trk_ready),
      .pad_trk_valid_i       (pad_rsp_valid),
      .pad_trk_rsp_i         (pad_rsp),
      .trk_mac_open_valid_o  (trk_mac_open_valid),
      .trk_mac_open_slot_o   (trk_mac_open_slot),
      .trk_mac_mask_valid_o  (trk_mac_mask_valid),
      .trk_mac_mask_o        (trk_mac_mask),
      .mac_trk_mask_ready_i  (mac_trk_mask_ready),
      .trk_mac_tag_valid_o   (trk_mac_tag_valid),
      .trk_mac_tag_slot_o    (trk_mac_tag_slot),
      .trk_mac_tag_o         (trk_mac_tag),
      .mac_trk_result_valid_i(mac_trk_result_valid),
      .mac_trk_result_slot_i (mac_trk_result_slot),
      .mac_trk_result_match_i(mac_trk_result_match),
      .trk_mac_gen_valid_o   (trk_mac_gen_valid),
      .trk_mac_gen_beat_o    (trk_mac_gen_beat),
      .mac_trk_gen_ready_i   (mac_trk_gen_ready),
      .mac_trk_gen_valid_i   (mac_trk_gen_valid),
      .mac_trk_gen_rsp_i     (mac_trk_gen_rsp),
      .trk_cache_req_valid_o (cli_cache_req_valid[META_CLIENT_TAG]),
      .trk_cache_req_o       (cli_cache_req[META_CLIENT_TAG]),
      .cache_trk_req_ready_i (cache_cli_req_ready[META_CLIENT_TAG]),
      .cache_trk_rsp_valid_i (cache_cli_rsp_valid[META_CLIENT_TAG]),
      .cache_trk_rsp_i       (cache_cli_rsp[META_CLIENT_TAG]),
      .trk_mem_ar_valid_o    (trk_mem_ar_valid),
      .trk_mem_ar_o          (trk_mem_ar),
      .mem_trk_ar_ready_i    (mem_trk_ar_ready),
      .mem_trk_ar_shown_i    (mem_trk_ar_shown),
      .mem_data_r_valid_i    (mem_data_r_valid),
      .mem_data_r_i          (mem_data_r),
      .trk_mem_pass_rready_o (trk_mem_pass_rready),
      .trk_mem_aw_valid_o    (trk_mem_aw_valid),
      .trk_mem_aw_o          (trk_mem_aw),
      .mem_trk_aw_ready_i    (mem_trk_aw_ready),
      .trk_mem_w_valid_o     (trk_mem_w_valid),
      .trk_mem_w_o           (trk_mem_w),
      .mem_trk_w_ready_i     (mem_trk_w_ready),
      .mem_trk_b_valid_i     (mem_trk_b_valid),
      .mem_trk_b_i           (mem_trk_b)
  );

  bm_ctr_mgr u_ctr_mgr (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .cfg_i                (ctrl_cfg),
      .trk_ctr_valid_i      (trk_ctr_valid),
      .trk_ctr_req_i        (trk_ctr_req),
      .ctr_trk_ready_o      (ctr_trk_ready),
      .ctr_trk_valid_o      (ctr_trk_valid),
      .ctr_trk_rsp_o        (ctr_trk_rsp),
      .ctr_cache_req_valid_o(cli_cache_req_valid[META_CLIENT_CTR]),
      .ctr_cache_req_o      (cli_cache_req[META_CLIENT_CTR]),
      .cache_ctr_req_ready_i(cache_cli_req_ready[META_CLIENT_CTR]),
      .cache_ctr_rsp_valid_i(cache_cli_rsp_valid[META_CLIENT_CTR]),
      .cache_ctr_rsp_i      (cache_cli_rsp[META_CLIENT_CTR]),
      .ctr_ctrl_busy_o      (ctr_ctrl_busy)
  );

  bm_pad_share u_pad_share (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .trk_pad_valid_i(trk_pad_valid),
      .trk_pad_req_i  (trk_pad_req),
      .pad_trk_ready_o(pad_trk_ready),
      .seq_pad_valid_i(seq_pad_valid),
      .seq_pad_req_i  (seq_pad_req),
      .pad_seq_ready_o(pad_seq_ready),
      .req_pad_valid_o(pad_req_valid),
      .req_pad_req_o  (pad_req),
      .pad_req_ready_i(pad_req_ready)
  );

  bm_pad_engine u_pad_engine (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .ctrl_pad_key_load_i (ctrl_pad_key_load),
      .ctrl_pad_key_i      (ctrl_pad_key),
      .ctrl_pad_zeroize_i  (ctrl_zeroize),
      .pad_ctrl_key_ready_o(pad_ctrl_key_ready),
      .req_pad_valid_i     (pad_req_valid),
      .req_pad_req_i       (pad_req),
      .pad_req_ready_o     (pad_req_ready),
      .pad_rsp_valid_o     (pad_rsp_valid),
      .pad_rsp_o           (pad_rsp),
      .pad_ctrl_busy_o     (pad_ctrl_busy)
  );

  bm_mac_share u_mac_share (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .mac_ctrl_key_ready_i  (mac_ctrl_key_ready),
      .trk_mac_gen_valid_i   (trk_mac_gen_valid),
      .trk_mac_gen_beat_i    (trk_mac_gen_beat),
      .mac_trk_gen_ready_o   (mac_trk_gen_ready),
      .mac_trk_gen_valid_o   (mac_trk_gen_valid),
      .mac_trk_gen_rsp_o     (mac_trk_gen_rsp),
      .tree_mac_gen_valid_i  (tree_mac_gen_valid),
      .tree_mac_gen_beat_i   (tree_mac_gen_beat),
      .mac_tree_gen_ready_o  (mac_tree_gen_ready),
      .mac_tree_gen_valid_o  (mac_tree_gen_valid),
      .mac_tree_gen_rsp_o    (mac_tree_gen_rsp),
      .seq_mac_gen_valid_i   (seq_mac_gen_valid),
      .seq_mac_gen_beat_i    (seq_mac_gen_beat),
      .mac_seq_gen_ready_o   (mac_seq_gen_ready),
      .mac_seq_gen_valid_o   (mac_seq_gen_valid),
      .mac_seq_gen_rsp_o     (mac_seq_gen_rsp),
      .gen_mac_beat_valid_o  (mac_gen_beat_valid),
      .gen_mac_beat_o        (mac_gen_beat),
      .mac_gen_beat_ready_i  (mac_gen_beat_ready),
      .mac_gen_valid_i       (mac_gen_valid),
      .mac_gen_rsp_i         (mac_gen_rsp),
      .trk_mac_open_valid_i  (trk_mac_open_valid),
      .trk_mac_open_slot_i   (trk_mac_open_slot),
      .trk_mac_mask_valid_i  (trk_mac_mask_valid),
      .trk_mac_mask_i        (trk_mac_mask),
      .mac_trk_mask_ready_o  (mac_trk_mask_ready),
      .trk_mac_tag_valid_i   (trk_mac_tag_valid),
      .trk_mac_tag_slot_i    (trk_mac_tag_slot),
      .trk_mac_tag_i         (trk_mac_tag),
      .seq_mac_open_valid_i  (seq_mac_open_valid),
      .seq_mac_open_slot_i   (seq_mac_open_slot),
      .mac_seq_open_ready_o  (mac_seq_open_ready),
      .seq_mac_mask_valid_i  (seq_mac_mask_valid),
      .seq_mac_mask_i        (seq_mac_mask),
      .mac_seq_mask_ready_o  (mac_seq_mask_ready),
      .seq_mac_tag_valid_i   (seq_mac_tag_valid),
      .seq_mac_tag_slot_i    (seq_mac_tag_slot),
      .seq_mac_tag_i         (seq_mac_tag),
      .mac_seq_tag_ready_o   (mac_seq_tag_ready),
      .chk_mac_open_valid_o  (chk_mac_open_valid),
      .chk_mac_open_slot_o   (chk_mac_open_slot),
      .chk_mac_mask_valid_o  (chk_mac_mask_valid),
      .chk_mac_mask_o        (chk_mac_mask),
      .mac_chk_mask_ready_i  (mac_chk_mask_ready),
      .chk_mac_tag_valid_o   (chk_mac_tag_valid),
      .chk_mac_tag_slot_o    (chk_mac_tag_slot),
      .chk_mac_tag_o         (chk_mac_tag)
  );

  bm_mac_engine u_mac_engine (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .ctrl_mac_key_load_i   (ctrl_mac_key_load),
      .ctrl_mac_key_i        (ctrl_mac_key),
      .ctrl_mac_zeroize_i    (ctrl_zeroize),
      .mac_ctrl_key_ready_o  (mac_ctrl_key_ready),
      .chk_mac_open_valid_i  (chk_mac_open_valid),
      .chk_mac_open_slot_i   (chk_mac_open_slot),
      .chk_mac_mask_valid_i  (chk_mac_mask_valid),
      .chk_mac_mask_i        (chk_mac_mask),
      .mac_chk_mask_ready_o  (mac_chk_mask_ready),
      .chk_mac_tag_valid_i   (chk_mac_tag_valid),
      .chk_mac_tag_slot_i    (chk_mac_tag_slot),
      .chk_mac_tag_i         (chk_mac_tag),
      .mem_mac_rbeat_valid_i (mac_rbeat_valid),
      .mem_mac_rbeat_slot_i  (mac_rbeat_slot),
      .mem_mac_rbeat_index_i (mem_data_r.beat),
      .mem_mac_rbeat_data_i  (mem_data_r.data),
      .mac_chk_result_valid_o(mac_trk_result_valid),
      .mac_chk_result_slot_o (mac_trk_result_slot),
      .mac_chk_result_match_o(mac_trk_result_match),
      .gen_mac_beat_valid_i  (mac_gen_beat_valid),
      .gen_mac_beat_i        (mac_gen_beat),
      .mac_gen_beat_ready_o  (mac_gen_beat_ready),
      .mac_gen_valid_o       (mac_gen_valid),
      .mac_gen_rsp_o         (mac_gen_rsp),
      .mac_mem_rready_hold_o (mac_mem_rready_hold),
      .mac_ctrl_busy_o       (mac_ctrl_busy)
  );

  // Metadata cache

  bm_meta_cache #(
      .CACHE_KB(META_CACHE_KB)
  ) u_meta_cache (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .cli_cache_req_valid_i   (cli_cache_req_valid),
      .cli_cache_req_i         (cli_cache_req),
      .cache_cli_req_ready_o   (cache_cli_req_ready),
      .cache_cli_rsp_valid_o   (cache_cli_rsp_valid),
      .cache_cli_rsp_o         (cache_cli_rsp),
      .cache_mem_ar_valid_o    (eng_mem_ar_valid[ENG_SRC_CACHE]),
      .cache_mem_ar_o          (eng_mem_ar[ENG_SRC_CACHE]),
      .mem_cache_ar_ready_i    (mem_eng_ar_ready[ENG_SRC_CACHE]),
      .mem_cache_r_valid_i     (mem_eng_r_valid[ENG_SRC_CACHE]),
      .mem_cache_r_i           (mem_eng_r),
      .cache_mem_aw_valid_o    (eng_mem_aw_valid[ENG_SRC_CACHE]),
      .cache_mem_aw_o          (eng_mem_aw[ENG_SRC_CACHE]),
      .mem_cache_aw_ready_i    (mem_eng_aw_ready[ENG_SRC_CACHE]),
      .cache_mem_w_valid_o     (eng_mem_w_valid[ENG_SRC_CACHE]),
      .cache_mem_w_o           (eng_mem_w[ENG_SRC_CACHE]),
      .mem_cache_w_ready_i     (mem_eng_w_ready[ENG_SRC_CACHE]),
      .mem_cache_b_valid_i     (mem_eng_b_valid[ENG_SRC_CACHE]),
      .mem_cache_b_i           (mem_eng_b),
      .ctrl_flush_i            (ctrl_flush),
      .ctrl_fail_i             (ctrl_cfg.fail),
      .cache_ctrl_idle_o       (cache_ctrl_idle),
      .cache_ctrl_fault_valid_o(cache_ctrl_fault_valid),
      .cache_ctrl_fault_o      (cache_ctrl_fault),
      .cache_tree_verify_valid_o(cache_tree_verify_valid),
      .cache_tree_verify_line_o (cache_tree_verify_line),
      .cache_tree_verify_mshr_o (cache_tree_verify_mshr),
      .tree_cache_verify_ready_i(tree_cache_verify_ready),
      .tree_cache_fill_valid_i  (tree_cache_fill_valid),
      .tree_cache_fill_i        (tree_cache_fill),
      .cache_tree_fill_ready_o  (cache_tree_fill_ready),
      .cache_tree_update_valid_o(cache_tree_update_valid),
      .cache_tree_update_line_o (cache_tree_update_line),
      .cache_tree_update_level_o(cache_tree_update_level),
      .cache_tree_update_entry_o(cache_tree_update_entry),
      .tree_cache_update_ready_i(tree_cache_update_ready),
      .cache_tree_line_valid_o  (cache_tree_line_valid),
      .cache_tree_line_data_o   (cache_tree_line_data),
      .tree_cache_update_done_i (tree_cache_update_done),
      .tree_cache_update_drop_i (tree_cache_update_drop),
      .tree_cache_update_entry_i(tree_cache_update_entry),
      .tree_cache_update_hold_i(tree_cache_update_hold),
      .tree_cache_update_slot_i(tree_cache_update_slot),
      .cache_tree_held_o(cache_tree_held),
      .tree_cache_slot_release_i(tree_cache_slot_release),
      .cache_tree_evict_free_o  (cache_tree_evict_free),
      .tree_cache_verify_pass_i (tree_cache_verify_pass),
      .tree_cache_verify_pass_mshr_i(tree_cache_verify_pass_mshr),
      .tree_cache_update_pass_i (tree_cache_update_pass),
      .tree_cache_update_pass_entry_i(tree_cache_update_pass_entry),
      .tree_cache_walk_release_i(tree_cache_walk_release),
      .cache_tree_verify_wait_o(cache_tree_verify_wait),
      .cache_tree_verify_wait_line_o(cache_tree_verify_wait_line),
      .cache_tree_update_wait_o(cache_tree_update_wait),
      .cache_tree_update_wait_line_o(cache_tree_update_wait_line),
      .cache_tree_update_wait_level_o(cache_tree_update_wait_level),
      .tree_cache_verify_prefer_valid_i(tree_cache_verify_prefer_valid),
      .tree_cache_verify_prefer_mshr_i(tree_cache_verify_prefer_mshr),
      .tree_cache_update_prefer_i(tree_cache_update_prefer)
  );

  bm_tree_engine u_tree_engine (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .cfg_i                    (ctrl_cfg),
      .ctrl_flush_i             (ctrl_flush),
      .ctrl_zeroize_i           (ctrl_zeroize),
      .tree_ctrl_busy_o         (tree_ctrl_busy),
      .tree_ctrl_fault_valid_o  (tree_ctrl_fault_valid),
      .tree_ctrl_fault_o        (tree_ctrl_fault),
      .tree_mac_gen_valid_o     (tree_mac_gen_valid),
      .tree_mac_gen_beat_o      (tree_mac_gen_beat),
      .mac_tree_gen_ready_i     (mac_tree_gen_ready),
      .mac_tree_gen_valid_i     (mac_tree_gen_valid),
      .mac_tree_gen_rsp_i       (mac_tree_gen_rsp),
      .tree_mem_ar_valid_o      (eng_mem_ar_valid[ENG_SRC_TREE]),
      .tree_mem_ar_o            (eng_mem_ar[ENG_SRC_TREE]),
      .mem_tree_ar_ready_i      (mem_eng_ar_ready[ENG_SRC_TREE]),
      .mem_tree_r_valid_i       (mem_eng_r_valid[ENG_SRC_TREE]),
      .mem_tree_r_i             (mem_eng_r),
      .tree_mem_aw_valid_o      (eng_mem_aw_valid[ENG_SRC_TREE]),
      .tree_mem_aw_o            (eng_mem_aw[ENG_SRC_TREE]),
      .mem_tree_aw_ready_i      (mem_eng_aw_ready[ENG_SRC_TREE]),
      .tree_mem_w_valid_o       (eng_mem_w_valid[ENG_SRC_TREE]),
      .tree_mem_w_o             (eng_mem_w[ENG_SRC_TREE]),
      .mem_tree_w_ready_i       (mem_eng_w_ready[ENG_SRC_TREE]),
      .mem_tree_b_valid_i       (mem_eng_b_valid[ENG_SRC_TREE]),
      .mem_tree_b_i             (mem_eng_b),
      .cache_tree_verify_valid_i(cache_tree_verify_valid),
      .cache_tree_verify_line_i (cache_tree_verify_line),
      .cache_tree_verify_mshr_i (cache_tree_verify_mshr),
      .tree_cache_verify_ready_o(tree_cache_verify_ready),
      .tree_cache_fill_valid_o  (tree_cache_fill_valid),
      .tree_cache_fill_o        (tree_cache_fill),
      .cache_tree_fill_ready_i  (cache_tree_fill_ready),
      .cache_tree_update_valid_i(cache_tree_update_valid),
      .cache_tree_update_line_i (cache_tree_update_line),
      .cache_tree_update_level_i(cache_tree_update_level),
      .cache_tree_update_entry_i(cache_tree_update_entry),
      .tree_cache_update_ready_o(tree_cache_update_ready),
      .cache_tree_line_valid_i  (cache_tree_line_valid),
      .cache_tree_line_data_i   (cache_tree_line_data),
      .tree_cache_update_done_o (tree_cache_update_done),
      .tree_cache_update_drop_o (tree_cache_update_drop),
      .tree_cache_update_entry_o(tree_cache_update_entry),
      .tree_cache_update_hold_o(tree_cache_update_hold),
      .tree_cache_update_slot_o(tree_cache_update_slot),
      .cache_tree_held_i(cache_tree_held),
      .tree_cache_slot_release_o(tree_cache_slot_release),
      .cache_tree_evict_free_i  (cache_tree_evict_free),
      .tree_cache_verify_pass_o (tree_cache_verify_pass),
      .tree_cache_verify_pass_mshr_o(tree_cache_verify_pass_mshr),
      .tree_cache_update_pass_o (tree_cache_update_pass),
      .tree_cache_update_pass_entry_o(tree_cache_update_pass_entry),
      .tree_cache_walk_release_o(tree_cache_walk_release),
      .cache_tree_verify_wait_i(cache_tree_verify_wait),
      .cache_tree_verify_wait_line_i(cache_tree_verify_wait_line),
      .cache_tree_update_wait_i(cache_tree_update_wait),
      .cache_tree_update_wait_line_i(cache_tree_update_wait_line),
      .cache_tree_update_wait_level_i(cache_tree_update_wait_level),
      .tree_cache_verify_prefer_valid_o(tree_cache_verify_prefer_valid),
      .tree_cache_verify_prefer_mshr_o(tree_cache_verify_prefer_mshr),
      .tree_cache_update_prefer_o(tree_cache_update_prefer),
      .tree_cache_req_valid_o   (cli_cache_req_valid[META_CLIENT_TREE]),
      .tree_cache_req_o         (cli_cache_req[META_CLIENT_TREE]),
      .cache_tree_req_ready_i   (cache_cli_req_ready[META_CLIENT_TREE]),
      .cache_tree_rsp_valid_i   (cache_cli_rsp_valid[META_CLIENT_TREE]),
      .cache_tree_rsp_i         (cache_cli_rsp[META_CLIENT_TREE])
  );

  bm_reenc_seq u_reenc_seq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .cfg_i                 (ctrl_cfg),
      .ctrl_zeroize_i        (ctrl_zeroize),
      .seq_ctrl_busy_o       (seq_ctrl_busy),
      .seq_ctrl_fault_valid_o(seq_ctrl_fault_valid),
      .seq_ctrl_fault_o      (seq_ctrl_fault),
      .trk_seq_ovf_valid_i   (trk_seq_ovf_valid),
      .trk_seq_ovf_page_i    (trk_seq_ovf_page),
      .seq_trk_ovf_ready_o   (seq_trk_ovf_ready),
      .trk_seq_page_busy_i   (trk_seq_page_busy),
      .seq_trk_block_valid_o (seq_trk_block_valid),
      .seq_trk_block_page_o  (seq_trk_block_page),
      .seq_cache_req_valid_o (cli_cache_req_valid[META_CLIENT_REENC]),
      .seq_cache_req_o       (cli_cache_req[META_CLIENT_REENC]),
      .cache_seq_req_ready_i (cache_cli_req_ready[META_CLIENT_REENC]),
      .cache_seq_rsp_valid_i (cache_cli_rsp_valid[META_CLIENT_REENC]),
      .cache_seq_rsp_i       (cache_cli_rsp[META_CLIENT_REENC]),
      .seq_pad_valid_o       (seq_pad_valid),
      .seq_pad_req_o         (seq_pad_req),
      .pad_seq_ready_i       (pad_seq_ready),
      .pad_seq_valid_i       (pad_rsp_valid),
      .pad_seq_rsp_i         (pad_rsp),
      .seq_mac_open_valid_o  (seq_mac_open_valid),
      .seq_mac_open_slot_o   (seq_mac_open_slot),
      .mac_seq_open_ready_i  (mac_seq_open_ready),
      .seq_mac_mask_valid_o  (seq_mac_mask_valid),
      .seq_mac_mask_o        (seq_mac_mask),
      .mac_seq_mask_ready_i  (mac_seq_mask_ready),
      .seq_mac_tag_valid_o   (seq_mac_tag_valid),
      .seq_mac_tag_slot_o    (seq_mac_tag_slot),
      .seq_mac_tag_o         (seq_mac_tag),
      .mac_seq_tag_ready_i   (mac_seq_tag_ready),
      .mac_seq_result_valid_i(mac_trk_result_valid),
      .mac_seq_result_slot_i (mac_trk_result_slot),
      .mac_seq_result_match_i(mac_trk_result_match),
      .seq_mac_gen_valid_o   (seq_mac_gen_valid),
      .seq_mac_gen_beat_o    (seq_mac_gen_beat),
      .mac_seq_gen_ready_i   (mac_seq_gen_ready),
      .mac_seq_gen_valid_i   (mac_seq_gen_valid),
      .mac_seq_gen_rsp_i     (mac_seq_gen_rsp),
      .seq_mem_ar_valid_o    (eng_mem_ar_valid[ENG_SRC_REENC]),
      .seq_mem_ar_o          (eng_mem_ar[ENG_SRC_REENC]),
      .mem_seq_ar_ready_i    (mem_eng_ar_ready[ENG_SRC_REENC]),
      .mem_seq_r_valid_i     (mem_eng_r_valid[ENG_SRC_REENC]),
      .mem_seq_r_i           (mem_eng_r),
      .seq_mem_aw_valid_o    (eng_mem_aw_valid[ENG_SRC_REENC]),
      .seq_mem_aw_o          (eng_mem_aw[ENG_SRC_REENC]),
      .mem_seq_aw_ready_i    (mem_eng_aw_ready[ENG_SRC_REENC]),
      .seq_mem_w_valid_o     (eng_mem_w_valid[ENG_SRC_REENC]),
      .seq_mem_w_o           (eng_mem_w[ENG_SRC_REENC]),
      .mem_seq_w_ready_i     (mem_eng_w_ready[ENG_SRC_REENC]),
      .mem_seq_b_valid_i     (mem_eng_b_valid[ENG_SRC_REENC]),
      .mem_seq_b_i           (mem_eng_b)
  );

  bm_mem_port #(
      .NUM_READ_TRACKERS(NUM_READ_TRACKERS)
  ) u_mem_port (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .ctrl_fail_i          (ctrl_cfg.fail),
      .m_axi_awvalid_o      (m_axi_awvalid_o),
      .m_axi_awready_i      (m_axi_awready_i),
      .m_axi_awid_o         (m_axi_awid_o),
      .m_axi_awaddr_o       (m_axi_awaddr_o),
      .m_axi_awlen_o        (m_axi_awlen_o),
      .m_axi_awsize_o       (m_axi_awsize_o),
      .m_axi_awburst_o      (m_axi_awburst_o),
      .m_axi_awlock_o       (m_axi_awlock_o),
      .m_axi_awcache_o      (m_axi_awcache_o),
      .m_axi_awprot_o       (m_axi_awprot_o),
      .m_axi_awqos_o        (m_axi_awqos_o),
      .m_axi_wvalid_o       (m_axi_wvalid_o),
      .m_axi_wready_i       (m_axi_wready_i),
      .m_axi_wdata_o        (m_axi_wdata_o),
      .m_axi_wstrb_o        (m_axi_wstrb_o),
      .m_axi_wlast_o        (m_axi_wlast_o),
      .m_axi_bvalid_i       (m_axi_bvalid_i),
      .m_axi_bready_o       (m_axi_bready_o),
      .m_axi_bid_i          (m_axi_bid_i),
      .m_axi_bresp_i        (m_axi_bresp_i),
      .m_axi_arvalid_o      (m_axi_arvalid_o),
      .m_axi_arready_i      (m_axi_arready_i),
      .m_axi_arid_o         (m_axi_arid_o),
      .m_axi_araddr_o       (m_axi_araddr_o),
      .m_axi_arlen_o        (m_axi_arlen_o),
      .m_axi_arsize_o       (m_axi_arsize_o),
      .m_axi_arburst_o      (m_axi_arburst_o),
      .m_axi_arlock_o       (m_axi_arlock_o),
      .m_axi_arcache_o      (m_axi_arcache_o),
      .m_axi_arprot_o       (m_axi_arprot_o),
      .m_axi_arqos_o        (m_axi_arqos_o),
      .m_axi_rvalid_i       (m_axi_rvalid_i),
      .m_axi_rready_o       (m_axi_rready_o),
      .m_axi_rid_i          (m_axi_rid_i),
      .m_axi_rdata_i        (m_axi_rdata_i),
      .m_axi_rresp_i        (m_axi_rresp_i),
      .m_axi_rlast_i        (m_axi_rlast_i),
      .trk_mem_ar_valid_i   (trk_mem_ar_valid),
      .trk_mem_ar_i         (trk_mem_ar),
      .mem_trk_ar_ready_o   (mem_trk_ar_ready),
      .mem_trk_ar_shown_o   (mem_trk_ar_shown),
      .mem_data_r_valid_o   (mem_data_r_valid),
      .mem_data_r_o         (mem_data_r),
      .trk_mem_pass_rready_i(trk_mem_pass_rready),
      .trk_mem_aw_valid_i   (trk_mem_aw_valid),
      .trk_mem_aw_i         (trk_mem_aw),
      .mem_trk_aw_ready_o   (mem_trk_aw_ready),
      .trk_mem_w_valid_i    (trk_mem_w_valid),
      .trk_mem_w_i          (trk_mem_w),
      .mem_trk_w_ready_o    (mem_trk_w_ready),
      .mem_trk_b_valid_o    (mem_trk_b_valid),
      .mem_trk_b_o          (mem_trk_b),
      .eng_mem_ar_valid_i   (eng_mem_ar_valid),
      .eng_mem_ar_i         (eng_mem_ar),
      .mem_eng_ar_ready_o   (mem_eng_ar_ready),
      .mem_eng_r_valid_o    (mem_eng_r_valid),
      .mem_eng_r_o          (mem_eng_r),
      .eng_mem_aw_valid_i   (eng_mem_aw_valid),
      .eng_mem_aw_i         (eng_mem_aw),
      .mem_eng_aw_ready_o   (mem_eng_aw_ready),
      .eng_mem_w_valid_i    (eng_mem_w_valid),
      .eng_mem_w_i          (eng_mem_w),
      .mem_eng_w_ready_o    (mem_eng_w_ready),
      .mem_eng_b_valid_o    (mem_eng_b_valid),
      .mem_eng_b_o          (mem_eng_b),
      .mac_mem_rready_hold_i(mac_mem_rready_hold),
      .mem_ctrl_eng_idle_o  (mem_ctrl_eng_idle)
  );

endmodule
