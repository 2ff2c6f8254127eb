// Re-encryption sequencer unit testbench with the real pad and MAC engines
module tb_reenc_seq;
  import bm_pkg::*;
  import reenc_seq_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 600000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  reenc_seq_if bus (.clk(clk));

  initial bus.cycle = 0;
  always @(posedge clk) bus.cycle <= bus.cycle + 1;

  // Pad engine
  logic pad_valid;
  pad_req_t pad_req;
  logic pad_ready;
  logic pad_rsp_valid;
  pad_rsp_t pad_rsp;
  logic pad_busy;

  bm_pad_engine u_pad (
      .clk_i               (clk),
      .rst_ni              (bus.rst_n),
      .ctrl_pad_key_load_i (bus.key_load),
      .ctrl_pad_key_i      (bus.enc_key),
      .ctrl_pad_zeroize_i  (bus.engine_zeroize),
      .pad_ctrl_key_ready_o(bus.pad_key_ready),
      .req_pad_valid_i     (pad_valid),
      .req_pad_req_i       (pad_req),
      .pad_req_ready_o     (pad_ready),
      .pad_rsp_valid_o     (pad_rsp_valid),
      .pad_rsp_o           (pad_rsp),
      .pad_ctrl_busy_o     (pad_busy)
  );

  // MAC engine, fed with the sequencer's read beats as the top level does. The testbench stalls
  // open and tag at random, as a share in front of the engine may.
  logic open_valid;
  chk_slot_t open_slot;
  logic mask_valid;
  mac_chk_req_t mask;
  logic mask_ready;
  logic tag_valid;
  chk_slot_t tag_slot;
  tag_t tag;
  logic result_valid;
  chk_slot_t result_slot;
  logic result_match;
  logic gen_valid;
  mac_gen_beat_t gen_beat;
  logic gen_ready;
  logic gen_rsp_valid;
  mac_gen_rsp_t gen_rsp;
  logic mac_busy;

  bm_mac_engine u_mac (
      .clk_i                 (clk),
      .rst_ni                (bus.rst_n),
      .ctrl_mac_key_load_i   (bus.key_load),
      .ctrl_mac_key_i        (bus.mac_key),
      .ctrl_mac_zeroize_i    (bus.engine_zeroize),
      .mac_ctrl_key_ready_o  (bus.mac_key_ready),
      .chk_mac_open_valid_i  (open_valid && bus.open_ready),
      .chk_mac_open_slot_i   (open_slot),
      .chk_mac_mask_valid_i  (mask_valid),
      .chk_mac_mask_i        (mask),
      .mac_chk_mask_ready_o  (mask_ready),
      .chk_mac_tag_valid_i   (tag_valid && bus.tag_ready),
      .chk_mac_tag_slot_i    (tag_slot),
      .chk_mac_tag_i         (tag),
      .mem_mac_rbeat_valid_i (bus.r_valid),
      .mem_mac_rbeat_slot_i  (CHK_SLOT_W'(CHK_SLOT_REENC_BASE) + CHK_SLOT_W'(bus.r.index[1:0])),
      .mem_mac_rbeat_index_i (bus.r.beat),
      .mem_mac_rbeat_data_i  (bus.r.data),
      .mac_chk_result_valid_o(result_valid),
      .mac_chk_result_slot_o (result_slot),
      .mac_chk_result_match_o(result_match),
      .gen_mac_beat_valid_i  (gen_valid),
      .gen_mac_beat_i        (gen_beat),
      .mac_gen_beat_ready_o  (gen_ready),
      .mac_gen_valid_o       (gen_rsp_valid),
      .mac_gen_rsp_o         (gen_rsp),
      .mac_mem_rready_hold_o (bus.mac_hold),
      .mac_ctrl_busy_o       (mac_busy)
  );

  bm_reenc_seq dut (
      .clk_i                 (clk),
      .rst_ni                (bus.rst_n),
      .cfg_i                 (bus.cfg),
      .ctrl_zeroize_i        (bus.zeroize),
      .seq_ctrl_busy_o       (bus.busy),
      .seq_ctrl_fault_valid_o(bus.fault_valid),
      .seq_ctrl_fault_o      (bus.fault),
      .trk_seq_ovf_valid_i   (bus.ovf_valid),
      .trk_seq_ovf_page_i    (bus.ovf_page),
      .seq_trk_ovf_ready_o   (bus.ovf_ready),
      .trk_seq_page_busy_i   (bus.page_busy),
      .seq_trk_block_valid_o (bus.block_valid),
      .seq_trk_block_page_o  (bus.block_page),
      .seq_cache_req_valid_o (bus.cache_req_valid),
      .seq_cache_req_o       (bus.cache_req),
      .cache_seq_req_ready_i (bus.cache_req_ready),
      .cache_seq_rsp_valid_i (bus.cache_rsp_valid),
      .cache_seq_rsp_i       (bus.cache_rsp),
      .seq_pad_valid_o       (pad_valid),
      .seq_pad_req_o         (pad_req),
      .pad_seq_ready_i       (pad_ready),
      .pad_seq_valid_i       (pad_rsp_valid),
      .pad_seq_rsp_i         (pad_rsp),
      .seq_mac_open_valid_o  (open_valid),
      .seq_mac_open_slot_o   (open_slot),
      .mac_seq_open_ready_i  (bus.open_ready),
      .seq_mac_mask_valid_o  (mask_valid),
      .seq_mac_mask_o        (mask),
      .mac_seq_mask_ready_i  (mask_ready),
      .seq_mac_tag_valid_o   (tag_valid),
      .seq_mac_tag_slot_o    (tag_slot),
      .seq_mac_tag_o         (tag),
      .mac_seq_tag_ready_i   (bus.tag_ready),
      .mac_seq_result_valid_i(result_valid),
      .mac_seq_result_slot_i (result_slot),
      .mac_seq_result_match_i(result_match),
      .seq_mac_gen_valid_o   (gen_valid),
      .seq_mac_gen_beat_o    (gen_beat),
      .mac_seq_gen_ready_i   (gen_ready),
      .mac_seq_gen_valid_i   (gen_rsp_valid),
      .mac_seq_gen_rsp_i     (gen_rsp),
      .seq_mem_ar_valid_o    (bus.ar_valid),
      .seq_mem_ar_o          (bus.ar),
      .mem_seq_ar_ready_i    (bus.ar_ready),
      .mem_seq_r_valid_i     (bus.r_valid),
      .mem_seq_r_i           (bus.r),
      .seq_mem_aw_valid_o    (bus.aw_valid),
      .seq_mem_aw_o          (bus.aw),
      .mem_seq_aw_ready_i    (bus.aw_ready),
      .seq_mem_w_valid_o     (bus.w_valid),
      .seq_mem_w_o           (bus.w),
      .mem_seq_w_ready_i     (bus.w_ready),
      .mem_seq_b_valid_i     (bus.b_valid),
      .mem_seq_b_i           (bus.b)
  );

  logic unused_busy;
  assign unused_busy = pad_busy ^ mac_busy;

  assign bus.clock_enable = dut.clock_enable;
  assign bus.slot_active = dut.slot_active;

  initial begin
    reenc_env env;
    env = new(bus);
    env.run();
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
    $display("FAIL watchdog");
    $finish;
  end
endmodule
