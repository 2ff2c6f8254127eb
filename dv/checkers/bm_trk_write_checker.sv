// Write tracker assertions, bound into bm_trk_write
module bm_trk_write_checker
  import bm_pkg::*;
  import bm_trk_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input trk_cfg_t                               cfg_i,
    input logic                                   wr_alloc_valid_i,
    input logic          [      WRITE_SLOT_W-1:0] wr_alloc_slot_i,
    input trk_req_t                               wr_alloc_req_i,
    input logic          [NUM_WRITE_TRACKERS-1:0] wr_free_o,
    input logic          [NUM_WRITE_TRACKERS-1:0] wr_pending_o,
    input logic          [NUM_WRITE_TRACKERS-1:0] wr_done_o,
    input logic                                   s_axi_wvalid_i,
    input logic                                   s_axi_wready_o,
    input logic                                   s_axi_wlast_i,
    input logic                                   s_axi_bvalid_o,
    input logic                                   s_axi_bready_i,
    input logic          [            S_ID_W-1:0] s_axi_bid_o,
    input logic          [                   1:0] s_axi_bresp_o,
    input logic                                   wr_ctr_valid_o,
    input ctr_req_t                               wr_ctr_req_o,
    input logic                                   ctr_wr_ready_i,
    input logic                                   wr_pad_valid_o,
    input pad_req_t                               wr_pad_req_o,
    input logic                                   pad_wr_ready_i,
    input logic                                   wr_mac_open_valid_o,
    input chk_slot_t                              wr_mac_open_slot_o,
    input logic                                   mac_wr_open_ready_i,
    input logic                                   wr_mac_mask_valid_o,
    input mac_chk_req_t                           wr_mac_mask_o,
    input logic                                   mac_wr_mask_ready_i,
    input logic                                   wr_mac_gen_valid_o,
    input mac_gen_beat_t                          wr_mac_gen_beat_o,
    input logic                                   mac_wr_gen_ready_i,
    input logic                                   wr_cache_req_valid_o,
    input meta_req_t                              wr_cache_req_o,
    input logic                                   cache_wr_req_ready_i,
    input logic                                   cache_wr_rsp_valid_i,
    input meta_rsp_t                              cache_wr_rsp_i,
    input logic                                   wr_mem_ar_valid_o,
    input dn_ar_t                                 wr_mem_ar_o,
    input logic                                   mem_wr_ar_ready_i,
    input logic                                   trk_mem_aw_valid_o,
    input dn_aw_t                                 trk_mem_aw_o,
    input logic                                   mem_trk_aw_ready_i,
    input logic                                   trk_mem_w_valid_o,
    input dn_w_t                                  trk_mem_w_o,
    input logic                                   mem_trk_w_ready_i,
    input logic                                   mem_trk_b_valid_i,
    input dn_b_t                                  mem_trk_b_i,
    input trk_dep_t      [NUM_WRITE_TRACKERS-1:0] dep_q,
    input logic          [NUM_WRITE_TRACKERS-1:0] b_take
);

  localparam int unsigned SLOTS = NUM_WRITE_TRACKERS;

  logic w_fire;
  logic b_fire;
  logic ctr_fire;
  logic cache_fire;
  logic aw_fire;
  logic dw_fire;

  assign w_fire = s_axi_wvalid_i && s_axi_wready_o;
  assign b_fire = s_axi_bvalid_o && s_axi_bready_i;
  assign ctr_fire = wr_ctr_valid_o && ctr_wr_ready_i;
  assign cache_fire = wr_cache_req_valid_o && cache_wr_req_ready_i;
  assign aw_fire = trk_mem_aw_valid_o && mem_trk_aw_ready_i;
  assign dw_fire = trk_mem_w_valid_o && mem_trk_w_ready_i;

  // Bookkeeping of accepted AWs, their W beats and their B

  int unsigned burst_len[$];
  int unsigned w_count;
  int unsigned live_writes;
  logic w_owed;
  logic w_last_expected;
  longint unsigned alloc_seq;
  longint unsigned slot_seq[SLOTS];
  logic [S_ID_W-1:0] slot_id[SLOTS];
  logic [SLOTS-1:0] tag_write_sent;
  logic [SLOTS-1:0] tag_write_acked;
  logic [SLOTS-1:0][1:0] tag_write_tries;
  logic [SLOTS-1:0] tag_write_fire;
  logic [SLOTS-1:0] older_same_id;
  int unsigned b_slot;

  always_comb begin
    w_owed = burst_len.size() > 0;
    w_last_expected = w_owed && (w_count == burst_len[0]);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_len.delete();
      w_count <= 0;
      live_writes <= 0;
      alloc_seq <= 0;
    end else begin
      if (w_fire && w_owed) begin
        if (w_last_expected) begin
          void'(burst_len.pop_front());
          w_count <= 0;
        end else begin
          w_count <= w_count + 1;
        end
      end
      if (wr_alloc_valid_i) begin
        burst_len.push_back(int'(wr_alloc_req_i.len));
        slot_seq[wr_alloc_slot_i] <= alloc_seq;
        slot_id[wr_alloc_slot_i] <= wr_alloc_req_i.id;
        alloc_seq <= alloc_seq + 1;
      end
      live_writes <= live_writes + (wr_alloc_valid_i ? 1 : 0) - (b_fire ? 1 : 0);
    end
  end

  always_comb begin
    b_slot = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (b_take[s]) b_slot = s;
    end
    for (int s = 0; s < SLOTS; s++) begin
      older_same_id[s] = !wr_free_o[s] && (slot_id[s] == slot_id[b_slot])
          && (slot_seq[s] < slot_seq[b_slot]);
    end
  end

  // Tag writes sent and answered per tracker since its allocation
  for (genvar s = 0; s < SLOTS; s++) begin : g_tag
    assign tag_write_fire[s] = cache_fire && wr_cache_req_o.op == META_OP_WRITE
        && wr_cache_req_o.tag == META_TAG_W'(CHK_SLOT_WRITE_BASE + s);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_write_tries[s] <= '0;
      end else if (wr_alloc_valid_i && wr_alloc_slot_i == WRITE_SLOT_W'(s)) begin
        tag_write_tries[s] <= '0;
      end else if (tag_write_fire[s] && tag_write_tries[s] != 2'd3) begin
        tag_write_tries[s] <= tag_write_tries[s] + 2'd1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_write_sent[s]  <= 1'b0;
        tag_write_acked[s] <= 1'b0;
      end else if (wr_alloc_valid_i && wr_alloc_slot_i == WRITE_SLOT_W'(s)) begin
        tag_write_sent[s]  <= 1'b0;
        tag_write_acked[s] <= 1'b0;
      end else begin
        if (tag_write_fire[s]) begin
          tag_write_sent[s] <= 1'b1;
        end
        if (cache_wr_rsp_valid_i && tag_write_sent[s]
            && cache_wr_rsp_i.tag == META_TAG_W'(CHK_SLOT_WRITE_BASE + s)) begin
          tag_write_acked[s] <= !cache_wr_rsp_i.err;
        end
      end
    end
  end

  // Downstream AWs in order, with their W beats
  int unsigned dn_len[$];
  logic dn_pass[$];
  int unsigned dn_count;
  logic dn_owed;

  always_comb dn_owed = dn_len.size() > 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dn_len.delete();
      dn_pass.delete();
      dn_count <= 0;
    end else begin
      if (dw_fire && dn_owed) begin
        if (dn_count == dn_len[0]) begin
          void'(dn_len.pop_front());
          void'(dn_pass.pop_front());
          dn_count <= 0;
        end else begin
          dn_count <= dn_count + 1;
        end
      end
      if (aw_fire) begin
        dn_len.push_back(int'(trk_mem_aw_o.len));
        dn_pass.push_back(trk_mem_aw_o.pass);
      end
    end
  end

  // Upstream W and B

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> w_owed)
  else $error("W beat taken without an accepted AW");

  a_w_ready_needs_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axi_wready_o |-> w_owed)
  else $error("WREADY high with no W beat owed");

  a_master_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> s_axi_wlast_i == w_last_expected)
  else $error("upstream WLAST not on the last beat of the burst");

  a_one_b_per_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> live_writes > 0)
  else $error("B without an outstanding write");

  a_b_id_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|b_take) |-> older_same_id == '0)
  else $error("B of a write taken before an older write with its ID");

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_alloc_valid_i |-> wr_free_o[wr_alloc_slot_i])
  else $error("allocation of a busy write tracker");

  a_done_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_done_o & wr_pending_o) == '0)
  else $error("wr_done while the write is still pending");

  // Counter and tag order

  a_ctr_no_dep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctr_fire |-> dep_q[wr_ctr_req_o.slot[WRITE_SLOT_W-1:0]] == '0)
  else $error("counter request while an older same-line request is pending");

  a_aw_after_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire && !trk_mem_aw_o.pass |-> tag_write_acked[trk_mem_aw_o.slot])
  else $error("protected AW before its tag write was answered");

  // A tag write whose MAC-line fill fails is sent once more, and never a third time
  a_tag_write_tries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_fire && wr_cache_req_o.op == META_OP_WRITE
      |-> tag_write_tries[WRITE_SLOT_W'(wr_cache_req_o.tag)] < 2'd2)
  else $error("third tag write of one write");

  c_tag_write_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cache_fire && wr_cache_req_o.op == META_OP_WRITE
      && tag_write_tries[WRITE_SLOT_W'(wr_cache_req_o.tag)] == 2'd1);

  a_protected_aw_form :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_mem_aw_valid_o && !trk_mem_aw_o.pass |-> trk_mem_aw_o.len == 8'd3
      && trk_mem_aw_o.size == 3'd4 && trk_mem_aw_o.burst == AXI_BURST_INCR
      && trk_mem_aw_o.addr[LINE_OFFSET_W-1:0] == '0 && trk_mem_aw_o.cache == 4'b0010)
  else $error("protected AW is not one whole line");

  // Downstream W

  a_dn_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dw_fire |-> dn_owed)
  else $error("downstream W beat without an AW");

  a_dn_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dw_fire && dn_owed |-> trk_mem_w_o.last == (dn_count == dn_len[0]))
  else $error("downstream WLAST on the wrong beat");

  a_dn_w_strobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dw_fire && dn_owed && !dn_pass[0] |-> trk_mem_w_o.strb == '1)
  else $error("protected W beat without all strobes");

  // Handshakes hold until taken

  a_ctr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_ctr_valid_o && !ctr_wr_ready_i |=> wr_ctr_valid_o && $stable(
      wr_ctr_req_o
  ))
  else $error("counter request dropped or changed");

  // Pad and mask requests are withdrawn a cycle into the fail state, since the engines that take
  // them stop there
  a_pad_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_pad_valid_o && !pad_wr_ready_i && !cfg_i.fail_held |=> wr_pad_valid_o && $stable(
      wr_pad_req_o
  ))
  else $error("pad request dropped or changed");

  a_open_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_mac_open_valid_o && !mac_wr_open_ready_i |=> wr_mac_open_valid_o
      && $stable(
      wr_mac_open_slot_o
  ))
  else $error("check open dropped or changed");

  a_mask_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_mac_mask_valid_o && !mac_wr_mask_ready_i && !cfg_i.fail_held |=> wr_mac_mask_valid_o
      && $stable(
      wr_mac_mask_o
  ))
  else $error("mask request dropped or changed");

  a_cache_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_cache_req_valid_o && !cache_wr_req_ready_i |=> wr_cache_req_valid_o
      && $stable(
      wr_cache_req_o
  ))
  else $error("MAC-line access dropped or changed");

  // Old-line reads and protected AWs are withdrawn in the fail state, but only when not taken
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_mem_ar_valid_o && !mem_wr_ar_ready_i |=> cfg_i.fail || wr_mem_ar_valid_o && $stable(
      wr_mem_ar_o
  ))
  else $error("old-line read dropped or changed");

  a_ar_none_in_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_i.fail |-> !wr_mem_ar_valid_o)
  else $error("old-line read offered in the fail state");

  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_mem_aw_valid_o && !mem_trk_aw_ready_i && !(cfg_i.fail && !trk_mem_aw_o.pass)
      |=> trk_mem_aw_valid_o && $stable(
      trk_mem_aw_o
  ))
  else $error("downstream AW dropped or changed");

  a_aw_fail_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_mem_aw_valid_o && !trk_mem_aw_o.pass && cfg_i.fail |=> !trk_mem_aw_valid_o
      || trk_mem_aw_o.pass)
  else $error("protected AW kept in the fail state");

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_mem_w_valid_o && !mem_trk_w_ready_i |=> trk_mem_w_valid_o && $stable(
      trk_mem_w_o
  ))
  else $error("downstream W beat dropped or changed");

  // In the fail state the MAC engine takes nothing and generation beats are dropped
  a_gen_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cfg_i.fail)
      wr_mac_gen_valid_o && !mac_wr_gen_ready_i |=> wr_mac_gen_valid_o
      && $stable(
      wr_mac_gen_beat_o
  ))
  else $error("generation beat dropped or changed");

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable(
      s_axi_bid_o
  ) && $stable(
      s_axi_bresp_o
  ))
  else $error("B dropped or changed");

  logic unused_checker_inputs;
  assign unused_checker_inputs = ^{wr_pad_req_o, mem_trk_b_valid_i, mem_trk_b_i};

endmodule
