// Request tracker: the upstream AXI slave of the engine. The intake classifies and allocates
// every request, the read side and the write side run their own trackers, and this level
// shares the counter manager, the pad engine, the MAC engine, the metadata cache and the memory
// port between the two sides and steers every response back by its check slot. It also tells
// the re-encryption sequencer whether the blocked page is still in use.
module bm_req_tracker
  import bm_pkg::*;
  import bm_trk_pkg::*;
#(
    parameter int unsigned NUM_READ_TRACKERS = 32
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // upstream AXI4 slave
    input  logic                           s_axi_awvalid_i,
    output logic                           s_axi_awready_o,
    input  logic          [    S_ID_W-1:0] s_axi_awid_i,
    input  logic          [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic          [ AXI_LEN_W-1:0] s_axi_awlen_i,
    input  logic          [AXI_SIZE_W-1:0] s_axi_awsize_i,
    input  logic          [           1:0] s_axi_awburst_i,
    input  logic                           s_axi_awlock_i,
    input  logic          [           3:0] s_axi_awcache_i,
    input  logic          [           2:0] s_axi_awprot_i,
    input  logic          [           3:0] s_axi_awqos_i,
    input  logic                           s_axi_wvalid_i,
    output logic                           s_axi_wready_o,
    input  logic          [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic          [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                           s_axi_wlast_i,
    output logic                           s_axi_bvalid_o,
    input  logic                           s_axi_bready_i,
    output logic          [    S_ID_W-1:0] s_axi_bid_o,
    output logic          [           1:0] s_axi_bresp_o,
    input  logic                           s_axi_arvalid_i,
    output logic                           s_axi_arready_o,
    input  logic          [    S_ID_W-1:0] s_axi_arid_i,
    input  logic          [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic          [ AXI_LEN_W-1:0] s_axi_arlen_i,
    input  logic          [AXI_SIZE_W-1:0] s_axi_arsize_i,
    input  logic          [           1:0] s_axi_arburst_i,
    input  logic                           s_axi_arlock_i,
    input  logic          [           3:0] s_axi_arcache_i,
    input  logic          [           2:0] s_axi_arprot_i,
    input  logic          [           3:0] s_axi_arqos_i,
    output logic                           s_axi_rvalid_o,
    input  logic                           s_axi_rready_i,
    output logic          [    S_ID_W-1:0] s_axi_rid_o,
    output logic          [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic          [           1:0] s_axi_rresp_o,
    output logic                           s_axi_rlast_o,
    // control
    input  cfg_t                           cfg_i,
    input  logic                           ctrl_trk_accept_i,
    output logic                           trk_ctrl_idle_o,
    input  logic                           ctrl_trk_wipe_i,
    output logic                           trk_ctrl_wiping_o,
    // counter manager
    output logic                           trk_ctr_valid_o,
    output ctr_req_t                       trk_ctr_req_o,
    input  logic                           ctr_trk_ready_i,
    input  logic                           ctr_trk_valid_i,
    input  ctr_rsp_t                       ctr_trk_rsp_i,
    // pad engine
    output logic                           trk_pad_valid_o,
    output pad_req_t                       trk_pad_req_o,
    input  logic                           pad_trk_ready_i,
    input  logic                           pad_trk_valid_i,
    input  pad_rsp_t                       pad_trk_rsp_i,
    // MAC engine
    output logic                           trk_mac_open_valid_o,
    output chk_slot_t                      trk_mac_open_slot_o,
    output logic                           trk_mac_mask_valid_o,
    output mac_chk_req_t                   trk_mac_mask_o,
    input  logic                           mac_trk_mask_ready_i,
    output logic                           trk_mac_tag_valid_o,
    output chk_slot_t                      trk_mac_tag_slot_o,
    output tag_t                           trk_mac_tag_o,
    input  logic                           mac_trk_result_valid_i,
    input  chk_slot_t                      mac_trk_result_slot_i,
    input  logic                           mac_trk_result_match_i,
    output logic                           trk_mac_gen_valid_o,
    output mac_gen_beat_t                  trk_mac_gen_beat_o,
    input  logic                           mac_trk_gen_ready_i,
    input  logic                           mac_trk_gen_valid_i,
    input  mac_gen_rsp_t                   mac_trk_gen_rsp_i,
    // metadata cache, tag client
    output logic                           trk_cache_req_valid_o,
    output meta_req_t                      trk_cache_req_o,
    input  logic                           cache_trk_req_ready_i,
    input  logic                           cache_trk_rsp_valid_i,
    input  meta_rsp_t                      cache_trk_rsp_i,
    // memory port
    output logic                           trk_mem_ar_valid_o,
    output dn_ar_t                         trk_mem_ar_o,
    input  logic                           mem_trk_ar_ready_i,
    input  logic                           mem_trk_ar_shown_i,
    input  logic                           mem_data_r_valid_i,
    input  dn_r_t                          mem_data_r_i,
    output logic                           trk_mem_pass_rready_o,
    output logic                           trk_mem_aw_valid_o,
    output dn_aw_t                         trk_mem_aw_o,
    input  logic                           mem_trk_aw_ready_i,
    output logic                           trk_mem_w_valid_o,
    output dn_w_t                          trk_mem_w_o,
    input  logic                           mem_trk_w_ready_i,
    input  logic                           mem_trk_b_valid_i,
    input  dn_b_t                          mem_trk_b_i,
    // fault events
    output logic                           trk_ctrl_fault_valid_o,
    output fault_t                         trk_ctrl_fault_o,
    // re-encryption sequencer
    output logic                           trk_seq_ovf_valid_o,
    output page_addr_t                     trk_seq_ovf_page_o,
    input  logic                           seq_trk_ovf_ready_i,
    input  logic                           seq_trk_block_valid_i,
    input  page_addr_t                     seq_trk_block_page_i,
    output logic                           trk_seq_page_busy_o,
    // lines decrypted for an upstream read or a kept merge
    output logic          [           1:0] trk_ctrl_decrypted_lines_o
);

  localparam int unsigned SIDE_READ = 0;
  localparam int unsigned SIDE_WRITE = 1;
  localparam int unsigned WIPE_ROWS = (NUM_READ_TRACKERS > NUM_WRITE_TRACKERS ?
      NUM_READ_TRACKERS : NUM_WRITE_TRACKERS) * BEATS_PER_LINE;

  function automatic logic is_read_slot(chk_slot_t slot);
    return slot < CHK_SLOT_W'(CHK_SLOT_WRITE_BASE);
  endfunction

  // Check slot of write tracker w, 32 + w
  function automatic chk_slot_t write_chk_slot(logic [WRITE_SLOT_W-1:0] slot);
    return {2'b10, slot};
  endfunction

  // Unit clock gate

  logic clock_enable;
  logic clk_gated;

  bm_clock_gate u_clock_gate (
      .clk_i        (clk_i),
      .enable_i     (clock_enable),
      .test_enable_i(1'b0),
      .clk_o        (clk_gated)
  );

  // Held configuration

  trk_cfg_t trk_cfg;

  bm_trk_cfg u_cfg (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cfg_i    (cfg_i),
      .trk_cfg_o(trk_cfg)
  );

  // Buffer wipe. After a flush every row of the data, pad and write buffers is written with
  // zeros, one row of each buffer a cycle, while no request is in flight.
  logic wipe_active_q;
  logic [WIPE_ROW_W-1:0] wipe_row_q;
  logic wipe_last;

  assign wipe_last = wipe_row_q == WIPE_ROW_W'(WIPE_ROWS - 1);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      wipe_active_q <= 1'b0;
    end else if (ctrl_trk_wipe_i || wipe_active_q) begin
      wipe_active_q <= ctrl_trk_wipe_i || !wipe_last;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (ctrl_trk_wipe_i || wipe_active_q) begin
      wipe_row_q <= ctrl_trk_wipe_i ? '0 : wipe_row_q + 1'b1;
    end
  end

  assign trk_ctrl_wiping_o = wipe_active_q;

  // Intake

  logic rd_alloc_valid;
  logic [READ_SLOT_W-1:0] rd_alloc_slot;
  trk_req_t rd_alloc_req;
  trk_dep_t rd_alloc_dep;
  logic rd_alloc_pred_valid;
  logic [READ_SLOT_W-1:0] rd_alloc_pred_slot;
  logic wr_alloc_valid;
  logic [WRITE_SLOT_W-1:0] wr_alloc_slot;
  trk_req_t wr_alloc_req;
  trk_dep_t wr_alloc_dep;
  logic [MAX_READ_TRACKERS-1:0] rd_free;
  line_addr_t [MAX_READ_TRACKERS-1:0] rd_active_line;
  logic [MAX_READ_TRACKERS-1:0] rd_pending;
  logic [MAX_READ_TRACKERS-1:0] rd_release;
  logic [NUM_WRITE_TRACKERS-1:0] wr_free;
  line_addr_t [NUM_WRITE_TRACKERS-1:0] wr_active_line;
  logic [NUM_WRITE_TRACKERS-1:0] wr_pending;
  logic [NUM_WRITE_TRACKERS-1:0] wr_done;
  logic rd_done_valid;
  logic [READ_SLOT_W-1:0] rd_done_slot;
  logic [S_ID_W-1:0] rd_done_id;
  logic rd_idle;
  logic intake_load;
  logic rd_page_busy;
  logic wr_page_busy;
  logic rd_decrypted;
  logic wr_decrypted;
  logic [MAX_READ_TRACKERS-1:0] rd_discard;
  logic [NUM_WRITE_TRACKERS-1:0] wr_discard;
  logic wr_tag_lost_valid;
  logic [WRITE_SLOT_W-1:0] wr_tag_lost_slot;

  bm_trk_intake #(
      .NUM_READ_TRACKERS(NUM_READ_TRACKERS)
  ) u_intake (
      .clk_i                (clk_gated),
      .rst_ni               (rst_ni),
      .s_axi_awvalid_i      (s_axi_awvalid_i),
      .s_axi_awready_o      (s_axi_awready_o),
      .s_axi_awid_i         (s_axi_awid_i),
      .s_axi_awaddr_i       (s_axi_awaddr_i),
      .s_axi_awlen_i        (s_axi_awlen_i),
      .s_axi_awsize_i       (s_axi_awsize_i),
      .s_axi_awburst_i      (s_axi_awburst_i),
      .s_axi_awlock_i       (s_axi_awlock_i),
      .s_axi_awcache_i      (s_axi_awcache_i),
      .s_axi_awprot_i       (s_axi_awprot_i),
      .s_axi_awqos_i        (s_axi_awqos_i),
      .s_axi_arvalid_i      (s_axi_arvalid_i),
      .s_axi_arready_o      (s_axi_arready_o),
      .s_axi_arid_i         (s_axi_arid_i),
      .s_axi_araddr_i       (s_axi_araddr_i),
      .s_axi_arlen_i        (s_axi_arlen_i),
      .s_axi_arsize_i       (s_axi_arsize_i),
      .s_axi_arburst_i      (s_axi_arburst_i),
      .s_axi_arlock_i       (s_axi_arlock_i),
      .s_axi_arcache_i      (s_axi_arcache_i),
      .s_axi_arprot_i       (s_axi_arprot_i),
      .s_axi_arqos_i        (s_axi_arqos_i),
      .cfg_i                (trk_cfg),
      .ctrl_trk_accept_i    (ctrl_trk_accept_i),
      .rd_free_i            (rd_free),
      .rd_active_line_i     (rd_active_line),
      .rd_pending_i         (rd_pending),
      .wr_free_i            (wr_free),
      .wr_active_line_i     (wr_active_line),
      .wr_pending_i         (wr_pending),
      .rd_release_i         (rd_release),
      .wr_done_i            (wr_done),
      .rd_done_valid_i      (rd_done_valid),
      .rd_done_slot_i       (rd_done_slot),
      .rd_done_id_i         (rd_done_id),
      .rd_alloc_valid_o     (rd_alloc_valid),
      .rd_alloc_slot_o      (rd_alloc_slot),
      .rd_alloc_req_o       (rd_alloc_req),
      .rd_alloc_dep_o       (rd_alloc_dep),
      .rd_alloc_pred_valid_o(rd_alloc_pred_valid),
      .rd_alloc_pred_slot_o (rd_alloc_pred_slot),
      .wr_alloc_valid_o     (wr_alloc_valid),
      .wr_alloc_slot_o      (wr_alloc_slot),
      .wr_alloc_req_o       (wr_alloc_req),
      .wr_alloc_dep_o       (wr_alloc_dep),
      .intake_load_o        (intake_load)
  );

  // Service requests of both sides

  logic [1:0] ctr_valid;
  ctr_req_t ctr_req[2];
  logic [1:0] ctr_ready;
  logic [1:0] pad_valid;
  pad_req_t pad_req[2];
  logic [1:0] pad_ready;
  logic [1:0] mask_valid;
  mac_chk_req_t mask_req[2];
  logic [1:0] mask_ready;
  logic [1:0] cache_valid;
  meta_req_t cache_req[2];
  logic [1:0] cache_ready;
  logic [1:0] open_valid;
  chk_slot_t open_slot[2];
  logic wr_open_ready;
  logic [1:0] tag_valid;
  chk_slot_t tag_slot[2];
  tag_t tag_value[2];
  logic rd_ar_valid;
  logic ar_out_free;
  logic rd_ar_offer;
  dn_ar_t rd_ar;
  logic wr_ar_valid;
  dn_ar_t wr_ar;

  // Read side

  bm_trk_read #(
      .NUM_READ_TRACKERS(NUM_READ_TRACKERS)
  ) u_read (
      .clk_i(clk_gated),
      .rst_ni(rst_ni),
      .cfg_i(trk_cfg),
      .wipe_valid_i(wipe_active_q),
      .wipe_row_i(wipe_row_q),
      .rd_alloc_valid_i(rd_alloc_valid),
      .rd_alloc_slot_i(rd_alloc_slot),
      .rd_alloc_req_i(rd_alloc_req),
      .rd_alloc_dep_i(rd_alloc_dep),
      .rd_alloc_pred_valid_i(rd_alloc_pred_valid),
      .rd_alloc_pred_slot_i(rd_alloc_pred_slot),
      .rd_free_o(rd_free),
      .rd_active_line_o(rd_active_line),
      .rd_pending_o(rd_pending),
      .rd_release_o(rd_release),
      .wr_done_i(wr_done),
      .rd_done_valid_o(rd_done_valid),
      .rd_done_slot_o(rd_done_slot),
      .rd_done_id_o(rd_done_id),
      .rd_idle_o(rd_idle),
      .seq_trk_block_valid_i(seq_trk_block_valid_i),
      .seq_trk_block_page_i(seq_trk_block_page_i),
      .rd_page_busy_o(rd_page_busy),
      .rd_discard_o(rd_discard),
      .rd_decrypted_o(rd_decrypted),
      .rd_ctr_valid_o(ctr_valid[SIDE_READ]),
      .rd_ctr_req_o(ctr_req[SIDE_READ]),
      .rd_ctr_ready_i(ctr_ready[SIDE_READ]),
      .ctr_rd_valid_i(ctr_trk_valid_i && is_read_slot(ctr_trk_rsp_i.slot)),
      .ctr_rd_rsp_i(ctr_trk_rsp_i),
      .rd_pad_valid_o(pad_valid[SIDE_READ]),
      .rd_pad_req_o(pad_req[SIDE_READ]),
      .rd_pad_ready_i(pad_ready[SIDE_READ]),
      .pad_rd_valid_i(pad_trk_valid_i && is_read_slot(pad_trk_rsp_i.dest.slot)),
      .pad_rd_rsp_i(pad_trk_rsp_i),
      .rd_mac_open_valid_o(open_valid[SIDE_READ]),
      .rd_mac_open_slot_o(open_slot[SIDE_READ]),
      .rd_mac_mask_valid_o(mask_valid[SIDE_READ]),
      .rd_mac_mask_o(mask_req[SIDE_READ]),
      .rd_mac_mask_ready_i(mask_ready[SIDE_READ]),
      .rd_mac_tag_valid_o(tag_valid[SIDE_READ]),
      .rd_mac_tag_slot_o(tag_slot[SIDE_READ]),
      .rd_mac_tag_o(tag_value[SIDE_READ]),
      .mac_rd_result_valid_i(mac_trk_result_valid_i && is_read_slot(mac_trk_result_slot_i)),
      .mac_rd_result_slot_i(mac_trk_result_slot_i),
      .mac_rd_result_match_i(mac_trk_result_match_i),
      .rd_cache_req_valid_o(cache_valid[SIDE_READ]),
      .rd_cache_req_o(cache_req[SIDE_READ]),
      .rd_cache_req_ready_i(cache_ready[SIDE_READ]),
      .cache_rd_rsp_valid_i(cache_trk_rsp_valid_i && is_read_slot(
          chk_slot_t'(cache_trk_rsp_i.tag)
      )),
      .cache_rd_rsp_i(cache_trk_rsp_i),
      .rd_mem_ar_valid_o(rd_ar_valid),
      .rd_mem_ar_offer_o(rd_ar_offer),
      .rd_mem_ar_o(rd_ar),
      .mem_rd_ar_ready_i(ar_out_free),
      .trk_mem_ar_valid_i(trk_mem_ar_valid_o),
      .trk_mem_ar_slot_i(trk_mem_ar_o.slot),
      .mem_trk_ar_shown_i(mem_trk_ar_shown_i),
      .mem_data_r_valid_i(mem_data_r_valid_i),
      .mem_data_r_i(mem_data_r_i),
      .trk_mem_pass_rready_o(trk_mem_pass_rready_o),
      .s_axi_rvalid_o(s_axi_rvalid_o),
      .s_axi_rready_i(s_axi_rready_i),
      .s_axi_rid_o(s_axi_rid_o),
      .s_axi_rdata_o(s_axi_rdata_o),
      .s_axi_rresp_o(s_axi_rresp_o),
      .s_axi_rlast_o(s_axi_rlast_o)
  );

  // Write side

  bm_trk_write u_write (
      .clk_i(clk_gated),
      .rst_ni(rst_ni),
      .cfg_i(trk_cfg),
      .wipe_valid_i(wipe_active_q),
      .wipe_row_i(wipe_row_q),
      .s_axi_wvalid_i(s_axi_wvalid_i),
      .s_axi_wready_o(s_axi_wready_o),
      .s_axi_wdata_i(s_axi_wdata_i),
      .s_axi_wstrb_i(s_axi_wstrb_i),
      .s_axi_wlast_i(s_axi_wlast_i),
      .s_axi_bvalid_o(s_axi_bvalid_o),
      .s_axi_bready_i(s_axi_bready_i),
      .s_axi_bid_o(s_axi_bid_o),
      .s_axi_bresp_o(s_axi_bresp_o),
      .wr_alloc_valid_i(wr_alloc_valid),
      .wr_alloc_slot_i(wr_alloc_slot),
      .wr_alloc_req_i(wr_alloc_req),
      .wr_alloc_dep_i(wr_alloc_dep),
      .wr_free_o(wr_free),
      .wr_active_line_o(wr_active_line),
      .wr_pending_o(wr_pending),
      .wr_done_o(wr_done),
      .rd_release_i(rd_release),
      .wr_ctr_valid_o(ctr_valid[SIDE_WRITE]),
      .wr_ctr_req_o(ctr_req[SIDE_WRITE]),
      .ctr_wr_ready_i(ctr_ready[SIDE_WRITE]),
      .ctr_wr_valid_i(ctr_trk_valid_i && !is_read_slot(ctr_trk_rsp_i.slot)),
      .ctr_wr_rsp_i(ctr_trk_rsp_i),
      .wr_pad_valid_o(pad_valid[SIDE_WRITE]),
      .wr_pad_req_o(pad_req[SIDE_WRITE]),
      .pad_wr_ready_i(pad_ready[SIDE_WRITE]),
      .pad_wr_valid_i(pad_trk_valid_i && !is_read_slot(pad_trk_rsp_i.dest.slot)),
      .pad_wr_rsp_i(pad_trk_rsp_i),
      .wr_mac_open_valid_o(open_valid[SIDE_WRITE]),
      .wr_mac_open_slot_o(open_slot[SIDE_WRITE]),
      .mac_wr_open_ready_i(wr_open_ready),
      .wr_mac_mask_valid_o(mask_valid[SIDE_WRITE]),
      .wr_mac_mask_o(mask_req[SIDE_WRITE]),
      .mac_wr_mask_ready_i(mask_ready[SIDE_WRITE]),
      .wr_mac_tag_valid_o(tag_valid[SIDE_WRITE]),
      .wr_mac_tag_slot_o(tag_slot[SIDE_WRITE]),
      .wr_mac_tag_o(tag_value[SIDE_WRITE]),
      .mac_wr_result_valid_i(mac_trk_result_valid_i && !is_read_slot(mac_trk_result_slot_i)),
      .mac_wr_result_slot_i(mac_trk_result_slot_i),
      .mac_wr_result_match_i(mac_trk_result_match_i),
      .wr_mac_gen_valid_o(trk_mac_gen_valid_o),
      .wr_mac_gen_beat_o(trk_mac_gen_beat_o),
      .mac_wr_gen_ready_i(mac_trk_gen_ready_i),
      .mac_wr_gen_valid_i(mac_trk_gen_valid_i),
      .mac_wr_gen_rsp_i(mac_trk_gen_rsp_i),
      .wr_cache_req_valid_o(cache_valid[SIDE_WRITE]),
      .wr_cache_req_o(cache_req[SIDE_WRITE]),
      .cache_wr_req_ready_i(cache_ready[SIDE_WRITE]),
      .cache_wr_rsp_valid_i(cache_trk_rsp_valid_i && !is_read_slot(
          chk_slot_t'(cache_trk_rsp_i.tag)
      )),
      .cache_wr_rsp_i(cache_trk_rsp_i),
      .wr_mem_ar_valid_o(wr_ar_valid),
      .wr_mem_ar_o(wr_ar),
      .mem_wr_ar_ready_i(ar_out_free && !rd_ar_offer),
      .trk_mem_ar_valid_i(trk_mem_ar_valid_o),
      .trk_mem_ar_slot_i(trk_mem_ar_o.slot),
      .mem_trk_ar_shown_i(mem_trk_ar_shown_i),
      .mem_data_r_valid_i(mem_data_r_valid_i),
      .mem_data_r_i(mem_data_r_i),
      .trk_mem_aw_valid_o(trk_mem_aw_valid_o),
      .trk_mem_aw_o(trk_mem_aw_o),
      .mem_trk_aw_ready_i(mem_trk_aw_ready_i),
      .trk_mem_w_valid_o(trk_mem_w_valid_o),
      .trk_mem_w_o(trk_mem_w_o),
      .mem_trk_w_ready_i(mem_trk_w_ready_i),
      .mem_trk_b_valid_i(mem_trk_b_valid_i),
      .mem_trk_b_i(mem_trk_b_i),
      .trk_seq_ovf_valid_o(trk_seq_ovf_valid_o),
      .trk_seq_ovf_page_o(trk_seq_ovf_page_o),
      .seq_trk_ovf_ready_i(seq_trk_ovf_ready_i),
      .seq_trk_block_valid_i(seq_trk_block_valid_i),
      .seq_trk_block_page_i(seq_trk_block_page_i),
      .wr_page_busy_o(wr_page_busy),
      .wr_decrypted_o(wr_decrypted),
      .wr_discard_o(wr_discard),
      .wr_tag_lost_valid_o(wr_tag_lost_valid),
      .wr_tag_lost_slot_o(wr_tag_lost_slot)
  );

  // Users of the blocked page

  logic page_busy_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      page_busy_q <= 1'b0;
    end else if (page_busy_q || rd_page_busy || wr_page_busy) begin
      page_busy_q <= rd_page_busy || wr_page_busy;
    end
  end

  assign trk_seq_page_busy_o = page_busy_q;

  // Decrypted lines. A read counts at its matching check, a partial write when the increment
  // after its merge is answered.
  assign trk_ctrl_decrypted_lines_o = 2'(rd_decrypted) + 2'(wr_decrypted);

  // Counter manager, pad engine, tag masks and the cache take turns between the sides. A grant
  // that is not taken is held for the next cycle, because the arbiter alone would move to the
  // other side as soon as it asks and change a request that is already on offer.

  localparam int unsigned SHARE_CTR = 0;
  localparam int unsigned SHARE_PAD = 1;
  localparam int unsigned SHARE_MASK = 2;
  localparam int unsigned SHARE_CACHE = 3;
  localparam int unsigned NUM_SHARED = 4;

  logic [NUM_SHARED-1:0][1:0] share_valid;
  logic [NUM_SHARED-1:0] share_taken;
  logic [NUM_SHARED-1:0][1:0] share_grant;
  logic [NUM_SHARED-1:0] share_index;
  logic [NUM_SHARED-1:0] share_grant_valid;
  logic [NUM_SHARED-1:0] share_hold;

  assign share_valid[SHARE_CTR]   = ctr_valid;
  assign share_valid[SHARE_PAD]   = pad_valid;
  assign share_valid[SHARE_MASK]  = mask_valid;
  assign share_valid[SHARE_CACHE] = cache_valid;
  assign share_taken[SHARE_CTR]   = ctr_trk_ready_i;
  assign share_taken[SHARE_PAD]   = pad_trk_ready_i;
  assign share_taken[SHARE_MASK]  = mac_trk_mask_ready_i;
  assign share_taken[SHARE_CACHE] = cache_trk_req_ready_i;

  for (genvar i = 0; i < NUM_SHARED; i++) begin : g_share
    logic hold_q;
    logic hold_index_q;
    logic held;
    logic [1:0] request;

    assign held = hold_q && share_valid[i][hold_index_q];
    assign share_hold[i] = hold_q;
    assign request = held ? 2'b01 << hold_index_q : share_valid[i];

    bm_rr_arb #(
        .NUM_REQS(2)
    ) u_arb (
        .clk_i        (clk_gated),
        .rst_ni       (rst_ni),
        .req_i        (request),
        .advance_i    (share_taken[i]),
        .grant_o      (share_grant[i]),
        .grant_index_o(share_index[i]),
        .grant_valid_o(share_grant_valid[i])
    );

    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q <= 1'b0;
      end else if (hold_q || share_grant_valid[i]) begin
        hold_q <= share_grant_valid[i] && !share_taken[i];
      end
    end

    always_ff @(posedge clk_gated) begin
      if (hold_q || share_grant_valid[i]) begin
        hold_index_q <= share_index[i];
      end
    end
  end

  assign trk_ctr_valid_o = share_grant_valid[SHARE_CTR];
  assign trk_ctr_req_o = ctr_req[share_index[SHARE_CTR]];
  assign ctr_ready = share_grant[SHARE_CTR] & {2{ctr_trk_ready_i}};

  assign trk_pad_valid_o = share_grant_valid[SHARE_PAD];
  assign trk_pad_req_o = pad_req[share_index[SHARE_PAD]];
  assign pad_ready = share_grant[SHARE_PAD] & {2{pad_trk_ready_i}};

  assign trk_mac_mask_valid_o = share_grant_valid[SHARE_MASK];
  assign trk_mac_mask_o = mask_req[share_index[SHARE_MASK]];
  assign mask_ready = share_grant[SHARE_MASK] & {2{mac_trk_mask_ready_i}};

  assign trk_cache_req_valid_o = share_grant_valid[SHARE_CACHE];
  assign trk_cache_req_o = cache_req[share_index[SHARE_CACHE]];
  assign cache_ready = share_grant[SHARE_CACHE] & {2{cache_trk_req_ready_i}};

  // A read opens its check one cycle after its AR, before any beat can arrive, so the read
  // side opens first and the write side waits for a free cycle.
  assign trk_mac_open_valid_o = |open_valid;
  assign trk_mac_open_slot_o = open_valid[SIDE_READ] ? open_slot[SIDE_READ] : open_slot[SIDE_WRITE];
  assign wr_open_ready = !open_valid[SIDE_READ];

  // Each side hands on a stored tag exactly one cycle after the cache answered it, and the cache
  // answers one request a cycle, so the two never collide.
  assign trk_mac_tag_valid_o = |tag_valid;
  assign trk_mac_tag_slot_o = tag_valid[SIDE_READ] ? tag_slot[SIDE_READ] : tag_slot[SIDE_WRITE];
  assign trk_mac_tag_o = tag_valid[SIDE_READ] ? tag_value[SIDE_READ] : tag_value[SIDE_WRITE];

  // Data reads: the read side's fast path first, then old-line reads of partial writes. Both
  // leave through one output register, which the memory port passes to m_axi AR whenever its own
  // AR register is empty. The upstream AR then reaches m_axi a cycle after its handshake, and no
  // path runs from a port of the unit to another.
  logic   ar_out_load;
  logic   ar_out_data_load;
  logic   ar_out_valid_q;
  dn_ar_t ar_out_q;

  assign ar_out_free = !ar_out_valid_q || mem_trk_ar_ready_i;
  assign ar_out_load = ar_out_free && (rd_ar_valid || (wr_ar_valid && !rd_ar_offer));
  assign ar_out_data_load = ar_out_free && (rd_ar_offer || wr_ar_valid);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_out_valid_q <= 1'b0;
    end else if (ar_out_load || (ar_out_valid_q && mem_trk_ar_ready_i)) begin
      ar_out_valid_q <= ar_out_load;
    end
  end

  // Reset in full because the memory port shows this register on m_axi AR, ID included
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_out_q <= '0;
    end else if (ar_out_data_load) begin
      ar_out_q <= rd_ar_offer ? rd_ar : wr_ar;
    end
  end

  assign trk_mem_ar_valid_o = ar_out_valid_q;
  assign trk_mem_ar_o = ar_out_q;

  // Fault events. The upstream ID of every slot and the class of every write are kept from
  // allocation, and the line address comes from the side that owns the slot. A tag mismatch wins
  // over a lost tag write, which wins over a data error, in the same cycle. A data error that
  // loses is dropped, which control would count as lost anyway. Data and checks that a held
  // request drops on a blocked page are no faults, because the page may be rewritten under them.

  logic [NUM_CHK_SLOTS-1:0][S_ID_W-1:0] slot_id_q;
  logic [NUM_WRITE_TRACKERS-1:0] write_protected_q;
  logic tag_fault;
  logic read_fault;
  logic write_fault;
  logic lost_fault;
  logic lost_held_q;
  logic [WRITE_SLOT_W-1:0] lost_slot_q;
  logic [WRITE_SLOT_W-1:0] lost_slot;
  logic [NUM_CHK_SLOTS-1:0] slot_discard;
  logic fault_now;
  chk_slot_t fault_slot;
  line_addr_t fault_line;
  fault_type_e fault_type;
  logic fault_valid_q;
  fault_t fault_q;

  always_ff @(posedge clk_gated) begin
    if (rd_alloc_valid) begin
      slot_id_q[chk_slot_t'(rd_alloc_slot)] <= rd_alloc_req.id;
    end
    if (wr_alloc_valid) begin
      slot_id_q[write_chk_slot(wr_alloc_slot)] <= wr_alloc_req.id;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (wr_alloc_valid) begin
      write_protected_q[wr_alloc_slot] <= wr_alloc_req.kind == TRK_PROTECTED;
    end
  end

  always_comb begin
    slot_discard = '0;
    slot_discard[CHK_SLOT_WRITE_BASE-1:0] = rd_discard;
    slot_discard[CHK_SLOT_WRITE_BASE+:NUM_WRITE_TRACKERS] = wr_discard;
  end

  assign tag_fault = mac_trk_result_valid_i && !mac_trk_result_match_i
      && mac_trk_result_slot_i < chk_slot_t'(CHK_SLOT_REENC_BASE)
      && !slot_discard[mac_trk_result_slot_i];

  // Every R beat has its own response, so an error on any beat of a protected burst is kept until
  // the last beat, which records one fault for the read. Data bursts never interleave on m_axi.
  logic data_beat_err;
  logic data_burst_err_q;

  assign data_beat_err = mem_data_r_valid_i && !mem_data_r_i.pass
      && mem_data_r_i.resp != AXI_RESP_OKAY;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      data_burst_err_q <= 1'b0;
    end else if (mem_data_r_valid_i && (data_beat_err || data_burst_err_q)) begin
      data_burst_err_q <= !mem_data_r_i.last;
    end
  end

  assign read_fault = mem_data_r_valid_i && mem_data_r_i.last && !mem_data_r_i.pass
      && (data_beat_err || data_burst_err_q) && !slot_discard[mem_data_r_i.slot];
  assign write_fault = mem_trk_b_valid_i && mem_trk_b_i.resp != AXI_RESP_OKAY
      && write_protected_q[mem_trk_b_i.slot];

  // A lost tag write that meets a tag mismatch is held until it goes out rather than dropped,
  // because only its fault takes the block into the fail state that answers the write. One slot
  // at most loses its tag write per cycle, and a second one that meets a held one is dropped,
  // since the held fault brings the fail state anyway.
  assign lost_fault = wr_tag_lost_valid || lost_held_q;
  assign lost_slot = lost_held_q ? lost_slot_q : wr_tag_lost_slot;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_held_q <= 1'b0;
    end else if (lost_fault) begin
      lost_held_q <= tag_fault;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (tag_fault && wr_tag_lost_valid && !lost_held_q) begin
      lost_slot_q <= wr_tag_lost_slot;
    end
  end

  assign fault_now = tag_fault || lost_fault || read_fault || write_fault;

  always_comb begin
    if (tag_fault) begin
      fault_slot = mac_trk_result_slot_i;
      fault_type = FAULT_DATA_TAG;
    end else if (lost_fault) begin
      fault_slot = write_chk_slot(lost_slot);
      fault_type = FAULT_META_WRITE;
    end else if (read_fault) begin
      fault_slot = mem_data_r_i.slot;
      fault_type = FAULT_DATA_RESP;
    end else begin
      fault_slot = write_chk_slot(mem_trk_b_i.slot);
      fault_type = FAULT_DATA_RESP;
    end
    fault_line = is_read_slot(fault_slot) ? rd_active_line[READ_SLOT_W'(fault_slot)] :
        wr_active_line[WRITE_SLOT_W'(fault_slot)];
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
    end else if (fault_valid_q || fault_now) begin
      fault_valid_q <= fault_now;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (fault_now) begin
      fault_q.fault_type <= fault_type;
      fault_q.addr <= {fault_line, LINE_OFFSET_W'(0)};
      fault_q.write <= !is_read_slot(fault_slot);
      fault_q.id <= slot_id_q[fault_slot];
      fault_q.level <= '0;
      fault_q.fatal <= 1'b0;
    end
  end

  assign trk_ctrl_fault_valid_o = fault_valid_q;
  assign trk_ctrl_fault_o = fault_q;

  // A request is outstanding until its B or its last R beat has been taken upstream, and a write
  // tracker frees as its B enters the output register. The wipe writes every buffer.
  assign trk_ctrl_idle_o = rd_idle && (&wr_free) && !wr_alloc_valid && !s_axi_bvalid_o
      && !wipe_active_q;

  // The B of a freed write tracker and the requests that a fail left behind still wait in their
  // output registers, so every valid output keeps the clock running until it is taken. A ciphertext
  // beat on its way to the MAC engine belongs to a busy write tracker, and its valid, which the
  // fail bit gates, is left out to keep the control port off the clock gate. Pads and check
  // results of the sequencer's slots are broadcast here too, and they wake the unit as well,
  // because the slot numbers arrive too late for the clock gate.
  assign clock_enable = s_axi_arvalid_i || s_axi_awvalid_i || s_axi_wvalid_i || intake_load
      || ctrl_trk_wipe_i || wipe_active_q
      || !trk_ctrl_idle_o || s_axi_bvalid_o || ctr_trk_valid_i || pad_trk_valid_i
      || mac_trk_result_valid_i || mac_trk_gen_valid_i || cache_trk_rsp_valid_i
      || mem_data_r_valid_i || mem_trk_b_valid_i || trk_ctr_valid_o || trk_pad_valid_o
      || trk_mac_open_valid_o || trk_mac_mask_valid_o || trk_mac_tag_valid_o
      || trk_cache_req_valid_o || trk_mem_ar_valid_o || trk_mem_aw_valid_o || trk_mem_w_valid_o
      || (share_hold != '0) || fault_valid_q || lost_held_q || page_busy_q || trk_seq_ovf_valid_o;

endmodule
