// Read trackers of the request tracker. A protected read fetches its counter and its stored tag
// once no older write to its line is pending, then asks for the pads of the beats it returns
// and for its tag mask, while its line comes back from memory into the read buffer. A read
// becomes ready for the R channel once its outcome is known, and we release the line to
// younger writes as soon as data, counter and stored tag are all in. A read on a page under
// re-encryption that has no counter yet is held, drops what it has and starts over after the
// release. Pass-through and refused reads only keep their place in ID order here, and
// bm_trk_rresp streams every read upstream.
module bm_trk_read
  import bm_pkg::*;
  import bm_trk_pkg::*;
#(
    parameter int unsigned NUM_READ_TRACKERS = 32
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  trk_cfg_t                              cfg_i,
    input  logic                                  wipe_valid_i,
    input  logic         [        WIPE_ROW_W-1:0] wipe_row_i,
    // allocation
    input  logic                                  rd_alloc_valid_i,
    input  logic         [       READ_SLOT_W-1:0] rd_alloc_slot_i,
    input  trk_req_t                              rd_alloc_req_i,
    input  trk_dep_t                              rd_alloc_dep_i,
    input  logic                                  rd_alloc_pred_valid_i,
    input  logic         [       READ_SLOT_W-1:0] rd_alloc_pred_slot_i,
    // tracker state and events
    output logic         [ MAX_READ_TRACKERS-1:0] rd_free_o,
    output line_addr_t   [ MAX_READ_TRACKERS-1:0] rd_active_line_o,
    output logic         [ MAX_READ_TRACKERS-1:0] rd_pending_o,
    output logic         [ MAX_READ_TRACKERS-1:0] rd_release_o,
    input  logic         [NUM_WRITE_TRACKERS-1:0] wr_done_i,
    output logic                                  rd_done_valid_o,
    output logic         [       READ_SLOT_W-1:0] rd_done_slot_o,
    output logic         [            S_ID_W-1:0] rd_done_id_o,
    output logic                                  rd_idle_o,
    // page re-encryption
    input  logic                                  seq_trk_block_valid_i,
    input  page_addr_t                            seq_trk_block_page_i,
    output logic                                  rd_page_busy_o,
    output logic                                  rd_decrypted_o,
    output logic         [ MAX_READ_TRACKERS-1:0] rd_discard_o,
    // counter manager
    output logic                                  rd_ctr_valid_o,
    output ctr_req_t                              rd_ctr_req_o,
    input  logic                                  rd_ctr_ready_i,
    input  logic                                  ctr_rd_valid_i,
    input  ctr_rsp_t                              ctr_rd_rsp_i,
    // pad engine
    output logic                                  rd_pad_valid_o,
    output pad_req_t                              rd_pad_req_o,
    input  logic                                  rd_pad_ready_i,
    input  logic                                  pad_rd_valid_i,
    input  pad_rsp_t                              pad_rd_rsp_i,
    // MAC engine
    output logic                                  rd_mac_open_valid_o,
    output chk_slot_t                             rd_mac_open_slot_o,
    output logic                                  rd_mac_mask_valid_o,
    output mac_chk_req_t                          rd_mac_mask_o,
    input  logic                                  rd_mac_mask_ready_i,
    output logic                                  rd_mac_tag_valid_o,
    output chk_slot_t                             rd_mac_tag_slot_o,
    output tag_t                                  rd_mac_tag_o,
    input  logic                                  mac_rd_result_valid_i,
    input  chk_slot_t                             mac_rd_result_slot_i,
    input  logic                                  mac_rd_result_match_i,
    // metadata cache, tag reads
    output logic                                  rd_cache_req_valid_o,
    output meta_req_t                             rd_cache_req_o,
    input  logic                                  rd_cache_req_ready_i,
    input  logic                                  cache_rd_rsp_valid_i,
    input  meta_rsp_t                             cache_rd_rsp_i,
    // memory port
    output logic                                  rd_mem_ar_valid_o,
    // an address is on rd_mem_ar_o, valid or withheld by the fail state
    output logic                                  rd_mem_ar_offer_o,
    output dn_ar_t                                rd_mem_ar_o,
    input  logic                                  mem_rd_ar_ready_i,
    // the tracker's AR output register and whether m_axi AR shows it
    input  logic                                  trk_mem_ar_valid_i,
    input  chk_slot_t                             trk_mem_ar_slot_i,
    input  logic                                  mem_trk_ar_shown_i,
    input  logic                                  mem_data_r_valid_i,
    input  dn_r_t                                 mem_data_r_i,
    output logic                                  trk_mem_pass_rready_o,
    // upstream R
    output logic                                  s_axi_rvalid_o,
    input  logic                                  s_axi_rready_i,
    output logic         [            S_ID_W-1:0] s_axi_rid_o,
    output logic         [        AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic         [                   1:0] s_axi_rresp_o,
    output logic                                  s_axi_rlast_o
);

  localparam int unsigned N = NUM_READ_TRACKERS;


  // Tracker state
  logic [N-1:0] valid_q;
  trk_req_t req_q[N];
  logic [NUM_WRITE_TRACKERS-1:0] dep_q[N];
  logic [N-1:0] wait_pred_q;
  logic [READ_SLOT_W-1:0] pred_slot_q[N];
  logic [N-1:0] ar_todo_q;
  logic [N-1:0] ar_sent_q;
  logic [N-1:0] ar_offered_q;
  logic [N-1:0] ar_offered;
  logic [N-1:0] data_done_q;
  logic [N-1:0] dn_err_q;
  axi_resp_e dn_resp_q[N];
  logic [N-1:0] ctr_todo_q;
  logic [N-1:0] ctr_wait_q;
  logic [N-1:0] ctr_done_q;
  logic [N-1:0] zero_q;
  logic [N-1:0] ctr_err_q;
  line_ctr_t ctr_q[N];
  logic [N-1:0] tag_todo_q;
  logic [N-1:0] tag_wait_q;
  logic [N-1:0] tag_done_q;
  logic [N-1:0] tag_ok_q;
  logic [N-1:0] tag_err_q;
  beat_mask_t pad_todo_q[N];
  beat_mask_t pad_wait_q[N];
  logic [N-1:0] mask_todo_q;
  logic [N-1:0] mask_issued_q;
  logic [N-1:0] mask_sent_q;
  logic [N-1:0] result_done_q;
  logic [N-1:0] match_q;
  logic [N-1:0] released_q;
  logic [N-1:0] started_q;
  logic [N-1:0] up_done_q;
  logic [N-1:0] ctr_stale_q;
  logic [N-1:0] tag_stale_q;
  logic [N-1:0] data_stale_q;
  logic [N-1:0] redo_q;

  // Per-slot views
  logic [N-1:0] is_protected;
  logic [N-1:0] is_refused;
  logic [N-1:0] dep_clear;
  logic [N-1:0] pads_quiet;
  logic [N-1:0] result_owed;
  logic [N-1:0] release_now;
  logic [N-1:0] resp_ready;
  logic [N-1:0] stream_ready;
  logic [N-1:0] armed;
  logic [N-1:0] late;
  logic [N-1:0] spec_ready;
  logic [N-1:0] zero_data;
  axi_resp_e resp_code[N];
  logic [N-1:0] free_now;
  logic [N-1:0] page_blocked;
  logic [N-1:0] held;
  logic [N-1:0] ctr_drop;
  logic [N-1:0] tag_drop;
  logic [N-1:0] data_drop;

  // Events of this cycle, decoded per slot
  logic [N-1:0] alloc_hit;
  logic [N-1:0] ar_hit;
  logic [N-1:0] data_hit;
  logic [N-1:0] ctr_take_hit;
  logic [N-1:0] ctr_rsp_hit;
  logic [N-1:0] tag_take_hit;
  logic [N-1:0] tag_rsp_hit;
  logic [N-1:0] tag_fwd_hit;
  logic [N-1:0] pad_take_hit;
  logic [N-1:0] pad_rsp_hit;
  logic [N-1:0] mask_take_hit;
  logic [N-1:0] mask_sent_hit;
  logic [N-1:0] result_hit;
  logic [N-1:0] open_sent_hit;
  logic [N-1:0] start_hit;
  logic [N-1:0] cancel_hit;
  logic [N-1:0] done_hit;

  logic start_valid;
  logic [READ_SLOT_W-1:0] start_slot;
  logic cancel_valid;
  logic [READ_SLOT_W-1:0] cancel_slot;
  logic done_valid;
  logic [READ_SLOT_W-1:0] done_slot;
  logic rresp_idle;

  // Data reads

  logic fast_taken;

  bm_trk_read_issue #(
      .NUM_READ_TRACKERS(N)
  ) u_issue (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_fail_i           (cfg_i.fail),
      .cfg_fail_held_i      (cfg_i.fail_held),
      .seq_trk_block_valid_i(seq_trk_block_valid_i),
      .seq_trk_block_page_i (seq_trk_block_page_i),
      .rd_alloc_valid_i     (rd_alloc_valid_i),
      .rd_alloc_slot_i      (rd_alloc_slot_i),
      .rd_alloc_req_i       (rd_alloc_req_i),
      .rd_alloc_dep_i       (rd_alloc_dep_i),
      .rd_alloc_pred_valid_i(rd_alloc_pred_valid_i),
      .valid_i              (valid_q),
      .ar_todo_i            (ar_todo_q),
      .protected_i          (is_protected),
      .dep_clear_i          (dep_clear),
      .held_i               (held),
      .redo_i               (redo_q),
      .wait_pred_i          (wait_pred_q),
      .req_i                (req_q),
      .fast_taken_o         (fast_taken),
      .ar_hit_o             (ar_hit),
      .rd_mem_ar_valid_o    (rd_mem_ar_valid_o),
      .rd_mem_ar_offer_o    (rd_mem_ar_offer_o),
      .rd_mem_ar_o          (rd_mem_ar_o),
      .mem_rd_ar_ready_i    (mem_rd_ar_ready_i)
  );

  // Service requests

  logic [N-1:0] ctr_req;
  logic [N-1:0] tag_req;
  logic [N-1:0] mask_req;
  logic [N-1:0] pad_req;
  logic [N-1:0] open_req;
  logic tag_keep;
  line_addr_t [N-1:0] line_of;
  line_ctr_t [N-1:0] ctr_of;
  beat_mask_t [N-1:0] pad_todo_of;

  assign ctr_req  = valid_q & ctr_todo_q & dep_clear & ~held & ~redo_q & {N{!cfg_i.fail}};
  assign tag_req  = valid_q & tag_todo_q & dep_clear & ~held & ~redo_q & {N{!cfg_i.fail}};
  assign mask_req = valid_q & mask_todo_q & {N{!cfg_i.fail}};
  // A dropped line has its hash stored in the check a cycle after its last beat. The open that
  // clears it leaves the pick register no earlier than the cycle after that.
  assign open_req = valid_q & redo_q & ~held & ~data_stale_q & {N{!cfg_i.fail}};

  for (genvar s = 0; s < N; s++) begin : g_pad_req
    assign pad_req[s] = valid_q[s] && (pad_todo_q[s] != '0) && !cfg_i.fail;
    assign line_of[s] = req_q[s].addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    assign ctr_of[s] = ctr_q[s];
    assign pad_todo_of[s] = pad_todo_q[s];
  end

  assign tag_keep = (|(tag_rsp_hit & ~tag_drop)) && !cache_rd_rsp_i.err;

  bm_trk_read_service #(
      .NUM_READ_TRACKERS(N)
  ) u_service (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .rd_alloc_valid_i    (rd_alloc_valid_i),
      .rd_alloc_slot_i     (rd_alloc_slot_i),
      .rd_alloc_kind_i     (rd_alloc_req_i.kind),
      .line_i              (line_of),
      .ctr_i               (ctr_of),
      .pad_todo_i          (pad_todo_of),
      .ctr_want_i          (ctr_req),
      .tag_want_i          (tag_req),
      .mask_want_i         (mask_req),
      .pad_want_i          (pad_req),
      .open_want_i         (open_req),
      .tag_keep_i          (tag_keep),
      .ctr_take_o          (ctr_take_hit),
      .tag_take_o          (tag_take_hit),
      .mask_take_o         (mask_take_hit),
      .mask_sent_o         (mask_sent_hit),
      .pad_take_o          (pad_take_hit),
      .tag_sent_o          (tag_fwd_hit),
      .open_sent_o         (open_sent_hit),
      .rd_ctr_valid_o      (rd_ctr_valid_o),
      .rd_ctr_req_o        (rd_ctr_req_o),
      .rd_ctr_ready_i      (rd_ctr_ready_i),
      .rd_pad_valid_o      (rd_pad_valid_o),
      .rd_pad_req_o        (rd_pad_req_o),
      .rd_pad_ready_i      (rd_pad_ready_i),
      .rd_mac_open_valid_o (rd_mac_open_valid_o),
      .rd_mac_open_slot_o  (rd_mac_open_slot_o),
      .rd_mac_mask_valid_o (rd_mac_mask_valid_o),
      .rd_mac_mask_o       (rd_mac_mask_o),
      .rd_mac_mask_ready_i (rd_mac_mask_ready_i),
      .rd_mac_tag_valid_o  (rd_mac_tag_valid_o),
      .rd_mac_tag_slot_o   (rd_mac_tag_slot_o),
      .rd_mac_tag_o        (rd_mac_tag_o),
      .rd_cache_req_valid_o(rd_cache_req_valid_o),
      .rd_cache_req_o      (rd_cache_req_o),
      .rd_cache_req_ready_i(rd_cache_req_ready_i),
      .cache_rd_rsp_i      (cache_rd_rsp_i)
  );

  // Responses

  for (genvar s = 0; s < N; s++) begin : g_rsp
    assign ctr_rsp_hit[s] = ctr_rd_valid_i && (ctr_rd_rsp_i.slot == CHK_SLOT_W'(s)) && ctr_wait_q[s];
    assign tag_rsp_hit[s] = cache_rd_rsp_valid_i && (cache_rd_rsp_i.tag == META_TAG_W'(s))
        && tag_wait_q[s];
    assign result_hit[s] = mac_rd_result_valid_i && (mac_rd_result_slot_i == CHK_SLOT_W'(s));
    assign pad_rsp_hit[s] = pad_rd_valid_i && (pad_rd_rsp_i.dest.slot == CHK_SLOT_W'(s));
  end

  // Page re-encryption. A read on the blocked page that has no counter yet is held: it starts no
  // lookup, tag read or data read, and what it already asked for is dropped on arrival.

  logic [N-1:0] page_user;

  for (genvar s = 0; s < N; s++) begin : g_block
    assign page_blocked[s] = seq_trk_block_valid_i
        && (req_q[s].addr[AXI_ADDR_W-1:PAGE_OFFSET_W] == seq_trk_block_page_i);
    assign held[s] = page_blocked[s] && valid_q[s] && is_protected[s] && !ctr_done_q[s];
    assign page_user[s] = page_blocked[s] && valid_q[s] && is_protected[s] && ctr_done_q[s]
        && !released_q[s];
    assign ctr_drop[s] = ctr_stale_q[s] || held[s];
    assign tag_drop[s] = tag_stale_q[s] || held[s];
    assign data_drop[s] = data_stale_q[s] || held[s];
  end

  assign rd_page_busy_o = |page_user;

  // Lines decrypted for upstream. A held read never has its mask out, so no check of it
  // completes until it starts over.

  // The slot only selects among register terms here, because the result slot arrives late and
  // the count leaves the unit in the same cycle.
  logic [2**READ_SLOT_W-1:0] countable;

  always_comb begin
    countable = '0;
    for (int s = 0; s < N; s++) begin
      countable[s] = mask_issued_q[s] && valid_q[s] && !dn_err_q[s];
    end
  end

  assign rd_decrypted_o = mac_rd_result_valid_i && mac_rd_result_match_i
      && (mac_rd_result_slot_i < CHK_SLOT_W'(N))
      && countable[mac_rd_result_slot_i[READ_SLOT_W-1:0]];

  // Events

  for (genvar s = 0; s < N; s++) begin : g_events
    assign alloc_hit[s] = rd_alloc_valid_i && (rd_alloc_slot_i == READ_SLOT_W'(s));
    assign data_hit[s] = mem_data_r_valid_i && !mem_data_r_i.pass
        && (mem_data_r_i.slot == CHK_SLOT_W'(s));
    assign start_hit[s] = start_valid && (start_slot == READ_SLOT_W'(s));
    assign cancel_hit[s] = cancel_valid && (cancel_slot == READ_SLOT_W'(s));
    assign done_hit[s] = done_valid && (done_slot == READ_SLOT_W'(s));
  end

  // Per-slot conditions

  for (genvar s = 0; s < N; s++) begin : g_view
    assign is_protected[s] = req_q[s].kind == TRK_PROTECTED;
    assign is_refused[s] = req_q[s].kind == TRK_REFUSED;
    assign ar_offered[s] = ar_offered_q[s] || (trk_mem_ar_valid_i && mem_trk_ar_shown_i
        && (trk_mem_ar_slot_i == CHK_SLOT_W'(s)));
    assign dep_clear[s] = dep_q[s] == '0;
    assign pads_quiet[s] = (pad_todo_q[s] == '0) && (pad_wait_q[s] == '0);

    // Once the MAC engine has data, mask and stored tag of a slot, a result is on its way. We
    // count mask and tag from the moment they leave the tracker, which is earlier than the
    // engine sees them.
    assign result_owed[s] = mask_issued_q[s] && tag_done_q[s] && !tag_err_q[s] && data_done_q[s]
        && !result_done_q[s];

    assign release_now[s] = valid_q[s] && is_protected[s] && !released_q[s]
        && (cfg_i.fail || (data_done_q[s] && ctr_done_q[s]
        && (ctr_err_q[s] || zero_q[s] || tag_done_q[s])));

    always_comb begin
      resp_ready[s] = 1'b0;
      if (valid_q[s]) begin
        if (is_refused[s]) begin
          resp_ready[s] = 1'b1;
        end else if (is_protected[s]) begin
          if (cfg_i.fail) begin
            resp_ready[s] = data_done_q[s] || !ar_offered[s];
          end else begin
            resp_ready[s] = data_done_q[s] && ctr_done_q[s] && tag_done_q[s] && pads_quiet[s]
                && !mask_todo_q[s] && !result_owed[s];
          end
        end
      end
    end

    assign stream_ready[s] = resp_ready[s] && !wait_pred_q[s] && !started_q[s];

    // Ready for the speculative buffer read in the cycle its last beat arrives, or, once the
    // data is in, in the cycle its tag result arrives
    assign spec_ready[s] = valid_q[s] && is_protected[s] && !cfg_i.fail && !wait_pred_q[s]
        && !started_q[s] && ctr_done_q[s] && !ctr_err_q[s] && !zero_q[s] && tag_ok_q[s]
        && mask_sent_q[s] && pads_quiet[s] && !dn_err_q[s];
    assign armed[s] = spec_ready[s] && !data_done_q[s];
    assign late[s] = spec_ready[s] && data_done_q[s] && !result_done_q[s];

    always_comb begin
      zero_data[s] = 1'b1;
      resp_code[s] = AXI_RESP_SLVERR;
      if (is_protected[s] && !cfg_i.fail) begin
        if (dn_err_q[s]) begin
          resp_code[s] = dn_resp_q[s];
        end else if (ctr_err_q[s]) begin
          resp_code[s] = AXI_RESP_SLVERR;
        end else if (zero_q[s]) begin
          resp_code[s] = AXI_RESP_OKAY;
        end else if (tag_err_q[s]) begin
          resp_code[s] = AXI_RESP_SLVERR;
        end else if (match_q[s]) begin
          resp_code[s] = AXI_RESP_OKAY;
          zero_data[s] = 1'b0;
        end
      end
    end

    // Free once the read is done upstream and nothing the slot asked for is still on its way
    assign free_now[s] = valid_q[s] && (up_done_q[s] || done_hit[s])
        && (!ar_offered[s] || data_done_q[s] || (req_q[s].kind == TRK_PASS))
        && (cfg_i.fail || !ctr_wait_q[s] && !tag_wait_q[s] && (pad_wait_q[s] == '0)
        && !result_owed[s]);
  end

  // Tracker registers

  // A data read counts as sent once m_axi AR shows it. In the fail state one that was issued but
  // never shown is withdrawn and answered without waiting for data.
  for (genvar s = 0; s < N; s++) begin : g_offered
    logic offered_next;

    assign offered_next = !alloc_hit[s] && ar_sent_q[s] && ar_offered[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ar_offered_q[s] <= 1'b0;
      end else if (offered_next != ar_offered_q[s]) begin
        ar_offered_q[s] <= offered_next;
      end
    end
  end

  for (genvar s = 0; s < N; s++) begin : g_slot
    // Writes the read waits for, read only while the slot is valid
    always_ff @(posedge clk_i) begin
      if (alloc_hit[s]) begin
        dep_q[s] <= rd_alloc_dep_i[DEP_WRITE_BASE+:NUM_WRITE_TRACKERS] & ~wr_done_i;
      end else if (valid_q[s] && |(dep_q[s] & wr_done_i)) begin
        dep_q[s] <= dep_q[s] & ~wr_done_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[s] <= 1'b0;
        wait_pred_q[s] <= 1'b0;
        ar_todo_q[s] <= 1'b0;
        ar_sent_q[s] <= 1'b0;
        data_done_q[s] <= 1'b0;
        dn_err_q[s] <= 1'b0;
        ctr_todo_q[s] <= 1'b0;
        ctr_wait_q[s] <= 1'b0;
        ctr_done_q[s] <= 1'b0;
        zero_q[s] <= 1'b0;
        ctr_err_q[s] <= 1'b0;
        tag_todo_q[s] <= 1'b0;
        tag_wait_q[s] <= 1'b0;
        tag_done_q[s] <= 1'b0;
        tag_ok_q[s] <= 1'b0;
        tag_err_q[s] <= 1'b0;
        pad_todo_q[s] <= '0;
        pad_wait_q[s] <= '0;
        mask_todo_q[s] <= 1'b0;
        mask_issued_q[s] <= 1'b0;
        mask_sent_q[s] <= 1'b0;
        result_done_q[s] <= 1'b0;
        match_q[s] <= 1'b0;
        released_q[s] <= 1'b0;
        started_q[s] <= 1'b0;
        up_done_q[s] <= 1'b0;
        ctr_stale_q[s] <= 1'b0;
        tag_stale_q[s] <= 1'b0;
        data_stale_q[s] <= 1'b0;
        redo_q[s] <= 1'b0;
      end else if (alloc_hit[s]) begin
        valid_q[s] <= 1'b1;
        wait_pred_q[s] <= rd_alloc_pred_valid_i;
        ar_todo_q[s] <= (rd_alloc_req_i.kind != TRK_REFUSED) && !fast_taken;
        ar_sent_q[s] <= fast_taken;
        data_done_q[s] <= 1'b0;
        dn_err_q[s] <= 1'b0;
        ctr_todo_q[s] <= rd_alloc_req_i.kind == TRK_PROTECTED;
        ctr_wait_q[s] <= 1'b0;
        ctr_done_q[s] <= 1'b0;
        zero_q[s] <= 1'b0;
        ctr_err_q[s] <= 1'b0;
        tag_todo_q[s] <= rd_alloc_req_i.kind == TRK_PROTECTED;
        tag_wait_q[s] <= 1'b0;
        tag_done_q[s] <= 1'b0;
        tag_ok_q[s] <= 1'b0;
        tag_err_q[s] <= 1'b0;
        pad_todo_q[s] <= '0;
        pad_wait_q[s] <= '0;
        mask_todo_q[s] <= 1'b0;
        mask_issued_q[s] <= 1'b0;
        mask_sent_q[s] <= 1'b0;
        result_done_q[s] <= 1'b0;
        match_q[s] <= 1'b0;
        released_q[s] <= 1'b0;
        started_q[s] <= 1'b0;
        up_done_q[s] <= 1'b0;
        ctr_stale_q[s] <= 1'b0;
        tag_stale_q[s] <= 1'b0;
        data_stale_q[s] <= 1'b0;
        redo_q[s] <= 1'b0;
      end else if (valid_q[s]) begin
        if (free_now[s]) valid_q[s] <= 1'b0;

        if (wait_pred_q[s] && done_valid && (done_slot == pred_slot_q[s])) begin
          wait_pred_q[s] <= 1'b0;
        end

        if (ar_hit[s]) begin
          ar_todo_q[s] <= 1'b0;
          ar_sent_q[s] <= 1'b1;
        end

        if (data_hit[s] && !data_drop[s]) begin
          if (mem_data_r_i.last) data_done_q[s] <= 1'b1;
          if (mem_data_r_i.resp[1] && !dn_err_q[s]) dn_err_q[s] <= 1'b1;
        end

        if (ctr_take_hit[s]) begin
          ctr_todo_q[s] <= 1'b0;
          ctr_wait_q[s] <= 1'b1;
        end

        if (ctr_rsp_hit[s] && !ctr_drop[s]) begin
          ctr_wait_q[s] <= 1'b0;
          ctr_done_q[s] <= 1'b1;
          if (ctr_rd_rsp_i.err) begin
            ctr_err_q[s] <= 1'b1;
          end else if (ctr_rd_rsp_i.ctr == '0) begin
            zero_q[s] <= 1'b1;
          end else begin
            pad_todo_q[s]  <= req_q[s].beats;
            mask_todo_q[s] <= 1'b1;
          end
        end else if (pad_take_hit[s]) begin
          pad_todo_q[s] <= pad_todo_q[s] & ~(beat_mask_t'(1) << lowest_beat(pad_todo_q[s]));
        end

        if (pad_take_hit[s] || pad_rsp_hit[s]) begin
          pad_wait_q[s] <= (pad_wait_q[s] |
                            (pad_take_hit[s] ? beat_mask_t'(1) << lowest_beat(pad_todo_q[s]) : '0))
              & ~(pad_rsp_hit[s] ? beat_mask_t'(1) << pad_rd_rsp_i.dest.beat : '0);
        end

        if (tag_take_hit[s]) begin
          tag_todo_q[s] <= 1'b0;
          tag_wait_q[s] <= 1'b1;
        end

        if (tag_rsp_hit[s] && !tag_drop[s]) begin
          tag_wait_q[s] <= 1'b0;
          tag_done_q[s] <= 1'b1;
          if (cache_rd_rsp_i.err) tag_err_q[s] <= 1'b1;
        end

        if (tag_fwd_hit[s]) tag_ok_q[s] <= 1'b1;

        if (mask_take_hit[s]) begin
          mask_todo_q[s]   <= 1'b0;
          mask_issued_q[s] <= 1'b1;
        end
        if (mask_sent_hit[s]) mask_sent_q[s] <= 1'b1;

        if (result_hit[s] && mask_issued_q[s]) begin
          result_done_q[s] <= 1'b1;
          match_q[s] <= mac_rd_result_match_i;
        end

        if (release_now[s]) released_q[s] <= 1'b1;

        if (start_hit[s]) started_q[s] <= 1'b1;
        else if (cancel_hit[s]) started_q[s] <= 1'b0;

        if (done_hit[s]) up_done_q[s] <= 1'b1;

        // Held on a blocked page. Answers to lookups and reads issued before the hold are dropped
        // when they arrive, and a check that has seen data or a stored tag is opened again
        // before the read starts over.
        if (ctr_rsp_hit[s] && ctr_drop[s]) begin
          ctr_wait_q[s]  <= 1'b0;
          ctr_todo_q[s]  <= 1'b1;
          ctr_stale_q[s] <= 1'b0;
        end else if (held[s] && ctr_wait_q[s]) begin
          ctr_stale_q[s] <= 1'b1;
        end

        if (tag_rsp_hit[s] && tag_drop[s]) begin
          tag_wait_q[s]  <= 1'b0;
          tag_todo_q[s]  <= 1'b1;
          tag_stale_q[s] <= 1'b0;
        end else if (held[s] && tag_wait_q[s]) begin
          tag_stale_q[s] <= 1'b1;
        end

        if (held[s] && tag_done_q[s]) begin
          tag_done_q[s] <= 1'b0;
          tag_ok_q[s]   <= 1'b0;
          tag_err_q[s]  <= 1'b0;
          tag_todo_q[s] <= 1'b1;
        end

        if (data_hit[s] && data_drop[s] && mem_data_r_i.last) begin
          ar_sent_q[s]    <= 1'b0;
          ar_todo_q[s]    <= 1'b1;
          data_stale_q[s] <= 1'b0;
        end else if (held[s] && ar_sent_q[s] && !data_done_q[s]) begin
          data_stale_q[s] <= 1'b1;
        end

        if (held[s] && data_done_q[s]) begin
          data_done_q[s] <= 1'b0;
          dn_err_q[s]    <= 1'b0;
          ar_sent_q[s]   <= 1'b0;
          ar_todo_q[s]   <= 1'b1;
        end

        if (open_sent_hit[s]) redo_q[s] <= 1'b0;
        if (held[s] && (ar_sent_q[s] || tag_done_q[s])) redo_q[s] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_hit[s]) begin
        req_q[s] <= rd_alloc_req_i;
        pred_slot_q[s] <= rd_alloc_pred_slot_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (data_hit[s] && !data_drop[s] && mem_data_r_i.resp[1] && !dn_err_q[s]) begin
        dn_resp_q[s] <= mem_data_r_i.resp;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ctr_rsp_hit[s] && !ctr_drop[s] && !ctr_rd_rsp_i.err) begin
        ctr_q[s] <= ctr_rd_rsp_i.ctr;
      end
    end
  end

  // Tracker state for the intake

  for (genvar s = 0; s < MAX_READ_TRACKERS; s++) begin : g_state
    if (s < N) begin : g_built
      assign rd_free_o[s] = !valid_q[s];
      assign rd_active_line_o[s] = req_q[s].addr[AXI_ADDR_W-1:LINE_OFFSET_W];
      assign rd_pending_o[s] = valid_q[s] && is_protected[s] && !released_q[s];
      assign rd_release_o[s] = release_now[s];
      assign rd_discard_o[s] = data_drop[s];
    end else begin : g_absent
      assign rd_free_o[s] = 1'b0;
      assign rd_active_line_o[s] = '0;
      assign rd_pending_o[s] = 1'b0;
      assign rd_release_o[s] = 1'b0;
      assign rd_discard_o[s] = 1'b0;
    end
  end

  // R channel

  logic [S_ID_W-1:0] id_of[N];
  logic [LINE_OFFSET_W-1:0] offset_of[N];
  logic [AXI_LEN_W-1:0] len_of[N];
  logic [AXI_SIZE_W-1:0] size_of[N];
  axi_burst_e burst_of[N];

  for (genvar s = 0; s < N; s++) begin : g_rview
    assign id_of[s] = req_q[s].id;
    assign offset_of[s] = req_q[s].addr[LINE_OFFSET_W-1:0];
    assign len_of[s] = req_q[s].len;
    assign size_of[s] = req_q[s].size;
    assign burst_of[s] = req_q[s].burst;
  end

  bm_trk_rresp #(
      .NUM_READ_TRACKERS(N)
  ) u_rresp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wipe_valid_i      (wipe_valid_i),
      .wipe_row_i        (wipe_row_i),
      .ready_i           (stream_ready),
      .armed_i           (armed),
      .late_i            (late),
      .zero_i            (zero_data),
      .resp_i            (resp_code),
      .result_done_i     (result_done_q),
      .match_i           (match_q),
      .id_i              (id_of),
      .offset_i          (offset_of),
      .len_i             (len_of),
      .size_i            (size_of),
      .burst_i           (burst_of),
      .mem_data_r_valid_i(mem_data_r_valid_i),
      .mem_data_r_i      (mem_data_r_i),
      .pass_rready_o     (trk_mem_pass_rready_o),
      .pad_valid_i       (pad_rd_valid_i),
      .pad_rsp_i         (pad_rd_rsp_i),
      .mac_result_valid_i(mac_rd_result_valid_i),
      .mac_result_slot_i (mac_rd_result_slot_i),
      .mac_result_match_i(mac_rd_result_match_i),
      .start_valid_o     (start_valid),
      .start_slot_o      (start_slot),
      .cancel_valid_o    (cancel_valid),
      .cancel_slot_o     (cancel_slot),
      .done_valid_o      (done_valid),
      .done_slot_o       (done_slot),
      .idle_o            (rresp_idle),
      .s_axi_rvalid_o    (s_axi_rvalid_o),
      .s_axi_rready_i    (s_axi_rready_i),
      .s_axi_rid_o       (s_axi_rid_o),
      .s_axi_rdata_o     (s_axi_rdata_o),
      .s_axi_rresp_o     (s_axi_rresp_o),
      .s_axi_rlast_o     (s_axi_rlast_o)
  );

  assign rd_done_valid_o = done_valid;
  assign rd_done_slot_o  = done_slot;
  always_comb begin
    rd_done_id_o = '0;
    for (int s = 0; s < N; s++) begin
      if (done_slot == READ_SLOT_W'(s)) rd_done_id_o = req_q[s].id;
    end
  end

  assign rd_idle_o = (valid_q == '0) && rresp_idle && !rd_alloc_valid_i;

  logic unused_read;
  assign unused_read = ^{rd_alloc_dep_i[DEP_WRITE_BASE-1:0], ctr_rd_rsp_i.old_minor,
                         ctr_rd_rsp_i.overflow, pad_rd_rsp_i.dest.old_ctr, pad_rd_rsp_i.pad};

endmodule
