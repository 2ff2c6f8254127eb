// Control unit: the APB register file and the mode machine, which owns keys and the fail state
module bm_ctrl
  import bm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    // The register file has no privileged view, so the protection attributes are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    input  logic     key_valid_i,
    input  aes_key_t key_enc_i,
    input  aes_key_t key_mac_i,
    output logic     key_ack_o,

    input  logic fail_i,
    output logic irq_o,

    output cfg_t ctrl_cfg_o,
    output logic ctrl_trk_accept_o,
    input  logic trk_ctrl_idle_i,
    input  logic eng_ctrl_idle_i,
    output logic ctrl_flush_o,
    output logic ctrl_trk_wipe_o,
    input  logic trk_ctrl_wiping_i,

    output logic     ctrl_pad_key_load_o,
    output aes_key_t ctrl_pad_key_o,
    output logic     ctrl_mac_key_load_o,
    output aes_key_t ctrl_mac_key_o,
    output logic     ctrl_zeroize_o,
    input  logic     pad_ctrl_key_ready_i,
    input  logic     mac_ctrl_key_ready_i,

    input  logic   [NUM_FAULT_SRCS-1:0] src_ctrl_fault_valid_i,
    input  fault_t                      src_ctrl_fault_i          [NUM_FAULT_SRCS],
    input  logic   [               1:0] trk_ctrl_decrypted_lines_i,
    input  logic   [               1:0] src_ctrl_validated_lines_i,
    input  logic   [ NUM_BUSY_SRCS-1:0] unit_ctrl_busy_i
);

  logic active_q;

  logic [1:0] mode_regs_mode;
  logic keys_ready;
  logic mode_changing;
  logic mode_regs_wiping;
  logic mode_regs_ctrl_open;
  logic mode_regs_config_open;
  logic [3:0] mode_regs_refuse_reason;
  logic mode_regs_refused;
  logic mode_regs_done;
  logic mode_regs_key_loaded;
  logic mode_regs_fail_entered;
  logic mode_regs_fail_input;
  logic mode_regs_count_enable;

  logic regs_mode_ctrl_write;
  logic regs_mode_bypass;
  logic [AXI_ADDR_W-1:0] regs_mode_region_base;
  logic [REGION_LOG2_W-1:0] regs_mode_region_log2;
  logic [AXI_ADDR_W-1:0] regs_mode_meta_base;
  logic regs_mode_fail_fault;
  logic eng_regs_idle;

  // Out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (!active_q) begin
      active_q <= 1'b1;
    end
  end

  // The flush, which is also the wipe request, a zeroize and a key load clock registers in other
  // units, so STATUS.IDLE does not count those cycles as idle
  assign eng_regs_idle = eng_ctrl_idle_i && !ctrl_flush_o && !ctrl_zeroize_o
      && !ctrl_pad_key_load_o && !ctrl_mac_key_load_o;

  bm_ctrl_regs u_regs (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .active_i                  (active_q),
      .psel_i                    (psel_i),
      .penable_i                 (penable_i),
      .pwrite_i                  (pwrite_i),
      .paddr_i                   (paddr_i),
      .pwdata_i                  (pwdata_i),
      .pstrb_i                   (pstrb_i),
      .prdata_o                  (prdata_o),
      .pready_o                  (pready_o),
      .pslverr_o                 (pslverr_o),
      .irq_o                     (irq_o),
      .mode_regs_mode_i          (mode_regs_mode),
      .mode_regs_keys_ready_i    (keys_ready),
      .mode_regs_changing_i      (mode_changing),
      .mode_regs_wiping_i        (mode_regs_wiping),
      .mode_regs_ctrl_open_i     (mode_regs_ctrl_open),
      .mode_regs_config_open_i   (mode_regs_config_open),
      .mode_regs_refuse_reason_i (mode_regs_refuse_reason),
      .mode_regs_refused_i       (mode_regs_refused),
      .mode_regs_done_i          (mode_regs_done),
      .mode_regs_key_loaded_i    (mode_regs_key_loaded),
      .mode_regs_fail_entered_i  (mode_regs_fail_entered),
      .mode_regs_fail_input_i    (mode_regs_fail_input),
      .mode_regs_count_enable_i  (mode_regs_count_enable),
      .regs_mode_ctrl_write_o    (regs_mode_ctrl_write),
      .regs_mode_bypass_o        (regs_mode_bypass),
      .regs_mode_region_base_o   (regs_mode_region_base),
      .regs_mode_region_log2_o   (regs_mode_region_log2),
      .regs_mode_meta_base_o     (regs_mode_meta_base),
      .regs_mode_fail_fault_o    (regs_mode_fail_fault),
      .src_ctrl_fault_valid_i    (src_ctrl_fault_valid_i),
      .src_ctrl_fault_i          (src_ctrl_fault_i),
      .trk_ctrl_decrypted_lines_i(trk_ctrl_decrypted_lines_i),
      .src_ctrl_validated_lines_i(src_ctrl_validated_lines_i),
      .unit_ctrl_busy_i          (unit_ctrl_busy_i),
      .trk_ctrl_idle_i           (trk_ctrl_idle_i),
      .eng_ctrl_idle_i           (eng_regs_idle)
  );

  bm_ctrl_mode u_mode (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .active_i                 (active_q),
      .regs_mode_ctrl_write_i   (regs_mode_ctrl_write),
      .regs_mode_bypass_i       (regs_mode_bypass),
      .regs_mode_region_base_i  (regs_mode_region_base),
      .regs_mode_region_log2_i  (regs_mode_region_log2),
      .regs_mode_meta_base_i    (regs_mode_meta_base),
      .regs_mode_fail_fault_i   (regs_mode_fail_fault),
      .mode_regs_mode_o         (mode_regs_mode),
      .mode_regs_keys_ready_o   (keys_ready),
      .mode_regs_changing_o     (mode_changing),
      .mode_regs_wiping_o       (mode_regs_wiping),
      .mode_regs_ctrl_open_o    (mode_regs_ctrl_open),
      .mode_regs_config_open_o  (mode_regs_config_open),
      .mode_regs_refuse_reason_o(mode_regs_refuse_reason),
      .mode_regs_refused_o      (mode_regs_refused),
      .mode_regs_done_o         (mode_regs_done),
      .mode_regs_key_loaded_o   (mode_regs_key_loaded),
      .mode_regs_fail_entered_o (mode_regs_fail_entered),
      .mode_regs_fail_input_o   (mode_regs_fail_input),
      .mode_regs_count_enable_o (mode_regs_count_enable),
      .key_valid_i              (key_valid_i),
      .key_enc_i                (key_enc_i),
      .key_mac_i                (key_mac_i),
      .key_ack_o                (key_ack_o),
      .fail_i                   (fail_i),
      .ctrl_cfg_o               (ctrl_cfg_o),
      .ctrl_trk_accept_o        (ctrl_trk_accept_o),
      .trk_ctrl_idle_i          (trk_ctrl_idle_i),
      .eng_ctrl_idle_i          (eng_ctrl_idle_i),
      .ctrl_flush_o             (ctrl_flush_o),
      .ctrl_trk_wipe_o          (ctrl_trk_wipe_o),
      .trk_ctrl_wiping_i        (trk_ctrl_wiping_i),
      .ctrl_pad_key_load_o      (ctrl_pad_key_load_o),
      .ctrl_pad_key_o           (ctrl_pad_key_o),
      .ctrl_mac_key_load_o      (ctrl_mac_key_load_o),
      .ctrl_mac_key_o           (ctrl_mac_key_o),
      .ctrl_zeroize_o           (ctrl_zeroize_o),
      .pad_ctrl_key_ready_i     (pad_ctrl_key_ready_i),
      .mac_ctrl_key_ready_i     (mac_ctrl_key_ready_i)
  );

endmodule
