// Control unit assertions, bound into bm_ctrl
module bm_ctrl_checker
  import bm_pkg::*;
#(
    parameter int unsigned FAULT_RECORD_W = 55,
    parameter int unsigned COUNT_W = 42,
    parameter int unsigned COUNT_HI_W = 16
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          psel_i,
    input logic                          penable_i,
    input logic                          pwrite_i,
    input logic     [    APB_ADDR_W-1:0] paddr_i,
    input logic     [    APB_DATA_W-1:0] pwdata_i,
    input logic     [               3:0] pstrb_i,
    input logic     [    APB_DATA_W-1:0] prdata_o,
    input logic                          pready_o,
    input logic                          pslverr_o,
    input logic                          key_valid_i,
    input aes_key_t                      key_enc_i,
    input aes_key_t                      key_mac_i,
    input logic                          key_ack_o,
    input logic                          irq_o,
    input cfg_t                          ctrl_cfg_o,
    input logic                          ctrl_trk_accept_o,
    input logic                          trk_ctrl_idle_i,
    input logic                          eng_ctrl_idle_i,
    input logic                          ctrl_flush_o,
    input logic                          ctrl_trk_wipe_o,
    input logic                          trk_ctrl_wiping_i,
    input logic                          ctrl_pad_key_load_o,
    input aes_key_t                      ctrl_pad_key_o,
    input logic                          ctrl_mac_key_load_o,
    input aes_key_t                      ctrl_mac_key_o,
    input logic                          ctrl_zeroize_o,
    input logic                          pad_ctrl_key_ready_i,
    input logic                          mac_ctrl_key_ready_i,
    input logic                          mode_changing,
    input logic                          keys_ready,
    input logic                          fail_i,
    input logic                          ctrl_fail_o,
    input logic     [NUM_FAULT_SRCS-1:0] src_ctrl_fault_valid_i,
    input logic                          fail_input,
    input logic                          count_enable,
    input logic                          fault_valid,
    input logic                          fault_lost,
    input logic     [FAULT_RECORD_W-1:0] fault_record,
    input logic     [       COUNT_W-1:0] decrypted_lines,
    input logic     [       COUNT_W-1:0] validated_lines,
    input logic     [    COUNT_HI_W-1:0] decrypted_high,
    input logic     [    COUNT_HI_W-1:0] validated_high
);

  localparam logic [APB_ADDR_W-1:0] REG_FAULT_ADDR_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_ADDR_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_INFO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_DECRYPTED_LO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_DECRYPTED_HI = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_VALIDATED_LO = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_VALIDATED_HI = 12'h05C;
  localparam int unsigned COUNT_LO_W = APB_DATA_W - LINE_OFFSET_W;

  logic ack_given_q;
  logic read_done;
  logic any_fault;
  logic fault_valid_q;
  logic [2:0] fault_read_now;
  logic [2:0] fault_read_q;
  logic fault_release;
  cfg_t cfg_without_fail;

  // Set by an ack, cleared once the key manager has dropped valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_given_q <= 1'b0;
    end else if (key_ack_o || !key_valid_i) begin
      ack_given_q <= key_ack_o;
    end
  end

  // Reads of a record that was valid when the read was taken, and the release they cause
  assign read_done = pready_o && !pwrite_i && !pslverr_o;
  assign any_fault = |src_ctrl_fault_valid_i || fail_input;
  assign fault_read_now[0] = read_done && fault_valid_q && paddr_i == REG_FAULT_ADDR_LO;
  assign fault_read_now[1] = read_done && fault_valid_q && paddr_i == REG_FAULT_ADDR_HI;
  assign fault_read_now[2] = read_done && fault_valid_q && paddr_i == REG_FAULT_INFO;
  assign fault_release = fault_valid_q && &(fault_read_q | fault_read_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_read_q  <= '0;
    end else begin
      fault_valid_q <= fault_valid;
      fault_read_q  <= fault_release ? '0 : fault_read_q | fault_read_now;
    end
  end

  always_comb begin
    cfg_without_fail = ctrl_cfg_o;
    cfg_without_fail.fail = 1'b0;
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
  assert property (key_ack_o |-> !ctrl_cfg_o.protect && !ctrl_cfg_o.fail && $past(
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
  assert property (ctrl_cfg_o.protect && $past(ctrl_cfg_o.protect) |-> $stable(cfg_without_fail));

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

  // Fail state
  a_fail_sticky :
  assert property ($past(ctrl_cfg_o.fail) |-> ctrl_cfg_o.fail);

  a_fail_output :
  assert property (ctrl_fail_o == ctrl_cfg_o.fail);

  a_fail_has_cause :
  assert property ($rose(ctrl_cfg_o.fail) |-> $past(|src_ctrl_fault_valid_i) || $past(fail_i, 3));

  a_fail_zeroizes :
  assert property ($rose(ctrl_cfg_o.fail) |-> ctrl_zeroize_o);

  a_fail_accepts_after_drain :
  assert property (ctrl_cfg_o.fail && !mode_changing |-> ctrl_trk_accept_o);

  // Leaving protected mode. The keys go with the flush, and protection ends once the tracker
  // has wiped its buffers after it.
  a_leave_zeroizes :
  assert property ($fell(
      ctrl_cfg_o.protect
  ) |-> !keys_ready && ctrl_pad_key_o == '0 && ctrl_mac_key_o == '0);

  a_leave_after_wipe :
  assert property ($fell(ctrl_cfg_o.protect) |-> $past(!trk_ctrl_wiping_i));

  a_zeroize_only_when_leaving :
  assert property (ctrl_zeroize_o && !$rose(
      ctrl_cfg_o.fail
  ) |-> ctrl_cfg_o.protect && ctrl_flush_o);

  // Buffer wipe
  a_wipe_with_flush :
  assert property (ctrl_trk_wipe_o == ctrl_flush_o);

  a_no_accept_while_wiping :
  assert property (trk_ctrl_wiping_i |=> !ctrl_trk_accept_o);

  a_changing_while_wiping :
  assert property (trk_ctrl_wiping_i |=> mode_changing);

  a_zeroize_clears_keys :
  assert property (ctrl_zeroize_o |=> ctrl_pad_key_o == '0 && ctrl_mac_key_o == '0 && !keys_ready);

  a_flush_only_when_idle :
  assert property (ctrl_flush_o |-> $past(
      trk_ctrl_idle_i && eng_ctrl_idle_i
  ) && !ctrl_trk_accept_o);

  a_flush_pulse :
  assert property (ctrl_flush_o |=> !ctrl_flush_o);

  // Fault record
  a_fault_locked :
  assert property (fault_valid_q && !fault_release |-> fault_valid && $stable(fault_record));

  a_fault_released :
  assert property (fault_release && !$past(any_fault) |-> !fault_valid && !fault_lost);

  a_fault_captured :
  assert property (!fault_valid_q && $past(any_fault) |-> fault_valid);

  a_lost_only_while_locked :
  assert property (fault_lost |-> fault_valid);

  a_lost_needs_fault :
  assert property ($rose(fault_lost) |-> $past(any_fault));

  // Byte counters
  a_decrypted_monotonic :
  assert property (decrypted_lines >= $past(decrypted_lines));

  a_validated_monotonic :
  assert property (validated_lines >= $past(validated_lines));

  a_count_only_when_enabled :
  assert property (!$past(count_enable) |-> $stable({decrypted_lines, validated_lines}));

  a_decrypted_low_captures_high :
  assert property (read_done && paddr_i == REG_DECRYPTED_LO |-> decrypted_high == $past(
      decrypted_lines[COUNT_W-1:COUNT_LO_W]
  ) && prdata_o == {$past(
      decrypted_lines[COUNT_LO_W-1:0]
  ), LINE_OFFSET_W'(0)});

  a_validated_low_captures_high :
  assert property (read_done && paddr_i == REG_VALIDATED_LO |-> validated_high == $past(
      validated_lines[COUNT_W-1:COUNT_LO_W]
  ) && prdata_o == {$past(
      validated_lines[COUNT_LO_W-1:0]
  ), LINE_OFFSET_W'(0)});

  a_decrypted_high_read :
  assert property (read_done && paddr_i == REG_DECRYPTED_HI |-> prdata_o == APB_DATA_W'($past(
      decrypted_high
  )));

  a_validated_high_read :
  assert property (read_done && paddr_i == REG_VALIDATED_HI |-> prdata_o == APB_DATA_W'($past(
      validated_high
  )));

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

  c_fail :
  cover property ($rose(ctrl_cfg_o.fail));

  c_fail_while_changing :
  cover property (mode_changing && !ctrl_cfg_o.fail ##1 ctrl_cfg_o.fail);

  c_fault_lost :
  cover property ($rose(fault_lost));

  c_release_and_capture :
  cover property (fault_release && $past(any_fault) && fault_valid);

endmodule
