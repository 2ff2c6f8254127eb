// The sixteen write trackers. A protected write waits for the older requests to its line, then
// either increments its counter at once (a full line) or first looks up the old counter, reads and
// checks the old line under its own check slot and increments after that (a partial line). New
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
    input  cfg_t                                   cfg_i,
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
    output logic          [NUM_WRITE_TRACKERS-1:0] wr_discard_o
);

  localparam int unsigned SLOTS = NUM_WRITE_TRACKERS;
  localparam int unsigned SLOT_W = WRITE_SLOT_W;
  localparam beat_mask_t ALL_BEATS = '1;

  typedef enum logic [4:0] {
    SLOT_FREE    = 5'd0,
    SLOT_REFUSED = 5'd1,
    SLOT_PASS    = 5'd2,
    SLOT_WAIT    = 5'd3,
    SLOT_LOOKUP  = 5'd4,
    SLOT_OPEN    = 5'd5,
    SLOT_OLD     = 5'd6,
    SLOT_ZERO    = 5'd7,
    SLOT_INCR    = 5'd8,
    SLOT_PADS    = 5'd9,
    SLOT_CIPHER  = 5'd10,
    SLOT_GEN     = 5'd11,
    SLOT_TAG     = 5'd12,
    SLOT_AW      = 5'd13,
    SLOT_DOWN    = 5'd14,
    SLOT_RESP    = 5'd15,
    SLOT_DROP    = 5'd16,
    SLOT_OVF     = 5'd17
  } slot_state_e;

  // Progress of the request of the current state and of the old-line check
  typedef struct packed {
    logic sent;
    logic stale;
    logic mask_sent;
    logic tag_sent;
    logic ar_sent;
    logic r_done;
    logic r_ok;
    logic tag_done;
    logic tag_ok;
    logic result_done;
    logic match;
    logic pads_asked;
    beat_mask_t pad_need;
    beat_mask_t pad_want;
    beat_mask_t pad_got;
  } slot_flags_t;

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
  logic [SLOTS-1:0] b_take;
  logic [SLOTS-1:0] in_incr;
  logic [SLOTS-1:0] merge_kept;
  logic [SLOTS-1:0] in_ovf;
  logic [SLOTS-1:0] in_old;
  logic [SLOTS-1:0] in_tag;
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

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    slot_state_e state_d;
    slot_flags_t flags_d;
    axi_resp_e resp_d;
    logic zero_d;
    logic ctr_load;
    logic slot_event;
    logic old_complete;
    logic old_good;
    logic protected_kind;
    logic fail;
    line_addr_t slot_line;

    assign protected_kind = (req_q[s].kind == TRK_PROTECTED);
    assign slot_line = req_q[s].addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    assign fail = cfg_i.fail;

    assign old_complete = flags_q[s].mask_sent && flags_q[s].tag_sent && flags_q[s].ar_sent
        && flags_q[s].r_done && flags_q[s].tag_done && flags_q[s].pads_asked
        && (flags_q[s].pad_need == '0) && (flags_q[s].pad_got == flags_q[s].pad_want)
        && (flags_q[s].result_done || !flags_q[s].tag_ok);
    assign old_good = flags_q[s].r_ok && flags_q[s].tag_ok && flags_q[s].match;

    // Page re-encryption. A write uses the counter block from its increment to its done, and
    // every other protected write on the blocked page is held.
    logic user_state;
    logic drop_quiet;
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

    // A dropped merge waits for everything it sent into the MAC engine and the pad engine, so that
    // nothing of it lands on the check after the slot is opened again.
    assign mask_waiting[s] = wr_mac_mask_valid_o && (wr_mac_mask_o.slot == check_slot(s));
    assign drop_quiet = (!flags_q[s].ar_sent || flags_q[s].r_done)
        && (!flags_q[s].tag_sent || flags_q[s].tag_done) && !mask_waiting[s]
        && (flags_q[s].pad_got == (flags_q[s].pad_want & ~flags_q[s].pad_need))
        && (flags_q[s].result_done || !(flags_q[s].mask_sent && flags_q[s].tag_ok
        && flags_q[s].r_done));

    always_comb begin
      state_d  = state_q[s];
      flags_d  = flags_q[s];
      resp_d   = resp_q[s];
      zero_d   = zero_q[s];
      ctr_load = 1'b0;

      // Responses that only set progress flags
      if (pad_take[s]) begin
        flags_d.pad_need[lowest_beat(flags_q[s].pad_need)] = 1'b0;
      end
      if (pad_hit[s]) begin
        flags_d.pad_got[pad_wr_rsp_i.dest.beat] = 1'b1;
      end

      unique case (state_q[s])
        SLOT_FREE: begin
          if (alloc_hit[s]) begin
            flags_d = '0;
            zero_d  = 1'b0;
            resp_d  = AXI_RESP_OKAY;
            unique case (wr_alloc_req_i.kind)
              TRK_PASS: state_d = SLOT_PASS;
              TRK_PROTECTED: state_d = SLOT_WAIT;
              default: state_d = SLOT_REFUSED;
            endcase
          end
        end

        SLOT_REFUSED: begin
          if (w_done[s]) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end
        end

        SLOT_PASS: begin
          if (aw_take[s]) state_d = SLOT_DOWN;
        end

        // A full line needs all its beats to know it is full; a write that cannot cover the line
        // is partial from the start and may begin its lookup before its data is in.
        SLOT_WAIT: begin
          if (fail) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end else if (dep_q[s] == '0 && (w_done[s] || !covers_q[s])) begin
            flags_d.sent = 1'b0;
            if (w_done[s] && row_full[s] == ALL_BEATS) begin
              state_d = SLOT_INCR;
            end else begin
              state_d = SLOT_LOOKUP;
            end
          end
        end

        // A lookup that was out while the page got blocked is asked again after the release
        SLOT_LOOKUP: begin
          if (ctr_take[s]) flags_d.sent = 1'b1;
          if (ctr_hit[s] && (flags_q[s].stale || held[s])) begin
            flags_d.sent  = 1'b0;
            flags_d.stale = 1'b0;
          end else if (ctr_hit[s]) begin
            if (ctr_wr_rsp_i.err) begin
              resp_d  = AXI_RESP_SLVERR;
              state_d = SLOT_RESP;
            end else begin
              ctr_load = 1'b1;
              flags_d.sent = 1'b0;
              if (ctr_wr_rsp_i.ctr == '0) begin
                zero_d  = 1'b1;
                state_d = SLOT_ZERO;
              end else begin
                state_d = SLOT_OPEN;
              end
            end
          end else if (fail) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end else if (held[s] && flags_q[s].sent) begin
            flags_d.stale = 1'b1;
          end
        end

        // Everything else of the check follows the open into the MAC engine
        SLOT_OPEN: begin
          if (open_take[s]) flags_d.sent = 1'b1;
          if (held[s] && (open_done_hit[s] || !flags_q[s].sent)) begin
            flags_d = '0;
            state_d = SLOT_LOOKUP;
          end else if (open_done_hit[s]) begin
            state_d = SLOT_OLD;
          end else if (fail && !flags_q[s].sent && !open_take[s]) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end
        end

        // Old line: its counter is known and the check is open. The mask, the stored tag, the
        // data read and the pads of the beats the merge keeps go out in any order.
        SLOT_OLD: begin
          if (mask_take[s]) flags_d.mask_sent = 1'b1;
          if (cache_take[s]) flags_d.tag_sent = 1'b1;
          if (ar_take[s]) begin
            flags_d.ar_sent = 1'b1;
            flags_d.r_ok = 1'b1;
          end
          if (r_hit[s]) begin
            if (mem_data_r_i.resp != AXI_RESP_OKAY) flags_d.r_ok = 1'b0;
            if (mem_data_r_i.last) flags_d.r_done = 1'b1;
          end
          if (cache_hit[s]) begin
            flags_d.tag_done = 1'b1;
            flags_d.tag_ok   = !cache_wr_rsp_i.err;
          end
          if (result_hit[s]) begin
            flags_d.result_done = 1'b1;
            flags_d.match = mac_wr_result_match_i;
          end
          if (!flags_q[s].pads_asked && w_done[s]) begin
            flags_d.pads_asked = 1'b1;
            flags_d.pad_need   = ~row_full[s];
            flags_d.pad_want   = ~row_full[s];
          end

          // In the fail state only the data read in flight is waited for
          if (held[s]) begin
            state_d = SLOT_DROP;
          end else if (fail && (flags_q[s].r_done || (!flags_q[s].ar_sent && !ar_take[s]))) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end else if (old_complete) begin
            if (old_good) begin
              flags_d.sent = 1'b0;
              state_d = SLOT_INCR;
            end else begin
              resp_d  = AXI_RESP_SLVERR;
              state_d = SLOT_RESP;
            end
          end
        end

        // Merge dropped on a blocked page
        SLOT_DROP: begin
          if (r_hit[s] && mem_data_r_i.last) flags_d.r_done = 1'b1;
          if (cache_hit[s]) flags_d.tag_done = 1'b1;
          if (result_hit[s]) flags_d.result_done = 1'b1;
          if (fail && (flags_q[s].r_done || !flags_q[s].ar_sent)) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end else if (drop_quiet) begin
            flags_d = '0;
            state_d = SLOT_LOOKUP;
          end
        end

        // The line was never written, so the merge keeps zeros
        SLOT_ZERO: begin
          if (fail) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end else if (held[s]) begin
            flags_d = '0;
            zero_d  = 1'b0;
            state_d = SLOT_LOOKUP;
          end else if (w_done[s]) begin
            flags_d.sent = 1'b0;
            state_d = SLOT_INCR;
          end
        end

        // An increment is done only when the counter manager answers it. An error fails the write
        // before anything is made with the new counter, and an overflow asks for re-encryption of
        // the page, or waits for the release when the page is already blocked. A partial write
        // then merges again from a new lookup, since its merge only read the old counter.
        SLOT_INCR: begin
          if (ctr_take[s]) flags_d.sent = 1'b1;
          if (ctr_hit[s]) begin
            if (ctr_wr_rsp_i.err) begin
              resp_d  = AXI_RESP_SLVERR;
              state_d = SLOT_RESP;
            end else if (ctr_wr_rsp_i.overflow) begin
              flags_d = '0;
              if (!page_blocked[s]) state_d = SLOT_OVF;
              else if (merged) state_d = SLOT_LOOKUP;
            end else begin
              ctr_load = 1'b1;
              flags_d.pad_need = ALL_BEATS;
              flags_d.pad_want = ALL_BEATS;
              flags_d.pad_got = '0;
              state_d = SLOT_PADS;
            end
          end else if (fail) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end
        end

        SLOT_PADS: begin
          if (fail) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end else if (flags_q[s].pad_need == '0 && flags_q[s].pad_got == ALL_BEATS) begin
            flags_d.sent = 1'b0;
            state_d = SLOT_CIPHER;
          end
        end

        SLOT_CIPHER: begin
          if (job_take[s]) flags_d.sent = 1'b1;
          if (job_done_hit[s]) begin
            state_d = SLOT_GEN;
          end else if (fail && !flags_q[s].sent && !job_take[s]) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end
        end

        SLOT_GEN: begin
          if (gen_hit[s]) begin
            flags_d.sent = 1'b0;
            state_d = SLOT_TAG;
          end else if (fail) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end
        end

        // The line may go downstream only once its new tag is in the MAC line
        SLOT_TAG: begin
          if (cache_take[s]) flags_d.sent = 1'b1;
          if (TAG_WRITE_RSP ? cache_hit[s] : cache_accept_hit[s]) begin
            if (TAG_WRITE_RSP && cache_wr_rsp_i.err) begin
              resp_d  = AXI_RESP_SLVERR;
              state_d = SLOT_RESP;
            end else begin
              state_d = SLOT_AW;
            end
          end else if (fail) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end
        end

        SLOT_AW: begin
          if (aw_take[s]) begin
            state_d = SLOT_DOWN;
          end else if (fail) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end
        end

        SLOT_DOWN: begin
          if (b_hit[s]) begin
            resp_d  = (fail && protected_kind) ? AXI_RESP_SLVERR : mem_trk_b_i.resp;
            state_d = SLOT_RESP;
          end
        end

        // A region write still waiting for its turn on B when the fail state begins gets SLVERR
        // too, although its data already reached memory
        SLOT_RESP: begin
          if (fail && protected_kind) resp_d = AXI_RESP_SLVERR;
          if (b_take[s]) state_d = SLOT_FREE;
        end

        // A block of the page that another write asked for serves this one as well
        SLOT_OVF: begin
          if (fail) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end else if (ovf_take[s] || (page_blocked[s] && !ovf_loaded[s])) begin
            state_d = merged ? SLOT_LOOKUP : SLOT_INCR;
          end
        end

        default: state_d = SLOT_FREE;
      endcase
    end

    assign slot_event = alloc_hit[s] || ctr_hit[s] || pad_hit[s] || cache_hit[s]
        || cache_accept_hit[s] || result_hit[s] || gen_hit[s] || r_hit[s] || b_hit[s]
        || job_done_hit[s] || open_done_hit[s] || ctr_take[s] || pad_take[s] || open_take[s] || mask_take[s]
        || cache_take[s] || ar_take[s] || job_take[s] || aw_take[s] || b_take[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[s] <= SLOT_FREE;
        flags_q[s] <= '0;
        resp_q[s]  <= AXI_RESP_OKAY;
        zero_q[s]  <= 1'b0;
      end else if (slot_event || state_d != state_q[s] || flags_d != flags_q[s]
          || resp_d != resp_q[s]) begin
        state_q[s] <= state_d;
        flags_q[s] <= flags_d;
        resp_q[s]  <= resp_d;
        zero_q[s]  <= zero_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_q[s] <= 1'b0;
      end else if (done_q[s] || state_d != state_q[s]) begin
        done_q[s] <= protected_kind && (state_q[s] != SLOT_FREE) && (state_q[s] != SLOT_RESP)
            && (state_d == SLOT_RESP);
      end
    end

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

    // An event in the cycle of allocation already counts
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dep_q[s] <= '0;
      end else if (alloc_hit[s]) begin
        dep_q[s] <= wr_alloc_dep_i & ~release_events;
      end else if ((dep_q[s] & release_events) != '0) begin
        dep_q[s] <= dep_q[s] & ~release_events;
      end
    end

    // Same-ID order of B
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pred_valid_q[s] <= 1'b0;
        pred_slot_q[s]  <= '0;
      end else if (alloc_hit[s]) begin
        pred_valid_q[s] <= alloc_pred_valid;
        pred_slot_q[s]  <= alloc_pred_slot;
      end else if (pred_valid_q[s] && b_take[pred_slot_q[s]]) begin
        pred_valid_q[s] <= 1'b0;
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
    assign cache_want[s] = ((state_q[s] == SLOT_OLD) && !flags_q[s].tag_sent && !held[s])
        || ((state_q[s] == SLOT_TAG) && !flags_q[s].sent);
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
    assign aw_want[s] = (state_q[s] == SLOT_AW)
        || (pass_head_valid && pass_head == SLOT_W'(s) && state_q[s] == SLOT_PASS);
  end

  assign pass_pop = pass_head_valid && aw_take[pass_head];

  // Shared services and the data path

  bm_trk_write_service u_service (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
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

  logic unused_write_signals;
  assign unused_write_signals = ^{
    ovf_grant,
    unused_pass_count,
    unused_pass_push_ready,
    cfg_i,
    ctr_wr_rsp_i.old_minor
  };

endmodule
