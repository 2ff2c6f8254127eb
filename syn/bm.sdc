# Blida-MEE timing constraints (ASAP7, times in ps)

# 360 MHz is 2,777.8 ps, rounded down
set clock_period 2777

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Every unit is laid out alone with its own clock tree, and its ports are timed against a virtual
# clock whose edge is the clock edge at the units' clk_i pins. The top-level clock wiring is taken
# to reach every unit's clk_i at the same time. It is not measured, because the top level is
# never laid out.
create_clock -name clk_io -period $clock_period

# Until the tree is built, the unit's own registers get a typical insertion delay as an ideal
# latency. Once the clock is propagated after tree synthesis, the real insertion delay replaces
# it.
set_clock_latency 175 [get_clocks clk_i]

# Border budgets
#
# Each net between two units has a handoff time, counted from the clock edge at the units' clk_i
# pins. The driving unit must present the data at its output by the handoff time, and every
# receiving unit may assume it at its input a wire allowance later. For a net with handoff time
# T the two sides get
#
#   output, driving unit    set_output_delay -max (period - T)
#   input, receiving unit   set_input_delay -max (T + wire)
#
# and the two delays add up to period + wire. Each layout times its side from its own
# propagated clock tree, so the real path is covered whatever the two trees are. A driver with a
# late tree has that much less time before T, and a receiver with a late tree that much more
# after T + wire. For example a net with the default handoff time of 1,450 ps leaves 1,177 ps
# after the 150 ps wire for the receiver's logic up to an edge at its clk_i pin.
#
# A unit that passes a net straight through (the downstream R channel through the memory port,
# a request through one of the shares, a busy flag through the glue) is held between the handoff
# time of its input net plus the wire and the handoff time of its output net, so handoff times
# rise along such a chain.
#
# The block's own ports face other blocks of the chip on the same clock and are budgeted the same
# way. Its inputs are taken to come from registers in the neighbouring block (600 ps), and its
# outputs must be valid by the default handoff time. The wire allowance then covers the route
# from the neighbour to the unit pin inside the block, and the hold handoff below holds at these
# ports too.
#
# The wire allowance covers a buffered route between two units placed next to each other. It is
# not measured, because the top level is never laid out.
set wire_late 150

# Hold uses one handoff time for every net, so a pass-through unit, whose logic can only delay a
# change, needs no hold budget of its own. A driving unit must hold its outputs until
# hold_handoff after the edge, and a receiving unit may assume its inputs hold that long, with no
# wire delay counted:
#
#   output, driving unit    set_output_delay -min (-hold_handoff)
#   input, receiving unit   set_input_delay -min (hold_handoff + wire_early)
set hold_handoff 80
set wire_early 0

# Handoff times
#
# The times were set from the shortest logic depth on each side of every border over several
# syntheses of each unit alone, under looser and tighter budgets. We made the smallest slack over
# all borders and chains as large as it could be, then the next smallest, and so on, with the
# block's ports as stated, and rounded to 50 ps. Pass-through units whose logic is a gate or two
# (the glue and the shares) were held to their own delay plus 100 ps for their port buffers, so
# a chain that is short of time is never charged to them.
# The walk offers between the metadata cache and the tree engine (the preferences, the offer,
# its ready and the pass-back) were set from the slacks of both units' layouts instead. Hold
# repair puts up to 250 ps of buffers behind an input that feeds a register under a deep clock
# tree, which a synthesis estimate does not see, so a late input costs more than its logic.
# Nets not listed take the default. Both ends of a net are listed under the same time, and the
# border check (syn/budget_check.py) fails where they are not.
set handoff_default 1450
set handoff_block_input 600

set handoff_ports(550) {
  cfg_i ctrl_cfg_o ctrl_fail_i
}
set handoff_ports(600) {
  ctr_ctrl_busy_i ctr_ctrl_busy_o ctrl_flush_i ctrl_flush_o ctrl_trk_wipe_i ctrl_trk_wipe_o fail_i
  key_enc_i key_mac_i key_valid_i m_axi_arready_i m_axi_awready_i m_axi_bid_i m_axi_bresp_i
  m_axi_bvalid_i m_axi_rdata_i m_axi_rid_i m_axi_rlast_i m_axi_rresp_i m_axi_rvalid_i m_axi_wready_i
  mem_ctrl_eng_idle_i mem_ctrl_eng_idle_o mem_trk_ar_shown_i mem_trk_ar_shown_o paddr_i penable_i
  pprot_i psel_i pstrb_i pwdata_i pwrite_i s_axi_araddr_i s_axi_arburst_i s_axi_arcache_i
  s_axi_arid_i s_axi_arlen_i s_axi_arlock_i s_axi_arprot_i s_axi_arqos_i s_axi_arsize_i
  s_axi_arvalid_i s_axi_awaddr_i s_axi_awburst_i s_axi_awcache_i s_axi_awid_i s_axi_awlen_i
  s_axi_awlock_i s_axi_awprot_i s_axi_awqos_i s_axi_awsize_i s_axi_awvalid_i s_axi_bready_i
  s_axi_rready_i s_axi_wdata_i s_axi_wlast_i s_axi_wstrb_i s_axi_wvalid_i seq_ctrl_busy_i
  seq_ctrl_busy_o
}
set handoff_ports(700) {
  ctrl_mac_zeroize_i ctrl_pad_zeroize_i ctrl_zeroize_i ctrl_zeroize_o seq_trk_block_page_i
  seq_trk_block_page_o
}
set handoff_ports(750) {
  mac_mem_rready_hold_i mac_mem_rready_hold_o seq_trk_block_valid_i seq_trk_block_valid_o
  trk_mem_aw_valid_i trk_mem_aw_valid_o
}
set handoff_ports(800) {
  cache_ctrl_idle_i cache_ctrl_idle_o cache_mem_aw_valid_o ctr_trk_rsp_i ctr_trk_rsp_o
  ctr_trk_valid_i ctr_trk_valid_o eng_mem_aw_valid_i seq_mem_aw_valid_o tree_ctrl_busy_i
  tree_ctrl_busy_o tree_mem_aw_valid_o
}
set handoff_ports(850) {
  cache_cli_req_ready_o cache_ctr_req_ready_i cache_seq_req_ready_i cache_tree_req_ready_i
  cache_trk_req_ready_i ctrl_pad_key_load_i ctrl_pad_key_load_o tree_cache_verify_prefer_mshr_i
  tree_cache_verify_prefer_mshr_o trk_mem_ar_i trk_mem_ar_o trk_mem_ar_valid_i trk_mem_ar_valid_o
}
set handoff_ports(900) {
  mac_chk_result_valid_o mac_gen_rsp_i mac_gen_rsp_o mac_gen_valid_i mac_gen_valid_o
  mac_seq_result_valid_i mac_trk_result_valid_i src_ctrl_validated_lines_i trk_ctr_req_i
  trk_ctr_req_o trk_mac_tag_valid_i trk_mac_tag_valid_o trk_mem_pass_rready_i trk_mem_pass_rready_o
}
set handoff_ports(950) {
  trk_mac_open_valid_i trk_mac_open_valid_o trk_mem_aw_i trk_mem_aw_o
}
set handoff_ports(1000) {
  cache_cli_rsp_o cache_cli_rsp_valid_o cache_ctr_rsp_i cache_ctr_rsp_valid_i cache_mem_ar_valid_o
  cache_seq_rsp_i cache_seq_rsp_valid_i cache_tree_rsp_i cache_tree_rsp_valid_i cache_trk_rsp_i
  cache_trk_rsp_valid_i eng_mem_ar_valid_i seq_mac_open_slot_i seq_mac_open_slot_o
  seq_mac_open_valid_i seq_mac_open_valid_o seq_mac_tag_slot_i seq_mac_tag_slot_o seq_mem_ar_valid_o
  tree_mem_ar_valid_o trk_ctrl_idle_i trk_ctrl_idle_o trk_mac_open_slot_i trk_mac_open_slot_o
  trk_mac_tag_slot_i trk_mac_tag_slot_o
}
set handoff_ports(1100) {
  cache_tree_line_valid_i cache_tree_line_valid_o pad_rsp_o pad_seq_rsp_i pad_trk_rsp_i
  seq_mac_tag_valid_i seq_mac_tag_valid_o
}
set handoff_ports(1150) {
  eng_ctrl_idle_i eng_ctrl_idle_o mac_chk_mask_ready_i mac_chk_mask_ready_o mac_chk_result_slot_o
  mac_seq_result_slot_i mac_trk_result_slot_i pad_rsp_valid_o pad_seq_valid_i pad_trk_valid_i
  seq_mac_mask_valid_i seq_mac_mask_valid_o tree_cache_update_prefer_i tree_cache_update_prefer_o
  trk_ctr_valid_i trk_ctr_valid_o
}
set handoff_ports(1200) {
  cache_ctrl_fault_valid_o cache_tree_held_i cache_tree_held_o mac_trk_gen_rsp_i mac_trk_gen_rsp_o
  mac_trk_gen_valid_i mac_trk_gen_valid_o seq_ctrl_fault_valid_o seq_mac_gen_valid_i
  seq_mac_gen_valid_o src_ctrl_fault_valid_i tree_cache_verify_prefer_valid_i
  tree_cache_verify_prefer_valid_o tree_ctrl_fault_valid_o trk_ctrl_fault_valid_o
  trk_mac_mask_valid_i trk_mac_mask_valid_o
}
set handoff_ports(1250) {
  cache_mem_w_valid_o cache_tree_update_wait_level_i cache_tree_update_wait_level_o
  cache_tree_verify_valid_i cache_tree_verify_valid_o chk_mac_open_valid_i chk_mac_open_valid_o
  eng_mem_w_valid_i mac_chk_result_match_o mac_seq_gen_rsp_i mac_seq_gen_rsp_o
  mac_seq_result_match_i mac_tree_gen_rsp_i mac_tree_gen_rsp_o mac_trk_result_match_i
  mem_cache_b_i mem_eng_b_o mem_seq_b_i mem_tree_b_i seq_mem_w_valid_o tree_mem_w_valid_o
}
set handoff_ports(1300) {
  cache_ctrl_fault_o chk_mac_open_slot_i chk_mac_open_slot_o chk_mac_tag_slot_i chk_mac_tag_slot_o
  mem_data_r_i mem_data_r_o mem_data_r_pass_i mem_data_r_slot_i mem_mac_rbeat_data_i
  mem_mac_rbeat_index_i seq_ctrl_fault_o src_ctrl_fault_i tree_ctrl_fault_o trk_ctrl_fault_o
  trk_mac_gen_valid_i trk_mac_gen_valid_o
}
set handoff_ports(1350) {
  cli_cache_req_valid_i ctr_cache_req_valid_o mac_gen_beat_ready_i mac_gen_beat_ready_o
  mac_seq_open_ready_i mac_seq_open_ready_o mac_seq_tag_ready_i mac_seq_tag_ready_o mem_cache_r_i
  mem_cache_r_valid_i mem_cache_w_ready_i mem_data_r_valid_i mem_data_r_valid_o mem_eng_r_o
  mem_eng_r_valid_o mem_eng_w_ready_o mem_seq_r_i mem_seq_r_index_i mem_seq_r_valid_i
  mem_seq_w_ready_i mem_tree_r_i mem_tree_r_valid_i mem_tree_w_ready_i seq_cache_req_valid_o
  seq_mac_tag_i seq_mac_tag_o seq_pad_valid_i seq_pad_valid_o tree_cache_fill_valid_i
  tree_cache_fill_valid_o tree_cache_req_valid_o trk_cache_req_valid_o trk_mac_tag_i trk_mac_tag_o
  trk_mem_w_valid_i trk_mem_w_valid_o trk_pad_valid_i trk_pad_valid_o
}
set handoff_ports(1400) {
  cache_tree_update_wait_line_i cache_tree_update_wait_line_o chk_mac_tag_valid_i
  chk_mac_tag_valid_o mac_trk_mask_ready_i mac_trk_mask_ready_o mem_cache_b_valid_i
  mem_eng_b_valid_o mem_seq_b_valid_i mem_tree_b_valid_i mem_trk_aw_ready_i mem_trk_aw_ready_o
  mem_trk_w_ready_i mem_trk_w_ready_o tree_mac_gen_valid_i tree_mac_gen_valid_o
  trk_seq_ovf_valid_i trk_seq_ovf_valid_o
}
set handoff_ports(1500) {
  cache_tree_evict_free_i cache_tree_evict_free_o cache_tree_verify_wait_i
  cache_tree_verify_wait_line_i cache_tree_verify_wait_line_o cache_tree_verify_wait_o
  chk_mac_mask_valid_i chk_mac_mask_valid_o ctrl_mac_key_i ctrl_mac_key_o ctrl_pad_key_i
  ctrl_pad_key_o ctrl_trk_accept_i ctrl_trk_accept_o mac_ctrl_key_ready_i mac_ctrl_key_ready_o
  pad_ctrl_key_ready_i pad_ctrl_key_ready_o pad_req_ready_i pad_req_ready_o
  tree_cache_slot_release_i tree_cache_slot_release_o tree_cache_update_done_i
  tree_cache_update_done_o trk_mem_w_i trk_mem_w_o trk_seq_ovf_page_i trk_seq_ovf_page_o
}
set handoff_ports(1550) {
  cache_tree_line_data_i cache_tree_line_data_o mac_seq_mask_ready_i mac_seq_mask_ready_o
  mem_trk_ar_ready_i mem_trk_ar_ready_o mem_trk_b_i mem_trk_b_o tree_cache_update_entry_i
  tree_cache_update_entry_o trk_ctrl_wiping_i trk_ctrl_wiping_o
}
set handoff_ports(1600) {
  tree_cache_update_drop_i tree_cache_update_drop_o
}
set handoff_ports(1650) {
  chk_mac_tag_i chk_mac_tag_o mac_tree_gen_ready_i mac_tree_gen_ready_o mem_mac_rbeat_slot_i
  mem_mac_rbeat_slot_o mem_mac_rbeat_valid_i mem_mac_rbeat_valid_o req_pad_valid_i req_pad_valid_o
  seq_mac_gen_beat_i seq_mac_gen_beat_o seq_mac_mask_i seq_mac_mask_o tree_cache_update_hold_i
  tree_cache_update_hold_o tree_cache_update_slot_i tree_cache_update_slot_o
  tree_cache_walk_release_i tree_cache_walk_release_o trk_mac_mask_i trk_mac_mask_o
}
set handoff_ports(1700) {
  cache_tree_verify_mshr_i cache_tree_verify_mshr_o mac_trk_gen_ready_i mac_trk_gen_ready_o
  seq_trk_ovf_ready_i seq_trk_ovf_ready_o trk_mac_gen_beat_i trk_mac_gen_beat_o
}
set handoff_ports(1750) {
  cache_mem_ar_o cache_tree_update_entry_i cache_tree_update_entry_o eng_mem_ar_i
  mac_seq_gen_ready_i mac_seq_gen_ready_o mem_cache_aw_ready_i mem_eng_aw_ready_o mem_seq_aw_ready_i
  mem_tree_aw_ready_i seq_mem_ar_o seq_pad_req_i seq_pad_req_o tree_mem_ar_o trk_pad_req_i
  trk_pad_req_o unit_ctrl_busy_i unit_ctrl_busy_o
}
set handoff_ports(1800) {
  cache_tree_update_valid_i cache_tree_update_valid_o gen_mac_beat_valid_i gen_mac_beat_valid_o
  mem_cache_ar_ready_i mem_eng_ar_ready_o mem_seq_ar_ready_i mem_tree_ar_ready_i pad_seq_ready_i
  pad_seq_ready_o pad_trk_ready_i pad_trk_ready_o trk_ctrl_decrypted_lines_i
  trk_ctrl_decrypted_lines_o
}
set handoff_ports(1850) {
  cache_mem_aw_o cache_tree_verify_line_i cache_tree_verify_line_o eng_mem_aw_i seq_mem_aw_o
  tree_mac_gen_beat_i tree_mac_gen_beat_o tree_mem_aw_o
}
set handoff_ports(1900) {
  cache_mem_w_o cache_tree_fill_ready_i cache_tree_fill_ready_o cache_tree_update_line_i
  cache_tree_update_line_o eng_mem_w_i seq_mem_w_o tree_cache_fill_i tree_cache_fill_o tree_mem_w_o
}
set handoff_ports(1950) {
  cache_tree_update_level_i cache_tree_update_level_o chk_mac_mask_i chk_mac_mask_o
}
set handoff_ports(2050) {
  req_pad_req_i req_pad_req_o
}
set handoff_ports(2150) {
  gen_mac_beat_i gen_mac_beat_o
}
set handoff_ports(2300) {
  cli_cache_req_i ctr_cache_req_o seq_cache_req_o tree_cache_req_o trk_cache_req_o
}
set handoff_ports(2350) {
  tree_cache_update_ready_i tree_cache_update_ready_o
}
set handoff_ports(2400) {
  tree_cache_update_pass_i tree_cache_update_pass_o tree_cache_verify_ready_i
  tree_cache_verify_ready_o
}
set handoff_ports(2450) {
  tree_cache_verify_pass_i tree_cache_verify_pass_o
}

proc set_port_budget {ports handoff_time} {
  upvar clock_period clock_period wire_late wire_late hold_handoff hold_handoff
  upvar wire_early wire_early
  set inputs {}
  set outputs {}
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs] > 0} {
    set_input_delay -clock clk_io -max [expr {$handoff_time + $wire_late}] $inputs
    set_input_delay -clock clk_io -min [expr {$hold_handoff + $wire_early}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk_io -max [expr {$clock_period - $handoff_time}] $outputs
    set_output_delay -clock clk_io -min [expr {-$hold_handoff}] $outputs
  }
}

# Port delays
set data_inputs [all_inputs -no_clocks]
set_port_budget [concat $data_inputs [all_outputs]] $handoff_default
foreach handoff_time [array names handoff_ports] {
  set ports {}
  foreach name $handoff_ports($handoff_time) {
    set ports [concat $ports [get_ports -quiet $name]]
  }
  set_port_budget $ports $handoff_time
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Unit reset
#
# Every unit's rst_ni comes straight from the output register of the reset synchronizer in
# bm_top_glue, with no logic on the way. It takes the registered handoff time of 600 ps and a
# wire allowance of its own, which covers a buffered route across the whole die. The glue must
# present the reset by 600 ps (output delay 2,177 ps) and every unit may assume it at 850 ps
# (input delay 850 ps), which add up as for a data net. Hold is the same as for data. The glue's
# layout times the driving side on its rst_no port, both ways.
set reset_top_wire 250

if {[llength [get_ports -quiet rst_no]] > 0} {
  # The glue's rst_ni is the chip's reset pin, which the synchronizer takes asynchronously
  set_false_path -from [get_ports rst_ni]
  set_output_delay -clock clk_io -max [expr {$clock_period - $handoff_block_input}] \
    [get_ports rst_no]
  set_output_delay -clock clk_io -min [expr {-$hold_handoff}] [get_ports rst_no]
} else {
  set_input_delay -clock clk_io -max [expr {$handoff_block_input + $reset_top_wire}] \
    [get_ports rst_ni]
  set_input_delay -clock clk_io -min [expr {$hold_handoff + $wire_early}] [get_ports rst_ni]
}

# The reset net has no buffer tree until placement, so only data pins are timed before it.
# Set BM_TIME_RESET=1 for timing runs on a placed design.
if {![info exists ::env(BM_TIME_RESET)] || $::env(BM_TIME_RESET) != 1} {
  set_false_path -from [get_ports rst_ni]
}
