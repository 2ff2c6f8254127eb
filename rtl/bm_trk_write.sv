// The sixteen write trackers. A protected write waits for the older requests to its line, then
// either increments its counter at once (a full line) or first looks up the old counter, reads and
// checks the old line under its own check slot and increments after that (a partial line). New
// pads, ciphertext and tag follow, the tag goes into the MAC line, and only then does the line go
// downstream. Pass-through writes go downstream at once, refused ones only drain their W beats,
// and B leaves in request order per ID.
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
    input  dn_b_t                                  mem_trk_b_i
);

  localparam int unsigned SLOTS = NUM_WRITE_TRACKERS;
  localparam int unsigned SLOT_W = WRITE_SLOT_W;
  localparam logic [AXI_LEN_W-1:0] LINE_LEN = AXI_LEN_W'(BEATS_PER_LINE - 1);
  localparam logic [AXI_SIZE_W-1:0] LINE_SIZE = AXI_SIZE_W'($clog2(AXI_STRB_W));
  localparam logic [3:0] DATA_CACHE = 4'b0010;
  localparam beat_mask_t ALL_BEATS = '1;

  typedef enum logic [3:0] {
    SLOT_FREE    = 4'd0,
    SLOT_REFUSED = 4'd1,
    SLOT_PASS    = 4'd2,
    SLOT_WAIT    = 4'd3,
    SLOT_LOOKUP  = 4'd4,
    SLOT_OPEN    = 4'd5,
    SLOT_OLD     = 4'd6,
    SLOT_ZERO    = 4'd7,
    SLOT_INCR    = 4'd8,
    SLOT_PADS    = 4'd9,
    SLOT_CIPHER  = 4'd10,
    SLOT_GEN     = 4'd11,
    SLOT_TAG     = 4'd12,
    SLOT_AW      = 4'd13,
    SLOT_DOWN    = 4'd14,
    SLOT_RESP    = 4'd15
  } slot_state_e;

  // Progress of the request of the current state and of the old-line check
  typedef struct packed {
    logic sent;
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

  typedef struct packed {
    logic write;
    line_addr_t line;
  } tag_access_t;

  typedef struct packed {
    line_addr_t line;
    line_ctr_t ctr;
    logic zero;
  } job_t;

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    axi_resp_e resp;
  } b_rsp_t;

  function automatic logic in_write_range(chk_slot_t slot);
    return (slot >= CHK_SLOT_W'(CHK_SLOT_WRITE_BASE)) && (slot < CHK_SLOT_W'(CHK_SLOT_REENC_BASE));
  endfunction

  function automatic chk_slot_t check_slot(int unsigned slot);
    return CHK_SLOT_W'(CHK_SLOT_WRITE_BASE + slot);
  endfunction

  function automatic logic [BEAT_W-1:0] lowest_beat(beat_mask_t mask);
    logic [BEAT_W-1:0] beat;
    beat = '0;
    for (int b = BEATS_PER_LINE - 1; b >= 0; b--) begin
      if (mask[b]) beat = BEAT_W'(b);
    end
    return beat;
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
  trk_dep_t release_events;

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
  ctr_req_t [SLOTS-1:0] ctr_payload;
  pad_req_t [SLOTS-1:0] pad_payload;
  chk_slot_t [SLOTS-1:0] open_payload;
  mac_chk_req_t [SLOTS-1:0] mask_payload;
  tag_access_t [SLOTS-1:0] cache_payload;
  dn_ar_t [SLOTS-1:0] ar_payload;
  job_t [SLOTS-1:0] job_payload;
  dn_aw_t [SLOTS-1:0] aw_payload;
  b_rsp_t [SLOTS-1:0] b_payload;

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

        SLOT_LOOKUP: begin
          if (ctr_take[s]) flags_d.sent = 1'b1;
          if (ctr_hit[s]) begin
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
          end
        end

        // Everything else of the check follows the open into the MAC engine
        SLOT_OPEN: begin
          if (open_take[s]) flags_d.sent = 1'b1;
          if (open_done_hit[s]) begin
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
          if (fail && (flags_q[s].r_done || (!flags_q[s].ar_sent && !ar_take[s]))) begin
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

        // The line was never written, so the merge keeps zeros
        SLOT_ZERO: begin
          if (fail) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end else if (w_done[s]) begin
            flags_d.sent = 1'b0;
            state_d = SLOT_INCR;
          end
        end

        // An overflowing minor changes nothing and the write fails
        SLOT_INCR: begin
          if (ctr_take[s]) flags_d.sent = 1'b1;
          if (ctr_hit[s]) begin
            if (ctr_wr_rsp_i.err || ctr_wr_rsp_i.overflow) begin
              resp_d  = AXI_RESP_SLVERR;
              state_d = SLOT_RESP;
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

        SLOT_RESP: begin
          if (b_take[s]) state_d = SLOT_FREE;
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
      end else if (slot_event || state_d != state_q[s] || flags_d != flags_q[s]) begin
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
    assign ctr_want[s] = (state_q[s] == SLOT_LOOKUP || state_q[s] == SLOT_INCR) && !flags_q[s].sent;
    assign ctr_payload[s] = '{
            op: (state_q[s] == SLOT_INCR) ? CTR_OP_INCREMENT : CTR_OP_LOOKUP,
            slot: check_slot(s),
            line_addr: slot_line
        };

    assign pad_want[s] = (flags_q[s].pad_need != '0)
        && (state_q[s] == SLOT_OLD || state_q[s] == SLOT_PADS);
    assign pad_payload[s] = '{
            line_addr: slot_line,
            major: ctr_q[s].major,
            minor: ctr_q[s].minor,
            block: lowest_beat(flags_q[s].pad_need),
            dest: '{
                slot: check_slot(s),
                beat: lowest_beat(flags_q[s].pad_need),
                old_ctr: (state_q[s] == SLOT_OLD)
            }
        };

    assign open_want[s] = (state_q[s] == SLOT_OPEN) && !flags_q[s].sent;
    assign open_payload[s] = check_slot(s);

    assign mask_want[s] = (state_q[s] == SLOT_OLD) && !flags_q[s].mask_sent;
    assign mask_payload[s] = '{
            slot: check_slot(s),
            line_addr: slot_line,
            major: ctr_q[s].major,
            minor: ctr_q[s].minor
        };

    assign cache_want[s] = ((state_q[s] == SLOT_OLD) && !flags_q[s].tag_sent)
        || ((state_q[s] == SLOT_TAG) && !flags_q[s].sent);
    assign cache_payload[s] = '{write: (state_q[s] == SLOT_TAG), line: slot_line};

    assign ar_want[s] = (state_q[s] == SLOT_OLD) && !flags_q[s].ar_sent;
    assign ar_payload[s] = '{
            slot: check_slot(s),
            pass: 1'b0,
            id: req_q[s].id,
            addr: {slot_line, LINE_OFFSET_W'(0)},
            len: LINE_LEN,
            size: LINE_SIZE,
            burst: AXI_BURST_INCR,
            lock: 1'b0,
            cache: DATA_CACHE,
            prot: '0,
            qos: '0
        };

    assign job_want[s] = (state_q[s] == SLOT_CIPHER) && !flags_q[s].sent;
    assign job_payload[s] = '{line: slot_line, ctr: ctr_q[s], zero: zero_q[s]};

    always_comb begin
      if (req_q[s].kind == TRK_PASS) begin
        aw_payload[s] = '{
            slot: SLOT_W'(s),
            pass: 1'b1,
            id: req_q[s].id,
            addr: req_q[s].addr,
            len: req_q[s].len,
            size: req_q[s].size,
            burst: req_q[s].burst,
            lock: req_q[s].lock,
            cache: req_q[s].cache,
            prot: req_q[s].prot,
            qos: req_q[s].qos
        };
      end else begin
        aw_payload[s] = '{
            slot: SLOT_W'(s),
            pass: 1'b0,
            id: req_q[s].id,
            addr: {slot_line, LINE_OFFSET_W'(0)},
            len: LINE_LEN,
            size: LINE_SIZE,
            burst: AXI_BURST_INCR,
            lock: 1'b0,
            cache: DATA_CACHE,
            prot: '0,
            qos: '0
        };
      end
    end

    // B waits for the last W beat as well, since AXI allows no B before it
    assign b_want[s] = (state_q[s] == SLOT_RESP) && !pred_valid_q[s] && w_done[s];
    assign b_payload[s] = '{id: req_q[s].id, resp: resp_q[s]};

    assign wr_free_o[s] = (state_q[s] == SLOT_FREE);
    assign wr_active_line_o[s] = slot_line;
    assign wr_pending_o[s] = protected_kind && (state_q[s] != SLOT_FREE)
        && (state_q[s] != SLOT_RESP);
  end

  assign wr_done_o = done_q;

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

  // Counter requests
  logic [SLOT_W-1:0] unused_ctr_slot;

  bm_trk_wpick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(ctr_req_t))
  ) u_ctr_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ctr_want),
      .payload_i    (ctr_payload),
      .take_o       (ctr_take),
      .out_valid_o  (wr_ctr_valid_o),
      .out_slot_o   (unused_ctr_slot),
      .out_payload_o(wr_ctr_req_o),
      .out_ready_i  (ctr_wr_ready_i)
  );

  // Pad requests
  logic [SLOT_W-1:0] unused_pad_slot;

  bm_trk_wpick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(pad_req_t))
  ) u_pad_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (pad_want),
      .payload_i    (pad_payload),
      .take_o       (pad_take),
      .out_valid_o  (wr_pad_valid_o),
      .out_slot_o   (unused_pad_slot),
      .out_payload_o(wr_pad_req_o),
      .out_ready_i  (pad_wr_ready_i)
  );

  // Check opens and masks
  logic [SLOT_W-1:0] unused_open_slot;
  logic [SLOT_W-1:0] unused_mask_slot;

  bm_trk_wpick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(chk_slot_t))
  ) u_open_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (open_want),
      .payload_i    (open_payload),
      .take_o       (open_take),
      .out_valid_o  (wr_mac_open_valid_o),
      .out_slot_o   (unused_open_slot),
      .out_payload_o(wr_mac_open_slot_o),
      .out_ready_i  (mac_wr_open_ready_i)
  );

  bm_trk_wpick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(mac_chk_req_t))
  ) u_mask_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (mask_want),
      .payload_i    (mask_payload),
      .take_o       (mask_take),
      .out_valid_o  (wr_mac_mask_valid_o),
      .out_slot_o   (unused_mask_slot),
      .out_payload_o(wr_mac_mask_o),
      .out_ready_i  (mac_wr_mask_ready_i)
  );

  // Old-line reads
  logic [SLOT_W-1:0] unused_ar_slot;

  bm_trk_wpick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(dn_ar_t))
  ) u_ar_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_want),
      .payload_i    (ar_payload),
      .take_o       (ar_take),
      .out_valid_o  (wr_mem_ar_valid_o),
      .out_slot_o   (unused_ar_slot),
      .out_payload_o(wr_mem_ar_o),
      .out_ready_i  (mem_wr_ar_ready_i)
  );

  // Downstream AWs
  logic [SLOT_W-1:0] unused_aw_slot;

  bm_trk_wpick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(dn_aw_t))
  ) u_aw_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (aw_want),
      .payload_i    (aw_payload),
      .take_o       (aw_take),
      .out_valid_o  (trk_mem_aw_valid_o),
      .out_slot_o   (unused_aw_slot),
      .out_payload_o(trk_mem_aw_o),
      .out_ready_i  (mem_trk_aw_ready_i)
  );

  // Upstream B
  logic [SLOT_W-1:0] unused_b_slot;
  b_rsp_t b_out;

  bm_trk_wpick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(b_rsp_t))
  ) u_b_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (b_want),
      .payload_i    (b_payload),
      .take_o       (b_take),
      .out_valid_o  (s_axi_bvalid_o),
      .out_slot_o   (unused_b_slot),
      .out_payload_o(b_out),
      .out_ready_i  (s_axi_bready_i)
  );

  assign s_axi_bid_o   = b_out.id;
  assign s_axi_bresp_o = b_out.resp;

  // MAC-line accesses. The picked access is registered once more while its MAC-line address
  // is formed, which keeps the add off the arbitration path.
  logic tag_pick_valid;
  logic [SLOT_W-1:0] tag_pick_slot;
  tag_access_t tag_pick;
  logic tag_pick_ready;
  logic tag_out_load;
  logic tag_out_valid_q;
  meta_req_t tag_out_q;
  tag_t stored_tag;
  line_addr_t region_mask;

  bm_trk_wpick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(tag_access_t))
  ) u_cache_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (cache_want),
      .payload_i    (cache_payload),
      .take_o       (cache_take),
      .out_valid_o  (tag_pick_valid),
      .out_slot_o   (tag_pick_slot),
      .out_payload_o(tag_pick),
      .out_ready_i  (tag_pick_ready)
  );

  assign tag_pick_ready = !tag_out_valid_q || cache_wr_req_ready_i;
  assign tag_out_load = tag_pick_valid && tag_pick_ready;

  // The region base is aligned to the region size, so the region offset of a line is its low
  // bits and needs no subtraction.
  assign region_mask = ~({LINE_ADDR_W{1'b1}} << (cfg_i.region_log2 - REGION_LOG2_W'(LINE_OFFSET_W)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_out_valid_q <= 1'b0;
    end else if (tag_out_load || (tag_out_valid_q && cache_wr_req_ready_i)) begin
      tag_out_valid_q <= tag_pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_out_load) begin
      tag_out_q.op <= tag_pick.write ? META_OP_WRITE : META_OP_READ;
      tag_out_q.cls <= META_CLASS_MAC;
      tag_out_q.line_addr <= cfg_i.mac_base_line + ((tag_pick.line & region_mask) >> 3);
      tag_out_q.word <= tag_pick.line[2:1];
      tag_out_q.wmask <= tag_pick.line[0] ? 2'b10 : 2'b01;
      tag_out_q.wdata <= '0;
      tag_out_q.tag <= check_slot(0) + META_TAG_W'(tag_pick_slot);
    end
  end

  // New tags wait here between generation and the MAC-line write
  bm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(TAG_W)
  ) u_tags (
      .clk_i         (clk_i),
      .read_enable_i (tag_out_load && tag_pick.write),
      .read_addr_i   (tag_pick_slot),
      .rdata_o       (stored_tag),
      .write_enable_i(mac_wr_gen_valid_i && in_write_range(mac_wr_gen_rsp_i.dest)),
      .write_addr_i  (mac_wr_gen_rsp_i.dest[SLOT_W-1:0]),
      .wdata_i       (mac_wr_gen_rsp_i.tag)
  );

  assign wr_cache_req_valid_o = tag_out_valid_q;

  always_comb begin
    wr_cache_req_o = tag_out_q;
    wr_cache_req_o.wdata = {stored_tag, stored_tag};
  end

  // Stored tags of old lines go to the check
  logic tag_read_hit;
  logic tag_valid_q;
  chk_slot_t tag_slot_q;
  tag_t tag_q;
  logic tag_half;

  assign tag_read_hit = (|cache_hit) && !cache_wr_rsp_i.err
      && (state_q[cache_wr_rsp_i.tag[SLOT_W-1:0]] == SLOT_OLD);
  assign tag_half = req_q[cache_wr_rsp_i.tag[SLOT_W-1:0]].addr[LINE_OFFSET_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
    end else if (tag_read_hit || tag_valid_q) begin
      tag_valid_q <= tag_read_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_read_hit) begin
      tag_slot_q <= cache_wr_rsp_i.tag;
      tag_q <= tag_half ? cache_wr_rsp_i.rdata[2*TAG_W-1:TAG_W] : cache_wr_rsp_i.rdata[TAG_W-1:0];
    end
  end

  assign wr_mac_tag_valid_o = tag_valid_q;
  assign wr_mac_tag_slot_o = tag_slot_q;
  assign wr_mac_tag_o = tag_q;

  // Cipher jobs and the data path
  logic job_valid;
  logic [SLOT_W-1:0] job_slot;
  job_t job;
  logic job_ready;

  bm_trk_wpick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(job_t))
  ) u_job_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (job_want),
      .payload_i    (job_payload),
      .take_o       (job_take),
      .out_valid_o  (job_valid),
      .out_slot_o   (job_slot),
      .out_payload_o(job),
      .out_ready_i  (job_ready)
  );

  bm_trk_wdata u_wdata (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_fail_i        (cfg_i.fail),
      .wr_alloc_valid_i  (wr_alloc_valid_i),
      .wr_alloc_slot_i   (wr_alloc_slot_i),
      .wr_alloc_req_i    (wr_alloc_req_i),
      .s_axi_wvalid_i    (s_axi_wvalid_i),
      .s_axi_wready_o    (s_axi_wready_o),
      .s_axi_wdata_i     (s_axi_wdata_i),
      .s_axi_wstrb_i     (s_axi_wstrb_i),
      .s_axi_wlast_i     (s_axi_wlast_i),
      .w_done_o          (w_done),
      .row_full_o        (row_full),
      .mem_data_r_valid_i(mem_data_r_valid_i),
      .mem_data_r_i      (mem_data_r_i),
      .pad_wr_valid_i    (pad_wr_valid_i),
      .pad_wr_rsp_i      (pad_wr_rsp_i),
      .job_valid_i       (job_valid),
      .job_slot_i        (job_slot),
      .job_line_i        (job.line),
      .job_ctr_i         (job.ctr),
      .job_zero_i        (job.zero),
      .job_ready_o       (job_ready),
      .job_done_valid_o  (job_done_valid),
      .job_done_slot_o   (job_done_slot),
      .wr_mac_gen_valid_o(wr_mac_gen_valid_o),
      .wr_mac_gen_beat_o (wr_mac_gen_beat_o),
      .mac_wr_gen_ready_i(mac_wr_gen_ready_i),
      .trk_mem_aw_valid_i(trk_mem_aw_valid_o),
      .trk_mem_aw_i      (trk_mem_aw_o),
      .mem_trk_aw_ready_i(mem_trk_aw_ready_i),
      .trk_mem_w_valid_o (trk_mem_w_valid_o),
      .trk_mem_w_o       (trk_mem_w_o),
      .mem_trk_w_ready_i (mem_trk_w_ready_i)
  );

  // Only the checker looks at these
  logic unused_write_signals;
  assign unused_write_signals = ^{
    unused_ctr_slot,
    unused_pad_slot,
    unused_open_slot,
    unused_mask_slot,
    unused_ar_slot,
    unused_aw_slot,
    unused_b_slot,
    unused_pass_count,
    unused_pass_push_ready,
    cfg_i,
    ctr_wr_rsp_i.old_minor
  };

endmodule
