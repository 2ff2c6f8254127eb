// The sixteen write trackers. A protected write waits for the older requests to its line, then
// either reads its MAC line and increments its counter (a full line) or first looks up the old
// counter, reads and checks the old line under its own check slot and increments after that (a
// partial line). New
// pads, ciphertext and tag follow, the tag goes into the MAC line, and only then does the line go
// downstream. A write whose increment overflows asks for its page to be re-encrypted and retries
// after the release, and writes on a blocked page that have not incremented yet are held.
// Pass-through writes go downstream at once, refused ones only drain their W beats, and B leaves
// in request order per ID.
module bm_trk_write
  import bm_pkg::*;
  import bm_trk_pkg::*;
#(
    // 1: the cache answers a MAC-line write and the line waits for that answer
    parameter bit TAG_WRITE_RSP = 1'b1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  trk_cfg_t                               cfg_i,
    input  logic                                   wipe_valid_i,
    input  logic          [        WIPE_ROW_W-1:0] wipe_row_i,
    // allocation from the intake
    input  logic                                   wr_alloc_valid_i,
    input  logic          [      WRITE_SLOT_W-1:0] wr_alloc_slot_i,
    input  trk_req_t                               wr_alloc_req_i,
    input  trk_dep_t                               wr_alloc_dep_i,
    output logic          [NUM_WRITE_TRACKERS-1:0] wr_free_o,
    output line_addr_t    [NUM_WRITE_TRACKERS-1:0] wr_active_line_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] wr_pending_o,
    input  logic          [ MAX_READ_TRACKERS-1:0] rd_release_i,
    output logic          [NUM_WRITE_TRACKERS-1:0] wr_done_o,
    // upstream W and B
    input  logic                                   s_axi_wvalid_i,
    output logic                                   s_axi_wready_o,
    input  logic          [        AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic          [        AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                                   s_axi_wlast_i,
    output logic                                   s_axi_bvalid_o,
    input  logic                                   s_axi_bready_i,
    output logic          [            S_ID_W-1:0] s_axi_bid_o,
    output logic          [                   1:0] s_axi_bresp_o,
    // counter manager
    output logic                                   wr_ctr_valid_o,
    output ctr_req_t                               wr_ctr_req_o,
    input  logic                                   ctr_wr_ready_i,
    input  logic                                   ctr_wr_valid_i,
    input  ctr_rsp_t                               ctr_wr_rsp_i,
    // pad engine
    output logic                                   wr_pad_valid_o,
    output pad_req_t                               wr_pad_req_o,
    input  logic                                   pad_wr_ready_i,
    input  logic                                   pad_wr_valid_i,
    input  pad_rsp_t                               pad_wr_rsp_i,
    // MAC engine
    output logic                                   wr_mac_open_valid_o,
    output chk_slot_t                              wr_mac_open_slot_o,
    input  logic                                   mac_wr_open_ready_i,
    output logic                                   wr_mac_mask_valid_o,
    output mac_chk_req_t                           wr_mac_mask_o,
    input  logic                                   mac_wr_mask_ready_i,
    output logic                                   wr_mac_tag_valid_o,
    output chk_slot_t                              wr_mac_tag_slot_o,
    output tag_t                                   wr_mac_tag_o,
    input  logic                                   mac_wr_result_valid_i,
    input  chk_slot_t                              mac_wr_result_slot_i,
    input  logic                                   mac_wr_result_match_i,
    output logic                                   wr_mac_gen_valid_o,
    output mac_gen_beat_t                          wr_mac_gen_beat_o,
    input  logic                                   mac_wr_gen_ready_i,
    input  logic                                   mac_wr_gen_valid_i,
    input  mac_gen_rsp_t                           mac_wr_gen_rsp_i,
    // metadata cache, tag client
    output logic                                   wr_cache_req_valid_o,
    output meta_req_t                              wr_cache_req_o,
    input  logic                                   cache_wr_req_ready_i,
    input  logic                                   cache_wr_rsp_valid_i,
    input  meta_rsp_t                              cache_wr_rsp_i,
    // memory port
    output logic                                   wr_mem_ar_valid_o,
    output dn_ar_t                                 wr_mem_ar_o,
    input  logic                                   mem_wr_ar_ready_i,
    // the tracker's AR output register and whether m_axi AR shows it
    input  logic                                   trk_mem_ar_valid_i,
    input  chk_slot_t                              trk_mem_ar_slot_i,
    input  logic                                   mem_trk_ar_shown_i,
    input  logic                                   mem_data_r_valid_i,
    input  dn_r_t                                  mem_data_r_i,
    output logic                                   trk_mem_aw_valid_o,
    output dn_aw_t                                 trk_mem_aw_o,
    input  logic                                   mem_trk_aw_ready_i,
    output logic                                   trk_mem_w_valid_o,
    output dn_w_t                                  trk_mem_w_o,
    input  logic                                   mem_trk_w_ready_i,
    input  logic                                   mem_trk_b_valid_i,
    input  dn_b_t                                  mem_trk_b_i,
    // page re-encryption
    output logic                                   trk_seq_ovf_valid_o,
    output page_addr_t                             trk_seq_ovf_page_o,
    input  logic                                   seq_trk_ovf_ready_i,
    input  logic                                   seq_trk_block_valid_i,
    input  page_addr_t                             seq_trk_block_page_i,
    output logic                                   wr_page_busy_o,
    output logic                                   wr_decrypted_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] wr_discard_o,
    // a tag write that failed twice
    output logic                                   wr_tag_lost_valid_o,
    output logic          [      WRITE_SLOT_W-1:0] wr_tag_lost_slot_o
);

  localparam int unsigned SLOTS = NUM_WRITE_TRACKERS;
  localparam int unsigned SLOT_W = WRITE_SLOT_W;
  localparam beat_mask_t ALL_BEATS = '1;


  function automatic logic in_write_range(chk_slot_t slot);
    return (slot >= CHK_SLOT_W'(CHK_SLOT_WRITE_BASE)) && (slot < CHK_SLOT_W'(CHK_SLOT_REENC_BASE));
  endfunction

  function automatic chk_slot_t check_slot(int unsigned slot);
    return CHK_SLOT_W'(CHK_SLOT_WRITE_BASE + slot);
  endfunction

  // Tracker state
  slot_state_e [SLOTS-1:0] state_q;
  trk_req_t [SLOTS-1:0] req_q;
  trk_dep_t [SLOTS-1:0] dep_q;
  slot_flags_t [SLOTS-1:0] flags_q;
  line_ctr_t [SLOTS-1:0] ctr_q;
  logic [SLOTS-1:0] zero_q;
  logic [SLOTS-1:0] covers_q;
  axi_resp_e [SLOTS-1:0] resp_q;
  logic [SLOTS-1:0] pred_valid_q;
  logic [SLOTS-1:0][SLOT_W-1:0] pred_slot_q;
  logic [SLOTS-1:0] tail_q;
  logic [SLOTS-1:0] done_q;

  // Events per tracker
  logic [SLOTS-1:0] alloc_hit;
  logic [SLOTS-1:0] ctr_hit;
  logic [SLOTS-1:0] pad_hit;
  logic [SLOTS-1:0] cache_hit;
  logic [SLOTS-1:0] cache_accept_hit;
  logic [SLOTS-1:0] open_done_hit;
  logic [SLOTS-1:0] result_hit;
  logic [SLOTS-1:0] gen_hit;
  logic [SLOTS-1:0] r_hit;
  logic [SLOTS-1:0] b_hit;
  logic [SLOTS-1:0] job_done_hit;
  logic [SLOTS-1:0] ovf_take;
  logic [SLOTS-1:0] ovf_loaded;
  trk_dep_t release_events;

  // Page re-encryption view per tracker
  logic [SLOTS-1:0] page_blocked;
  logic [SLOTS-1:0] held;
  logic [SLOTS-1:0] page_user;
  logic [SLOTS-1:0] ovf_want;
  logic [SLOTS-1:0] mask_waiting;

  // Requests and grants of the shared services
  logic [SLOTS-1:0] ctr_want;
  logic [SLOTS-1:0] pad_want;
  logic [SLOTS-1:0] open_want;
  logic [SLOTS-1:0] mask_want;
  logic [SLOTS-1:0] cache_want;
  logic [SLOTS-1:0] ar_want;
  logic [SLOTS-1:0] job_want;
  logic [SLOTS-1:0] aw_want;
  logic [SLOTS-1:0] b_want;
  logic [SLOTS-1:0] ctr_take;
  logic [SLOTS-1:0] pad_take;
  logic [SLOTS-1:0] open_take;
  logic [SLOTS-1:0] mask_take;
  logic [SLOTS-1:0] cache_take;
  logic [SLOTS-1:0] ar_take;
  logic [SLOTS-1:0] job_take;
  logic [SLOTS-1:0] aw_take;
  logic [SLOTS-1:0] aw_fire;
  logic [SLOTS-1:0] ar_offer;
  logic [SLOTS-1:0] b_take;
  logic [SLOTS-1:0] in_incr;
  logic [SLOTS-1:0] merge_kept;
  logic [SLOTS-1:0] in_ovf;
  logic [SLOTS-1:0] in_old;
  logic [SLOTS-1:0] in_tag;
  logic [SLOTS-1:0] tag_lost;
  beat_mask_t [SLOTS-1:0] pad_need;

  // Data path status
  logic [SLOTS-1:0] w_done;
  beat_mask_t [SLOTS-1:0] row_full;
  logic job_done_valid;
  logic [SLOT_W-1:0] job_done_slot;

  // Event decode

  logic [SLOTS-1:0] slot_onehot_ctr;
  logic [SLOTS-1:0] slot_onehot_pad;
  logic [SLOTS-1:0] slot_onehot_cache;
  logic [SLOTS-1:0] slot_onehot_result;
  logic [SLOTS-1:0] slot_onehot_gen;
  logic [SLOTS-1:0] slot_onehot_r;

  assign slot_onehot_ctr = SLOTS'(1) << ctr_wr_rsp_i.slot[SLOT_W-1:0];
  assign slot_onehot_pad = SLOTS'(1) << pad_wr_rsp_i.dest.slot[SLOT_W-1:0];
  assign slot_onehot_cache = SLOTS'(1) << cache_wr_rsp_i.tag[SLOT_W-1:0];
  assign slot_onehot_result = SLOTS'(1) << mac_wr_result_slot_i[SLOT_W-1:0];
  assign slot_onehot_gen = SLOTS'(1) << mac_wr_gen_rsp_i.dest[SLOT_W-1:0];
  assign slot_onehot_r = SLOTS'(1) << mem_data_r_i.slot[SLOT_W-1:0];

  assign alloc_hit = {SLOTS{wr_alloc_valid_i}} & (SLOTS'(1) << wr_alloc_slot_i);
  assign ctr_hit = {SLOTS{ctr_wr_valid_i && in_write_range(ctr_wr_rsp_i.slot)}} & slot_onehot_ctr;
  assign pad_hit = {SLOTS{pad_wr_valid_i && in_write_range(
      pad_wr_rsp_i.dest.slot
  )}} & slot_onehot_pad;
  assign cache_hit = {SLOTS{cache_wr_rsp_valid_i && in_write_range(
      cache_wr_rsp_i.tag
  )}} & slot_onehot_cache;
  assign result_hit = {SLOTS{mac_wr_result_valid_i && in_write_range(
      mac_wr_result_slot_i
  )}} & slot_onehot_result;
  assign gen_hit = {SLOTS{mac_wr_gen_valid_i && in_write_range(
      mac_wr_gen_rsp_i.dest
  )}} & slot_onehot_gen;
  assign r_hit = {SLOTS{mem_data_r_valid_i && !mem_data_r_i.pass && in_write_range(
      mem_data_r_i.slot
  )}} & slot_onehot_r;
  assign b_hit = {SLOTS{mem_trk_b_valid_i}} & (SLOTS'(1) << mem_trk_b_i.slot);
  assign job_done_hit = {SLOTS{job_done_valid}} & (SLOTS'(1) << job_done_slot);
  assign cache_accept_hit = {SLOTS{wr_cache_req_valid_o && cache_wr_req_ready_i
      && (wr_cache_req_o.op == META_OP_WRITE)}} & (SLOTS'(1) << wr_cache_req_o.tag[SLOT_W-1:0]);

  assign open_done_hit = {SLOTS{wr_mac_open_valid_o && mac_wr_open_ready_i}}
      & (SLOTS'(1) << wr_mac_open_slot_o[SLOT_W-1:0]);

  assign release_events[DEP_WRITE_BASE-1:0] = rd_release_i;
  assign release_events[DEP_WRITE_BASE+:SLOTS] = wr_done_o;

  // Same-ID predecessor of a new write: the youngest live write with its ID
  logic [SLOTS-1:0] same_id;
  logic alloc_pred_valid;
  logic [SLOT_W-1:0] alloc_pred_slot;

  for (genvar s = 0; s < SLOTS; s++) begin : g_same_id
    assign same_id[s] = (state_q[s] != SLOT_FREE) && tail_q[s] && !b_take[s]
        && (req_q[s].id == wr_alloc_req_i.id);
  end

  always_comb begin
    alloc_pred_valid = 1'b0;
    alloc_pred_slot  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (same_id[s]) begin
        alloc_pred_valid = 1'b1;
        alloc_pred_slot  = SLOT_W'(s);
      end
    end
  end

  // Trackers

  logic ar_shown;

  assign ar_shown = trk_mem_ar_valid_i && mem_trk_ar_shown_i;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic ctr_load;
    logic protected_kind;
    logic fail;
    line_addr_t slot_line;

    assign protected_kind = (req_q[s].kind == TRK_PROTECTED);
    assign slot_line = req_q[s].addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    // The trackers leave for their response a cycle into the fail state, which keeps the control
    // port off the state registers. The response code follows the fail bit at once.
    assign fail = cfg_i.fail_held;


    // Page re-encryption. A write uses the counter block from its increment to its done, and
    // every other protected write on the blocked page is held.
    logic user_state;
    logic merged;

    assign page_blocked[s] = seq_trk_block_valid_i
        && (req_q[s].addr[AXI_ADDR_W-1:PAGE_OFFSET_W] == seq_trk_block_page_i);
    assign user_state = ((state_q[s] == SLOT_INCR) && flags_q[s].sent) || (state_q[s] == SLOT_PADS)
        || (state_q[s] == SLOT_CIPHER) || (state_q[s] == SLOT_GEN) || (state_q[s] == SLOT_TAG)
        || (state_q[s] == SLOT_AW) || (state_q[s] == SLOT_DOWN);
    assign held[s] = page_blocked[s] && protected_kind && !user_state
        && (state_q[s] != SLOT_FREE) && (state_q[s] != SLOT_RESP);
    assign page_user[s] = page_blocked[s] && protected_kind && user_state;
    assign merged = (row_full[s] != ALL_BEATS);

    // A merge counts as decrypted only once its increment is answered, since a merge dropped by
    // an overflow or a page block is done again
    assign merge_kept[s] = in_incr[s] && ctr_hit[s] && merged && !zero_q[s]
        && !ctr_wr_rsp_i.err && !ctr_wr_rsp_i.overflow;
    assign in_ovf[s] = (state_q[s] == SLOT_OVF);
    assign ovf_want[s] = in_ovf[s] && !page_blocked[s] && !fail;
    assign wr_discard_o[s] = (state_q[s] == SLOT_DROP) || ((state_q[s] == SLOT_OLD) && held[s]);

    assign mask_waiting[s] = wr_mac_mask_valid_o && (wr_mac_mask_o.slot == check_slot(s));
    assign ar_offer[s] = ar_shown && (trk_mem_ar_slot_i == check_slot(s));

    bm_trk_write_slot #(
        .TAG_WRITE_RSP(TAG_WRITE_RSP)
    ) u_slot (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .fail_i(fail),
        .cfg_fail_i(cfg_i.fail),
        .alloc_hit_i(alloc_hit[s]),
        .alloc_kind_i(wr_alloc_req_i.kind),
        .protected_i(protected_kind),
        .covers_i(covers_q[s]),
        .dep_clear_i(dep_q[s] == '0),
        .held_i(held[s]),
        .page_blocked_i(page_blocked[s]),
        .merged_i(merged),
        .w_done_i(w_done[s]),
        .row_full_i(row_full[s]),
        .mask_waiting_i(mask_waiting[s]),
        .ctr_hit_i(ctr_hit[s]),
        .pad_hit_i(pad_hit[s]),
        .cache_hit_i(cache_hit[s]),
        .cache_accept_hit_i(cache_accept_hit[s]),
        .open_done_hit_i(open_done_hit[s]),
        .result_hit_i(result_hit[s]),
        .gen_hit_i(gen_hit[s]),
        .r_hit_i(r_hit[s]),
        .b_hit_i(b_hit[s]),
        .job_done_hit_i(job_done_hit[s]),
        .ctr_wr_rsp_i(ctr_wr_rsp_i),
        .pad_beat_i(pad_wr_rsp_i.dest.beat),
        .cache_err_i(cache_wr_rsp_i.err),
        .result_match_i(mac_wr_result_match_i),
        .r_resp_i(mem_data_r_i.resp),
        .r_last_i(mem_data_r_i.last),
        .b_resp_i(mem_trk_b_i.resp),
        .ctr_take_i(ctr_take[s]),
        .pad_take_i(pad_take[s]),
        .open_take_i(open_take[s]),
        .mask_take_i(mask_take[s]),
        .cache_take_i(cache_take[s]),
        .ar_take_i(ar_take[s]),
        .ar_offer_i(ar_offer[s]),
        .job_take_i(job_take[s]),
        .aw_take_i(aw_take[s]),
        .aw_fire_i(aw_fire[s]),
        .b_take_i(b_take[s]),
        .ovf_take_i(ovf_take[s]),
        .ovf_loaded_i(ovf_loaded[s]),
        .state_o(state_q[s]),
        .flags_o(flags_q[s]),
        .resp_o(resp_q[s]),
        .zero_o(zero_q[s]),
        .done_o(done_q[s]),
        .ctr_load_o(ctr_load),
        .tag_lost_o(tag_lost[s])
    );
    always_ff @(posedge clk_i) begin
      if (ctr_load) begin
        ctr_q[s] <= ctr_wr_rsp_i.ctr;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_hit[s]) begin
        req_q[s] <= wr_alloc_req_i;
        covers_q[s] <= burst_bytes(wr_alloc_req_i.len, wr_alloc_req_i.size) == 13'(LINE_BYTES);
      end
    end

    // An event in the cycle of allocation already counts. The mask is read only past SLOT_FREE.
    always_ff @(posedge clk_i) begin
      if (alloc_hit[s]) begin
        dep_q[s] <= wr_alloc_dep_i & ~release_events;
      end else if ((dep_q[s] & release_events) != '0) begin
        dep_q[s] <= dep_q[s] & ~release_events;
      end
    end

    // Same-ID order of B
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pred_valid_q[s] <= 1'b0;
      end else if (alloc_hit[s]) begin
        pred_valid_q[s] <= alloc_pred_valid;
      end else if (pred_valid_q[s] && b_take[pred_slot_q[s]]) begin
        pred_valid_q[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_hit[s]) begin
        pred_slot_q[s] <= alloc_pred_slot;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_q[s] <= 1'b0;
      end else if (alloc_hit[s] || (wr_alloc_valid_i && same_id[s])) begin
        tail_q[s] <= alloc_hit[s];
      end
    end

    // Service requests
    assign ctr_want[s] = (state_q[s] == SLOT_LOOKUP || state_q[s] == SLOT_INCR) && !flags_q[s].sent
        && !held[s];
    assign pad_want[s] = (flags_q[s].pad_need != '0)
        && (state_q[s] == SLOT_OLD || state_q[s] == SLOT_PADS) && !held[s];
    assign open_want[s] = (state_q[s] == SLOT_OPEN) && !flags_q[s].sent && !held[s];
    assign mask_want[s] = (state_q[s] == SLOT_OLD) && !flags_q[s].mask_sent && !held[s];
    assign cache_want[s] = ((state_q[s] == SLOT_OLD || state_q[s] == SLOT_ZERO
        || state_q[s] == SLOT_MAC) && !flags_q[s].tag_sent && !held[s])
        || ((state_q[s] == SLOT_TAG) && !flags_q[s].sent && !flags_q[s].tag_lost);
    assign ar_want[s] = (state_q[s] == SLOT_OLD) && !flags_q[s].ar_sent && !held[s];
    assign job_want[s] = (state_q[s] == SLOT_CIPHER) && !flags_q[s].sent;

    // B waits for the last W beat as well, since AXI allows no B before it
    assign b_want[s] = (state_q[s] == SLOT_RESP) && !pred_valid_q[s] && w_done[s];

    assign in_incr[s] = (state_q[s] == SLOT_INCR);
    assign in_old[s] = (state_q[s] == SLOT_OLD);
    assign in_tag[s] = (state_q[s] == SLOT_TAG);
    assign pad_need[s] = flags_q[s].pad_need;

    assign wr_free_o[s] = (state_q[s] == SLOT_FREE);
    assign wr_active_line_o[s] = slot_line;
    assign wr_pending_o[s] = protected_kind && (state_q[s] != SLOT_FREE)
        && (state_q[s] != SLOT_RESP);
  end

  assign wr_done_o = done_q;
  assign wr_page_busy_o = |page_user;
  assign wr_decrypted_o = merge_kept != '0;

  // Re-encryption requests. One page is offered at a time and stays on offer until taken. The
  // register is not refilled in the cycle it is taken, so the next pick already sees the block
  // of that page and leaves out the writes that wait on it.
  logic ovf_valid_q;
  logic [SLOT_W-1:0] ovf_slot_q;
  page_addr_t ovf_page_q;
  logic [SLOTS-1:0] ovf_grant;
  logic [SLOT_W-1:0] ovf_index;
  logic ovf_grant_valid;
  logic ovf_load;

  bm_rr_arb #(
      .NUM_REQS(SLOTS)
  ) u_ovf_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ovf_want),
      .advance_i    (ovf_load),
      .grant_o      (ovf_grant),
      .grant_index_o(ovf_index),
      .grant_valid_o(ovf_grant_valid)
  );

  assign ovf_load = ovf_grant_valid && !ovf_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_valid_q <= 1'b0;
    end else if (ovf_load || ovf_valid_q) begin
      ovf_valid_q <= !cfg_i.fail && (ovf_load || !seq_trk_ovf_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ovf_load) begin
      ovf_slot_q <= ovf_index;
      ovf_page_q <= req_q[ovf_index].addr[AXI_ADDR_W-1:PAGE_OFFSET_W];
    end
  end

  assign ovf_loaded = {SLOTS{ovf_valid_q}} & (SLOTS'(1) << ovf_slot_q);
  assign ovf_take = ovf_loaded & {SLOTS{seq_trk_ovf_ready_i}};
  assign trk_seq_ovf_valid_o = ovf_valid_q;
  assign trk_seq_ovf_page_o = ovf_page_q;

  // Pass-through AWs leave in allocation order, so their W beats follow s_axi W in order
  logic pass_head_valid;
  logic [SLOT_W-1:0] pass_head;
  logic pass_pop;
  logic [$clog2(SLOTS+1)-1:0] unused_pass_count;
  logic unused_pass_push_ready;

  bm_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_pass_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wr_alloc_valid_i && wr_alloc_req_i.kind == TRK_PASS),
      .push_data_i (wr_alloc_slot_i),
      .push_ready_o(unused_pass_push_ready),
      .pop_valid_o (pass_head_valid),
      .pop_data_o  (pass_head),
      .pop_ready_i (pass_pop),
      .count_o     (unused_pass_count)
  );

  for (genvar s = 0; s < SLOTS; s++) begin : g_aw_want
    assign aw_want[s] = ((state_q[s] == SLOT_AW) && !flags_q[s].sent)
        || (pass_head_valid && pass_head == SLOT_W'(s) && state_q[s] == SLOT_PASS);
  end

  assign pass_pop = pass_head_valid && aw_take[pass_head];

  // Shared services and the data path

  bm_trk_write_service u_service (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .wipe_valid_i        (wipe_valid_i),
      .wipe_row_i          (wipe_row_i),
      .req_i               (req_q),
      .ctr_i               (ctr_q),
      .zero_i              (zero_q),
      .resp_i              (resp_q),
      .pad_need_i          (pad_need),
      .in_incr_i           (in_incr),
      .in_old_i            (in_old),
      .in_tag_i            (in_tag),
      .ctr_want_i          (ctr_want),
      .pad_want_i          (pad_want),
      .open_want_i         (open_want),
      .mask_want_i         (mask_want),
      .cache_want_i        (cache_want),
      .ar_want_i           (ar_want),
      .job_want_i          (job_want),
      .aw_want_i           (aw_want),
      .b_want_i            (b_want),
      .cache_hit_i         (cache_hit),
      .ctr_take_o          (ctr_take),
      .pad_take_o          (pad_take),
      .open_take_o         (open_take),
      .mask_take_o         (mask_take),
      .cache_take_o        (cache_take),
      .ar_take_o           (ar_take),
      .job_take_o          (job_take),
      .aw_take_o           (aw_take),
      .aw_fire_o           (aw_fire),
      .b_take_o            (b_take),
      .w_done_o            (w_done),
      .row_full_o          (row_full),
      .job_done_valid_o    (job_done_valid),
      .job_done_slot_o     (job_done_slot),
      .wr_alloc_valid_i    (wr_alloc_valid_i),
      .wr_alloc_slot_i     (wr_alloc_slot_i),
      .wr_alloc_req_i      (wr_alloc_req_i),
      .s_axi_wvalid_i      (s_axi_wvalid_i),
      .s_axi_wready_o      (s_axi_wready_o),
      .s_axi_wdata_i       (s_axi_wdata_i),
      .s_axi_wstrb_i       (s_axi_wstrb_i),
      .s_axi_wlast_i       (s_axi_wlast_i),
      .s_axi_bvalid_o      (s_axi_bvalid_o),
      .s_axi_bready_i      (s_axi_bready_i),
      .s_axi_bid_o         (s_axi_bid_o),
      .s_axi_bresp_o       (s_axi_bresp_o),
      .wr_ctr_valid_o      (wr_ctr_valid_o),
      .wr_ctr_req_o        (wr_ctr_req_o),
      .ctr_wr_ready_i      (ctr_wr_ready_i),
      .wr_pad_valid_o      (wr_pad_valid_o),
      .wr_pad_req_o        (wr_pad_req_o),
      .pad_wr_ready_i      (pad_wr_ready_i),
      .pad_wr_valid_i      (pad_wr_valid_i),
      .pad_wr_rsp_i        (pad_wr_rsp_i),
      .wr_mac_open_valid_o (wr_mac_open_valid_o),
      .wr_mac_open_slot_o  (wr_mac_open_slot_o),
      .mac_wr_open_ready_i (mac_wr_open_ready_i),
      .wr_mac_mask_valid_o (wr_mac_mask_valid_o),
      .wr_mac_mask_o       (wr_mac_mask_o),
      .mac_wr_mask_ready_i (mac_wr_mask_ready_i),
      .wr_mac_tag_valid_o  (wr_mac_tag_valid_o),
      .wr_mac_tag_slot_o   (wr_mac_tag_slot_o),
      .wr_mac_tag_o        (wr_mac_tag_o),
      .wr_mac_gen_valid_o  (wr_mac_gen_valid_o),
      .wr_mac_gen_beat_o   (wr_mac_gen_beat_o),
      .mac_wr_gen_ready_i  (mac_wr_gen_ready_i),
      .mac_wr_gen_valid_i  (mac_wr_gen_valid_i),
      .mac_wr_gen_rsp_i    (mac_wr_gen_rsp_i),
      .wr_cache_req_valid_o(wr_cache_req_valid_o),
      .wr_cache_req_o      (wr_cache_req_o),
      .cache_wr_req_ready_i(cache_wr_req_ready_i),
      .cache_wr_rsp_i      (cache_wr_rsp_i),
      .wr_mem_ar_valid_o   (wr_mem_ar_valid_o),
      .wr_mem_ar_o         (wr_mem_ar_o),
      .mem_wr_ar_ready_i   (mem_wr_ar_ready_i),
      .mem_data_r_valid_i  (mem_data_r_valid_i),
      .mem_data_r_i        (mem_data_r_i),
      .trk_mem_aw_valid_o  (trk_mem_aw_valid_o),
      .trk_mem_aw_o        (trk_mem_aw_o),
      .mem_trk_aw_ready_i  (mem_trk_aw_ready_i),
      .trk_mem_w_valid_o   (trk_mem_w_valid_o),
      .trk_mem_w_o         (trk_mem_w_o),
      .mem_trk_w_ready_i   (mem_trk_w_ready_i)
  );

  // Only the slot that the cache answers can lose its tag write in a cycle
  assign wr_tag_lost_valid_o = |tag_lost;
  assign wr_tag_lost_slot_o  = cache_wr_rsp_i.tag[SLOT_W-1:0];

  logic unused_write_signals;
  assign unused_write_signals = ^{
    ovf_grant,
    unused_pass_count,
    unused_pass_push_ready,
    cfg_i,
    ctr_wr_rsp_i.old_minor
  };

endmodule
