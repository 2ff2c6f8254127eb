// Samples the unit clock-gate enables and the AES stage enables of bm_top for the power tests
module bm_tb_power_probe #(
    parameter int unsigned PAD_STAGES = 11,
    parameter int unsigned MASK_CORES = 3
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    // Clock gates of the units outside control
    input logic                  trk_clock_enable_i,
    input logic                  pad_clock_enable_i,
    input logic                  mac_clock_enable_i,
    input logic                  mem_clock_enable_i,
    input logic                  ctr_clock_enable_i,
    input logic                  cache_clock_enable_i,
    input logic                  mac_share_clock_enable_i,
    input logic                  tree_clock_enable_i,
    input logic                  seq_clock_enable_i,
    // AES stage enables
    input logic [PAD_STAGES-1:0] pad_stage_enable_i,
    input logic [MASK_CORES-1:0] mask_core_enable_i
);
  int unsigned pad_active;
  int unsigned mask_active;

  assign pad_active  = $countones(pad_stage_enable_i);
  assign mask_active = $countones(mask_core_enable_i);

  initial begin
    bm_tb_power_pkg::watch("u_req_tracker clock gate");
    bm_tb_power_pkg::watch("u_pad_engine clock gate");
    bm_tb_power_pkg::watch("u_mac_engine clock gate");
    bm_tb_power_pkg::watch("u_mem_port clock gate");
    bm_tb_power_pkg::watch("u_ctr_mgr clock gate");
    bm_tb_power_pkg::watch("u_meta_cache clock gate");
    bm_tb_power_pkg::watch("u_mac_share clock gate");
    bm_tb_power_pkg::watch("u_tree_engine clock gate");
    bm_tb_power_pkg::watch("u_reenc_seq clock gate");
  end

  // Inputs settle half a cycle before the edge that takes them, and an unknown enable counts
  always @(negedge clk_i) begin
    if (rst_ni === 1'b1) begin
      if (trk_clock_enable_i !== 1'b0) bm_tb_power_pkg::enabled("u_req_tracker clock gate");
      if (pad_clock_enable_i !== 1'b0) bm_tb_power_pkg::enabled("u_pad_engine clock gate");
      if (mac_clock_enable_i !== 1'b0) bm_tb_power_pkg::enabled("u_mac_engine clock gate");
      if (mem_clock_enable_i !== 1'b0) bm_tb_power_pkg::enabled("u_mem_port clock gate");
      if (ctr_clock_enable_i !== 1'b0) bm_tb_power_pkg::enabled("u_ctr_mgr clock gate");
      if (cache_clock_enable_i !== 1'b0) bm_tb_power_pkg::enabled("u_meta_cache clock gate");
      if (mac_share_clock_enable_i !== 1'b0) bm_tb_power_pkg::enabled("u_mac_share clock gate");
      if (tree_clock_enable_i !== 1'b0) bm_tb_power_pkg::enabled("u_tree_engine clock gate");
      if (seq_clock_enable_i !== 1'b0) bm_tb_power_pkg::enabled("u_reenc_seq clock gate");
      bm_tb_power_pkg::stage_sample(pad_active, PAD_STAGES, mask_active, MASK_CORES);
    end
  end

  // The RAM probes report at the same falling edge, so the cycle closes at the rising one
  always @(posedge clk_i) bm_tb_power_pkg::close_cycle(rst_ni !== 1'b1);
endmodule

bind bm_top bm_tb_power_probe u_tb_power_probe (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_n),
    .trk_clock_enable_i      (u_req_tracker.clock_enable),
    .pad_clock_enable_i      (u_pad_engine.clock_enable),
    .mac_clock_enable_i      (u_mac_engine.clock_enable),
    .mem_clock_enable_i      (u_mem_port.clock_enable),
    .ctr_clock_enable_i      (u_ctr_mgr.clock_enable),
    .cache_clock_enable_i    (u_meta_cache.clock_enable),
    .mac_share_clock_enable_i(u_mac_share.clock_enable),
    .tree_clock_enable_i     (u_tree_engine.clock_enable),
    .seq_clock_enable_i      (u_reenc_seq.clock_enable),
    .pad_stage_enable_i      (u_pad_engine.stage_enable),
    .mask_core_enable_i      (u_mac_engine.u_mask.core_enable)
);
