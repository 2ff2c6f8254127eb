// Re-encryption sequencer assertions, bound into bm_reenc_seq
module bm_reenc_seq_checker
  import bm_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                ctrl_zeroize_i,
    input logic                                seq_ctrl_busy_o,
    input logic                                seq_ctrl_fault_valid_o,
    input fault_t                              seq_ctrl_fault_o,
    input logic                                trk_seq_ovf_valid_i,
    input page_addr_t                          trk_seq_ovf_page_i,
    input logic                                seq_trk_ovf_ready_o,
    input logic                                trk_seq_page_busy_i,
    input logic                                seq_trk_block_valid_o,
    input page_addr_t                          seq_trk_block_page_o,
    input logic                                seq_cache_req_valid_o,
    input meta_req_t                           seq_cache_req_o,
    input logic                                cache_seq_req_ready_i,
    input logic                                seq_pad_valid_o,
    input pad_req_t                            seq_pad_req_o,
    input logic                                pad_seq_ready_i,
    input logic                                seq_mac_open_valid_o,
    input chk_slot_t                           seq_mac_open_slot_o,
    input logic                                mac_seq_open_ready_i,
    input logic                                seq_mac_mask_valid_o,
    input mac_chk_req_t                        seq_mac_mask_o,
    input logic                                mac_seq_mask_ready_i,
    input logic                                seq_mac_tag_valid_o,
    input chk_slot_t                           seq_mac_tag_slot_o,
    input tag_t                                seq_mac_tag_o,
    input logic                                mac_seq_tag_ready_i,
    input logic                                seq_mac_gen_valid_o,
    input mac_gen_beat_t                       seq_mac_gen_beat_o,
    input logic                                mac_seq_gen_ready_i,
    input logic                                seq_mem_ar_valid_o,
    input eng_cmd_t                            seq_mem_ar_o,
    input logic                                mem_seq_ar_ready_i,
    input logic                                mem_seq_r_valid_i,
    input eng_r_t                              mem_seq_r_i,
    input logic                                seq_mem_aw_valid_o,
    input eng_cmd_t                            seq_mem_aw_o,
    input logic                                mem_seq_aw_ready_i,
    input logic                                seq_mem_w_valid_o,
    input eng_w_t                              seq_mem_w_o,
    input logic                                mem_seq_w_ready_i,
    input logic                                mem_seq_b_valid_i,
    input eng_b_t                              mem_seq_b_i,
    input logic          [NUM_REENC_SLOTS-1:0] slot_active,
    input logic                                clock_enable
);

  localparam int unsigned SLOTS = NUM_REENC_SLOTS;
  localparam int unsigned DRAIN_WAIT = 3;

  default clocking @(posedge clk_i);
  endclocking

  // The assertions sample rst_ni synchronously while the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic own_slot(chk_slot_t slot);
    return slot >= CHK_SLOT_W'(CHK_SLOT_REENC_BASE)
        && slot < CHK_SLOT_W'(CHK_SLOT_REENC_BASE + SLOTS);
  endfunction

  // Valid held with stable payload until taken, except across a zeroize
  a_cache_req_held :
  assert property (seq_cache_req_valid_o && !cache_seq_req_ready_i && !ctrl_zeroize_i
      |=> ctrl_zeroize_i || (seq_cache_req_valid_o && $stable(
      seq_cache_req_o
  )));

  a_pad_req_held :
  assert property (seq_pad_valid_o && !pad_seq_ready_i && !ctrl_zeroize_i
      |=> ctrl_zeroize_i || (seq_pad_valid_o && $stable(
      seq_pad_req_o
  )));

  a_open_held :
  assert property (seq_mac_open_valid_o && !mac_seq_open_ready_i && !ctrl_zeroize_i
      |=> ctrl_zeroize_i || (seq_mac_open_valid_o && $stable(
      seq_mac_open_slot_o
  )));

  a_mask_held :
  assert property (seq_mac_mask_valid_o && !mac_seq_mask_ready_i && !ctrl_zeroize_i
      |=> ctrl_zeroize_i || (seq_mac_mask_valid_o && $stable(
      seq_mac_mask_o
  )));

  a_tag_held :
  assert property (seq_mac_tag_valid_o && !mac_seq_tag_ready_i && !ctrl_zeroize_i
      |=> ctrl_zeroize_i || (seq_mac_tag_valid_o && $stable(
      seq_mac_tag_slot_o
  ) && $stable(
      seq_mac_tag_o
  )));

  a_gen_held :
  assert property (seq_mac_gen_valid_o && !mac_seq_gen_ready_i && !ctrl_zeroize_i
      |=> ctrl_zeroize_i || (seq_mac_gen_valid_o && $stable(
      seq_mac_gen_beat_o
  )));

  a_ar_held :
  assert property (seq_mem_ar_valid_o && !mem_seq_ar_ready_i && !ctrl_zeroize_i
      |=> ctrl_zeroize_i || (seq_mem_ar_valid_o && $stable(
      seq_mem_ar_o
  )));

  a_aw_held :
  assert property (seq_mem_aw_valid_o && !mem_seq_aw_ready_i && !ctrl_zeroize_i
      |=> ctrl_zeroize_i || (seq_mem_aw_valid_o && $stable(
      seq_mem_aw_o
  )));

  // A W burst is never cut, not even by a zeroize
  a_w_held :
  assert property (seq_mem_w_valid_o && !mem_seq_w_ready_i |=> seq_mem_w_valid_o && $stable(
      seq_mem_w_o
  ));

  // Slot numbers
  a_pad_slot :
  assert property (seq_pad_valid_o |-> own_slot(
      seq_pad_req_o.dest.slot
  ) && seq_pad_req_o.dest.beat == seq_pad_req_o.block);

  a_open_slot :
  assert property (seq_mac_open_valid_o |-> own_slot(seq_mac_open_slot_o));

  a_mask_slot :
  assert property (seq_mac_mask_valid_o |-> own_slot(seq_mac_mask_o.slot));

  a_tag_slot :
  assert property (seq_mac_tag_valid_o |-> own_slot(seq_mac_tag_slot_o));

  a_gen_slot :
  assert property (seq_mac_gen_valid_o |-> own_slot(
      seq_mac_gen_beat_o.dest
  ) && seq_mac_gen_beat_o.kind == MAC_KIND_DATA && seq_mac_gen_beat_o.minor == '0);

  a_ar_index :
  assert property (seq_mem_ar_valid_o |-> seq_mem_ar_o.index < ENG_INDEX_W'(SLOTS));

  a_aw_index :
  assert property (seq_mem_aw_valid_o |-> seq_mem_aw_o.index < ENG_INDEX_W'(SLOTS));

  // Page block
  a_ready_only_when_free :
  assert property (seq_trk_ovf_ready_o |-> !seq_trk_block_valid_o);

  a_block_after_accept :
  assert property ($rose(
      seq_trk_block_valid_o
  ) |-> $past(
      trk_seq_ovf_valid_i && seq_trk_ovf_ready_o
  ) && seq_trk_block_page_o == $past(
      trk_seq_ovf_page_i
  ));

  a_block_page_stable :
  assert property (seq_trk_block_valid_o && $past(
      seq_trk_block_valid_o
  ) |-> $stable(
      seq_trk_block_page_o
  ));

  // Page work starts only once the tracker has read idle from the third cycle of the block
  logic [1:0] block_age_q;
  logic drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_age_q <= '0;
      drained_q   <= 1'b0;
    end else if (!seq_trk_block_valid_o) begin
      block_age_q <= '0;
      drained_q   <= 1'b0;
    end else begin
      if (block_age_q != 2'(DRAIN_WAIT)) block_age_q <= block_age_q + 2'd1;
      if (block_age_q == 2'(DRAIN_WAIT) && !trk_seq_page_busy_i) drained_q <= 1'b1;
    end
  end

  a_counter_read_after_drain :
  assert property (seq_cache_req_valid_o |-> drained_q);

  a_line_work_inside_block :
  assert property (seq_mem_ar_valid_o || seq_mem_aw_valid_o || seq_pad_valid_o
      || seq_mac_open_valid_o |-> seq_trk_block_valid_o && drained_q);

  a_lines_on_blocked_page :
  assert property (seq_mem_ar_valid_o |-> seq_mem_ar_o.line_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W]
      == seq_trk_block_page_o);

  // Engine indices unique while outstanding, and whole-line bursts
  logic [SLOTS-1:0] read_out_q;
  logic [SLOTS-1:0] write_out_q;
  logic [2:0] w_left_q;
  logic [1:0] gen_beat_q;
  logic [1:0] r_beat_q;

  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_last;
  logic b_fire;

  assign ar_fire = seq_mem_ar_valid_o && mem_seq_ar_ready_i;
  assign aw_fire = seq_mem_aw_valid_o && mem_seq_aw_ready_i;
  assign w_fire  = seq_mem_w_valid_o && mem_seq_w_ready_i;
  assign r_last  = mem_seq_r_valid_i && mem_seq_r_i.last;
  assign b_fire  = mem_seq_b_valid_i;

  for (genvar s = 0; s < SLOTS; s++) begin : g_index
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_out_q[s]  <= 1'b0;
        write_out_q[s] <= 1'b0;
      end else begin
        if (ar_fire && seq_mem_ar_o.index == ENG_INDEX_W'(s)) begin
          read_out_q[s] <= 1'b1;
        end else if (r_last && mem_seq_r_i.index == ENG_INDEX_W'(s)) begin
          read_out_q[s] <= 1'b0;
        end
        if (aw_fire && seq_mem_aw_o.index == ENG_INDEX_W'(s)) begin
          write_out_q[s] <= 1'b1;
        end else if (b_fire && mem_seq_b_i.index == ENG_INDEX_W'(s)) begin
          write_out_q[s] <= 1'b0;
        end
      end
    end
  end

  a_ar_index_free :
  assert property (seq_mem_ar_valid_o |-> !read_out_q[seq_mem_ar_o.index[1:0]]);

  a_aw_index_free :
  assert property (seq_mem_aw_valid_o |-> !write_out_q[seq_mem_aw_o.index[1:0]]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_left_q <= '0;
    end else if (aw_fire || w_fire) begin
      w_left_q <= w_left_q + (aw_fire ? 3'd4 : 3'd0) - (w_fire ? 3'd1 : 3'd0);
    end
  end

  a_w_burst_unbroken :
  assert property (w_left_q != '0 |-> seq_mem_w_valid_o);

  // An AW taken in a zeroize cycle is not withdrawn, and its beats follow at once
  a_w_after_aw_taken :
  assert property (aw_fire |=> seq_mem_w_valid_o);

  c_aw_taken_in_zeroize :
  cover property (aw_fire && ctrl_zeroize_i);

  a_w_after_aw :
  assert property (seq_mem_w_valid_o |-> w_left_q != '0);

  a_w_last :
  assert property (seq_mem_w_valid_o |-> seq_mem_w_o.last == (w_left_q == 3'd1));

  a_one_burst_at_a_time :
  assert property (seq_mem_aw_valid_o |-> w_left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_beat_q <= '0;
    end else if (ctrl_zeroize_i) begin
      gen_beat_q <= '0;
    end else if (seq_mac_gen_valid_o && mac_seq_gen_ready_i) begin
      gen_beat_q <= gen_beat_q + 2'd1;
    end
  end

  a_gen_beats_in_order :
  assert property (seq_mac_gen_valid_o |-> seq_mac_gen_beat_o.beat == gen_beat_q);

  a_gen_line_locked :
  assert property (seq_mac_gen_valid_o && mac_seq_gen_ready_i && seq_mac_gen_beat_o.beat != 2'd3
      && !ctrl_zeroize_i |=> seq_mac_gen_valid_o
      && seq_mac_gen_beat_o.dest == $past(
      seq_mac_gen_beat_o.dest
  ));

  // The memory port sends the beats of a line in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q <= '0;
    end else if (mem_seq_r_valid_i) begin
      r_beat_q <= mem_seq_r_i.beat + 2'd1;
    end
  end

  a_r_beats_in_order :
  assert property (mem_seq_r_valid_i |-> mem_seq_r_i.beat == r_beat_q
      && mem_seq_r_i.last == (mem_seq_r_i.beat == 2'd3));

  // Faults
  a_fault_type :
  assert property (seq_ctrl_fault_valid_o |-> seq_ctrl_fault_o.fault_type inside {
      FAULT_DATA_TAG, FAULT_DATA_RESP, FAULT_META_READ, FAULT_MAJOR_WRAP});

  a_fault_fields :
  assert property (seq_ctrl_fault_valid_o |-> !seq_ctrl_fault_o.write && seq_ctrl_fault_o.id == '0
      && seq_ctrl_fault_o.level == '0
      && seq_ctrl_fault_o.fatal == (seq_ctrl_fault_o.fault_type == FAULT_MAJOR_WRAP));

  // Release only with every slot done and no line write in flight
  a_release_clean :
  assert property ($fell(
      seq_trk_block_valid_o
  ) && !$past(
      ctrl_zeroize_i
  ) |-> slot_active == '0 && write_out_q == '0 && read_out_q == '0);

  a_counter_write_after_lines :
  assert property (seq_cache_req_valid_o && seq_cache_req_o.cls == META_CLASS_CTR
      && seq_cache_req_o.op == META_OP_WRITE |-> slot_active == '0 && write_out_q == '0);

  // Idle, apart from the first cycle after reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (!started_q) begin
      started_q <= 1'b1;
    end
  end

  a_idle_outputs_low :
  assert property (!seq_ctrl_busy_o |-> !seq_cache_req_valid_o && !seq_pad_valid_o
      && !seq_mac_open_valid_o && !seq_mac_mask_valid_o && !seq_mac_tag_valid_o
      && !seq_mac_gen_valid_o && !seq_mem_ar_valid_o && !seq_mem_aw_valid_o && !seq_mem_w_valid_o
      && !seq_ctrl_fault_valid_o && !seq_trk_block_valid_o);

  a_idle_clock_off :
  assert property (started_q && !seq_ctrl_busy_o && !trk_seq_ovf_valid_i && !ctrl_zeroize_i
      |-> !clock_enable);

  // Cover points
  c_fault_tag :
  cover property (seq_ctrl_fault_valid_o && seq_ctrl_fault_o.fault_type == FAULT_DATA_TAG);

  c_fault_wrap :
  cover property (seq_ctrl_fault_valid_o && seq_ctrl_fault_o.fault_type == FAULT_MAJOR_WRAP);

  c_four_slots :
  cover property (slot_active == '1);

  c_release :
  cover property ($fell(seq_trk_block_valid_o));

  logic unused_inputs;
  assign unused_inputs = ^{seq_mac_gen_beat_o.data, seq_mem_w_o.data, seq_ctrl_fault_o.addr,
      mem_seq_r_i.data, mem_seq_r_i.resp, mem_seq_b_i.resp};

endmodule
