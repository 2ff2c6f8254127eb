// Control unit assertions, bound into bm_ctrl
module bm_ctrl_checker
  import bm_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pwrite_i,
    input logic     [APB_ADDR_W-1:0] paddr_i,
    input logic     [APB_DATA_W-1:0] pwdata_i,
    input logic     [           3:0] pstrb_i,
    input logic     [APB_DATA_W-1:0] prdata_o,
    input logic                      pready_o,
    input logic                      pslverr_o,
    input logic                      key_valid_i,
    input aes_key_t                  key_enc_i,
    input aes_key_t                  key_mac_i,
    input logic                      key_ack_o,
    input logic                      irq_o,
    input cfg_t                      ctrl_cfg_o,
    input logic                      ctrl_trk_accept_o,
    input logic                      trk_ctrl_idle_i,
    input logic                      eng_ctrl_idle_i,
    input logic                      ctrl_flush_o,
    input logic                      ctrl_pad_key_load_o,
    input aes_key_t                  ctrl_pad_key_o,
    input logic                      ctrl_mac_key_load_o,
    input aes_key_t                  ctrl_mac_key_o,
    input logic                      ctrl_zeroize_o,
    input logic                      pad_ctrl_key_ready_i,
    input logic                      mac_ctrl_key_ready_i,
    input logic                      mode_changing,
    input logic                      keys_ready
);

  logic ack_given_q;

  // Set by an ack, cleared once the key manager has dropped valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_given_q <= 1'b0;
    end else if (key_ack_o || !key_valid_i) begin
      ack_given_q <= key_ack_o;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // The assertions sample rst_ni synchronously while the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Quiet ports in reset and in the release cycle
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_ni |-> !pready_o && !key_ack_o && !ctrl_trk_accept_o &&
      !ctrl_pad_key_load_o && !ctrl_flush_o);

  a_release_quiet :
  assert property (disable iff (1'b0) $rose(
      rst_ni
  ) |-> !pready_o && !key_ack_o && !ctrl_trk_accept_o);

  /* verilator lint_on SYNCASYNCNET */

  // APB4 master side
  a_apb_setup_to_access :
  assert property (psel_i && !penable_i |=> psel_i && penable_i);

  a_apb_held_until_ready :
  assert property (psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(
      {pwrite_i, paddr_i, pwdata_i, pstrb_i}
  ));

  // APB4 slave side
  a_apb_ready_in_access :
  assert property (pready_o |-> psel_i && penable_i);

  // An access phase that began before reset was released is answered a cycle later
  a_apb_one_wait_state :
  assert property (psel_i && penable_i && !pready_o && $past(rst_ni) |=> pready_o);

  a_apb_error_with_ready :
  assert property (pslverr_o |-> pready_o);

  a_apb_known :
  assert property (!$isunknown({pready_o, pslverr_o, irq_o, key_ack_o, ctrl_trk_accept_o}));

  a_apb_rdata_known :
  assert property (pready_o && !pwrite_i |-> !$isunknown(prdata_o));

  // Key port
  a_key_valid_held :
  assert property (key_valid_i && !key_ack_o |=> key_valid_i);

  a_key_stable :
  assert property (key_valid_i && !key_ack_o |=> $stable({key_enc_i, key_mac_i}));

  a_ack_with_valid :
  assert property (key_ack_o |-> key_valid_i && $past(key_valid_i));

  a_ack_only_in_bypass :
  assert property (key_ack_o |-> !ctrl_cfg_o.protect && $past(
      !ctrl_cfg_o.protect && !mode_changing
  ));

  a_one_ack_per_load :
  assert property (key_ack_o |-> !ack_given_q);

  a_load_with_ack :
  assert property (ctrl_pad_key_load_o == key_ack_o && ctrl_mac_key_load_o == key_ack_o);

  a_load_keys :
  assert property (key_ack_o |-> ctrl_pad_key_o == $past(
      key_enc_i
  ) && ctrl_mac_key_o == $past(
      key_mac_i
  ));

  a_engines_drop_ready :
  assert property (ctrl_pad_key_load_o |=> !pad_ctrl_key_ready_i && !mac_ctrl_key_ready_i);

  // Configuration and modes
  a_cfg_stable_while_protected :
  assert property (ctrl_cfg_o.protect && $past(ctrl_cfg_o.protect) |-> $stable(ctrl_cfg_o));

  a_cfg_regs_stable_while_changing :
  assert property (mode_changing && $past(
      mode_changing
  ) |-> $stable(
      {ctrl_cfg_o.region_base, ctrl_cfg_o.region_log2, ctrl_cfg_o.meta_base}
  ));

  a_accept_low_while_changing :
  assert property (mode_changing |-> !ctrl_trk_accept_o);

  a_protect_after_drain :
  assert property ($changed(
      ctrl_cfg_o.protect
  ) |-> $past(
      mode_changing && !ctrl_trk_accept_o && trk_ctrl_idle_i
  ));

  a_protect_needs_keys :
  assert property ($rose(ctrl_cfg_o.protect) |-> $past(keys_ready));

  a_no_fail_state :
  assert property (!ctrl_cfg_o.fail);

  // Leaving protected mode
  a_leave_zeroizes :
  assert property ($fell(ctrl_cfg_o.protect) |-> $past(ctrl_zeroize_o && ctrl_flush_o));

  a_zeroize_only_when_leaving :
  assert property (ctrl_zeroize_o |-> ctrl_cfg_o.protect ##1 !ctrl_cfg_o.protect);

  a_zeroize_clears_keys :
  assert property (ctrl_zeroize_o |=> ctrl_pad_key_o == '0 && ctrl_mac_key_o == '0 && !keys_ready);

  a_flush_only_when_idle :
  assert property (ctrl_flush_o |-> trk_ctrl_idle_i && eng_ctrl_idle_i && !ctrl_trk_accept_o);

  a_flush_pulse :
  assert property (ctrl_flush_o |=> !ctrl_flush_o);

  // Cover points
  c_key_ack :
  cover property (key_ack_o);

  c_refused_enable :
  cover property (mode_changing ##1 !mode_changing && !ctrl_cfg_o.protect);

  c_enter :
  cover property ($rose(ctrl_cfg_o.protect));

  c_leave :
  cover property ($fell(ctrl_cfg_o.protect));

  c_slave_error :
  cover property (pslverr_o);

endmodule
