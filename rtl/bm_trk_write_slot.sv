// State machine of one write tracker. A write waits for its dependencies, makes sure its MAC line
// can be read, increments its counter, and for a partial line first checks and merges the old line
// (whose stored-tag read stands for that MAC-line read). It then collects its pads, has its
// ciphertext made and hashed, writes the new tag, and goes downstream. The tracker's own flags
// record which of the requests of a state are out and answered.
module bm_trk_write_slot
  import bm_pkg::*;
  import bm_trk_pkg::*;
#(
    parameter bit TAG_WRITE_RSP = 1'b1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // fail state, a cycle late for the moves and at once for the response code
    input  logic                     fail_i,
    input  logic                     cfg_fail_i,
    // allocation and the request
    input  logic                     alloc_hit_i,
    input  trk_kind_e                alloc_kind_i,
    input  logic                     protected_i,
    input  logic                     covers_i,
    input  logic                     dep_clear_i,
    input  logic                     held_i,
    input  logic                     page_blocked_i,
    input  logic                     merged_i,
    input  logic                     w_done_i,
    input  beat_mask_t               row_full_i,
    input  logic                     mask_waiting_i,
    // responses for this tracker
    input  logic                     ctr_hit_i,
    input  logic                     pad_hit_i,
    input  logic                     cache_hit_i,
    input  logic                     cache_accept_hit_i,
    input  logic                     open_done_hit_i,
    input  logic                     result_hit_i,
    input  logic                     gen_hit_i,
    input  logic                     r_hit_i,
    input  logic                     b_hit_i,
    input  logic                     job_done_hit_i,
    input  ctr_rsp_t                 ctr_wr_rsp_i,
    input  logic        [BEAT_W-1:0] pad_beat_i,
    input  logic                     cache_err_i,
    input  logic                     result_match_i,
    input  axi_resp_e                r_resp_i,
    input  logic                     r_last_i,
    input  axi_resp_e                b_resp_i,
    // requests of this tracker taken
    input  logic                     ctr_take_i,
    input  logic                     pad_take_i,
    input  logic                     open_take_i,
    input  logic                     mask_take_i,
    input  logic                     cache_take_i,
    input  logic                     ar_take_i,
    input  logic                     ar_offer_i,
    input  logic                     job_take_i,
    input  logic                     aw_take_i,
    input  logic                     aw_fire_i,
    input  logic                     b_take_i,
    input  logic                     ovf_take_i,
    input  logic                     ovf_loaded_i,
    // state
    output slot_state_e              state_o,
    output slot_flags_t              flags_o,
    output axi_resp_e                resp_o,
    output logic                     zero_o,
    output logic                     done_o,
    output logic                     ctr_load_o,
    output logic                     tag_lost_o
);

  localparam beat_mask_t ALL_BEATS = '1;

  slot_state_e state_q;
  slot_flags_t flags_q;
  axi_resp_e resp_q;
  logic zero_q;
  logic done_q;
  slot_state_e state_d;
  slot_flags_t flags_d;
  axi_resp_e resp_d;
  logic zero_d;
  logic ctr_load;
  logic slot_event;
  logic old_complete;
  logic old_good;
  logic drop_quiet;

  assign old_complete = flags_q.mask_sent && flags_q.tag_sent && flags_q.ar_sent
      && flags_q.r_done && flags_q.tag_done && flags_q.pads_asked
      && (flags_q.pad_need == '0) && (flags_q.pad_got == flags_q.pad_want)
      && (flags_q.result_done || !flags_q.tag_ok);
  assign old_good = flags_q.r_ok && flags_q.tag_ok && flags_q.match;

  // A dropped merge waits for everything it sent into the MAC engine and the pad engine, so that
  // nothing of it lands on the check after the slot is opened again.
  assign drop_quiet = (!flags_q.ar_sent || flags_q.r_done)
      && (!flags_q.tag_sent || flags_q.tag_done) && !mask_waiting_i
      && (flags_q.pad_got == (flags_q.pad_want & ~flags_q.pad_need))
      && (flags_q.result_done || !(flags_q.mask_sent && flags_q.tag_ok
      && flags_q.r_done));


  always_comb begin
    state_d  = state_q;
    flags_d  = flags_q;
    resp_d   = resp_q;
    zero_d   = zero_q;
    ctr_load = 1'b0;

    // Responses that only set progress flags
    if (pad_take_i) begin
      flags_d.pad_need[lowest_beat(flags_q.pad_need)] = 1'b0;
    end
    if (pad_hit_i) begin
      flags_d.pad_got[pad_beat_i] = 1'b1;
    end

    unique case (state_q)
      SLOT_FREE: begin
        if (alloc_hit_i) begin
          flags_d = '0;
          zero_d  = 1'b0;
          resp_d  = AXI_RESP_OKAY;
          unique case (alloc_kind_i)
            TRK_PASS: state_d = SLOT_PASS;
            TRK_PROTECTED: state_d = SLOT_WAIT;
            default: state_d = SLOT_REFUSED;
          endcase
        end
      end

      SLOT_REFUSED: begin
        if (w_done_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end
      end

      SLOT_PASS: begin
        if (aw_take_i) state_d = SLOT_DOWN;
      end

      // A full line needs all its beats to know it is full; a write that cannot cover the line
      // is partial from the start and may begin its lookup before its data is in.
      SLOT_WAIT: begin
        if (fail_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end else if (dep_clear_i && (w_done_i || !covers_i)) begin
          flags_d.sent = 1'b0;
          if (w_done_i && row_full_i == ALL_BEATS) begin
            state_d = SLOT_MAC;
          end else begin
            state_d = SLOT_LOOKUP;
          end
        end
      end

      // A lookup that was out while the page got blocked is asked again after the release
      SLOT_LOOKUP: begin
        if (ctr_take_i) flags_d.sent = 1'b1;
        if (ctr_hit_i && (flags_q.stale || held_i)) begin
          flags_d.sent  = 1'b0;
          flags_d.stale = 1'b0;
        end else if (ctr_hit_i) begin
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
        end else if (fail_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end else if (held_i && flags_q.sent) begin
          flags_d.stale = 1'b1;
        end
      end

      // Everything else of the check follows the open into the MAC engine
      SLOT_OPEN: begin
        if (open_take_i) flags_d.sent = 1'b1;
        if (held_i && (open_done_hit_i || !flags_q.sent)) begin
          flags_d = '0;
          state_d = SLOT_LOOKUP;
        end else if (open_done_hit_i) begin
          state_d = SLOT_OLD;
        end else if (fail_i && !flags_q.sent && !open_take_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end
      end

      // Old line: its counter is known and the check is open. The mask, the stored tag, the
      // data read and the pads of the beats the merge keeps go out in any order.
      SLOT_OLD: begin
        if (mask_take_i) flags_d.mask_sent = 1'b1;
        if (cache_take_i) flags_d.tag_sent = 1'b1;
        if (ar_take_i) begin
          flags_d.ar_sent = 1'b1;
          flags_d.r_ok = 1'b1;
        end
        if (ar_offer_i) flags_d.ar_offered = 1'b1;
        if (r_hit_i) begin
          if (r_resp_i != AXI_RESP_OKAY) flags_d.r_ok = 1'b0;
          if (r_last_i) flags_d.r_done = 1'b1;
        end
        if (cache_hit_i) begin
          flags_d.tag_done = 1'b1;
          flags_d.tag_ok   = !cache_err_i;
        end
        if (result_hit_i) begin
          flags_d.result_done = 1'b1;
          flags_d.match = result_match_i;
        end
        if (!flags_q.pads_asked && w_done_i) begin
          flags_d.pads_asked = 1'b1;
          flags_d.pad_need   = ~row_full_i;
          flags_d.pad_want   = ~row_full_i;
        end

        // In the fail state only a data read that was offered on m_axi is waited for. One that
        // was not is withdrawn by the first fail cycle.
        if (held_i) begin
          state_d = SLOT_DROP;
        end else if (fail_i && (flags_q.r_done || !(flags_q.ar_offered || ar_offer_i))) begin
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
        if (ar_offer_i) flags_d.ar_offered = 1'b1;
        if (r_hit_i && r_last_i) flags_d.r_done = 1'b1;
        if (cache_hit_i) flags_d.tag_done = 1'b1;
        if (result_hit_i) flags_d.result_done = 1'b1;
        if (fail_i && (flags_q.r_done || !(flags_q.ar_offered || ar_offer_i))) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end else if (drop_quiet) begin
          flags_d = '0;
          state_d = SLOT_LOOKUP;
        end
      end

      // The line was never written, so the merge keeps zeros. The MAC-line read goes out while
      // the data comes in, and a read still out when the page gets blocked is waited for, so
      // that its answer cannot meet the next check of the old line.
      SLOT_ZERO: begin
        if (cache_take_i) flags_d.tag_sent = 1'b1;
        if (cache_hit_i) begin
          flags_d.tag_done = 1'b1;
          flags_d.tag_ok   = !cache_err_i;
        end
        if (fail_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end else if (held_i) begin
          if (!flags_q.tag_sent || flags_q.tag_done || cache_hit_i) begin
            flags_d = '0;
            zero_d  = 1'b0;
            state_d = SLOT_LOOKUP;
          end
        end else if (flags_q.tag_done && !flags_q.tag_ok) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end else if (w_done_i && flags_q.tag_done) begin
          flags_d.sent = 1'b0;
          state_d = SLOT_INCR;
        end
      end

      // A full line reads its MAC line before the increment, so that a failing MAC-line fill
      // ends the write while its counter is still unchanged. On a blocked page the read is done
      // again after the release.
      SLOT_MAC: begin
        if (cache_take_i) flags_d.tag_sent = 1'b1;
        if (cache_hit_i) begin
          flags_d.tag_done = 1'b1;
          flags_d.tag_ok   = !cache_err_i;
        end
        if (fail_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end else if (flags_q.tag_done && !flags_q.tag_ok) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end else if (flags_q.tag_done && held_i) begin
          flags_d = '0;
        end else if (flags_q.tag_done) begin
          flags_d.sent = 1'b0;
          state_d = SLOT_INCR;
        end
      end

      // An increment is done only when the counter manager answers it. An error fails the write
      // before anything is made with the new counter, and an overflow asks for re-encryption of
      // the page, or waits for the release when the page is already blocked. A partial write
      // then merges again from a new lookup, since its merge only read the old counter.
      SLOT_INCR: begin
        if (ctr_take_i) flags_d.sent = 1'b1;
        if (ctr_hit_i) begin
          if (ctr_wr_rsp_i.err) begin
            resp_d  = AXI_RESP_SLVERR;
            state_d = SLOT_RESP;
          end else if (ctr_wr_rsp_i.overflow) begin
            flags_d = '0;
            if (!page_blocked_i) state_d = SLOT_OVF;
            else if (merged_i) state_d = SLOT_LOOKUP;
            else state_d = SLOT_MAC;
          end else begin
            ctr_load = 1'b1;
            flags_d.pad_need = ALL_BEATS;
            flags_d.pad_want = ALL_BEATS;
            flags_d.pad_got = '0;
            state_d = SLOT_PADS;
          end
        end else if (fail_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end
      end

      SLOT_PADS: begin
        if (fail_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end else if (flags_q.pad_need == '0 && flags_q.pad_got == ALL_BEATS) begin
          flags_d.sent = 1'b0;
          state_d = SLOT_CIPHER;
        end
      end

      SLOT_CIPHER: begin
        if (job_take_i) flags_d.sent = 1'b1;
        if (job_done_hit_i) begin
          state_d = SLOT_GEN;
        end else if (fail_i && !flags_q.sent && !job_take_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end
      end

      SLOT_GEN: begin
        if (gen_hit_i) begin
          flags_d.sent = 1'b0;
          state_d = SLOT_TAG;
        end else if (fail_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end
      end

      // The line may go downstream only once its new tag is in the MAC line. A tag write fails
      // only when the MAC line read before the increment has been evicted and its new fill gets
      // an error response. The counter has moved on by now, so we send the write once more
      // instead of answering SLVERR. A second failure loses the line's integrity state, and the
      // slot then waits for the fail state that its fault brings.
      SLOT_TAG: begin
        if (cache_take_i) flags_d.sent = 1'b1;
        if (TAG_WRITE_RSP ? cache_hit_i : cache_accept_hit_i) begin
          flags_d.sent = 1'b0;
          if (!(TAG_WRITE_RSP && cache_err_i)) begin
            state_d = SLOT_AW;
          end else if (flags_q.tag_retry) begin
            flags_d.tag_lost = 1'b1;
          end else begin
            flags_d.tag_retry = 1'b1;
          end
        end else if (fail_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end
      end

      // The write counts as sent once the memory port has taken its AW, which is on m_axi from
      // the next cycle. The port takes none in the fail state, and the pick register drops it.
      SLOT_AW: begin
        if (aw_take_i) flags_d.sent = 1'b1;
        if (aw_fire_i) begin
          state_d = SLOT_DOWN;
        end else if (fail_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end
      end

      SLOT_DOWN: begin
        if (b_hit_i) begin
          resp_d  = (cfg_fail_i && protected_i) ? AXI_RESP_SLVERR : b_resp_i;
          state_d = SLOT_RESP;
        end
      end

      // A region write still waiting for its turn on B when the fail_i state begins gets SLVERR
      // too, although its data already reached memory
      SLOT_RESP: begin
        if (cfg_fail_i && protected_i) resp_d = AXI_RESP_SLVERR;
        if (b_take_i) state_d = SLOT_FREE;
      end

      // A block of the page that another write asked for serves this one as well
      SLOT_OVF: begin
        if (fail_i) begin
          resp_d  = AXI_RESP_SLVERR;
          state_d = SLOT_RESP;
        end else if (ovf_take_i || (page_blocked_i && !ovf_loaded_i)) begin
          state_d = merged_i ? SLOT_LOOKUP : SLOT_MAC;
        end
      end

      default: state_d = SLOT_FREE;
    endcase
  end

  assign slot_event = alloc_hit_i || ctr_hit_i || pad_hit_i || cache_hit_i
      || cache_accept_hit_i || result_hit_i || gen_hit_i || r_hit_i || b_hit_i
      || job_done_hit_i || open_done_hit_i || ctr_take_i || pad_take_i || open_take_i || mask_take_i
      || cache_take_i || ar_take_i || ar_offer_i || job_take_i || aw_take_i || aw_fire_i
      || b_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SLOT_FREE;
      flags_q <= '0;
      zero_q  <= 1'b0;
    end else if (slot_event || state_d != state_q || flags_d != flags_q) begin
      state_q <= state_d;
      flags_q <= flags_d;
      zero_q  <= zero_d;
    end
  end

  // The response code has an enable of its own, which keeps the fail bit from control off the
  // enable of the state registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q <= AXI_RESP_OKAY;
    end else if (resp_d != resp_q) begin
      resp_q <= resp_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (done_q || state_d != state_q) begin
      done_q <= protected_i && (state_q != SLOT_FREE) && (state_q != SLOT_RESP)
          && (state_d == SLOT_RESP);
    end
  end

  assign state_o = state_q;
  assign flags_o = flags_q;
  assign resp_o = resp_q;
  assign zero_o = zero_q;
  assign done_o = done_q;
  assign ctr_load_o = ctr_load;
  assign tag_lost_o = TAG_WRITE_RSP && (state_q == SLOT_TAG) && cache_hit_i && cache_err_i
      && flags_q.tag_retry;

  logic unused_slot;
  assign unused_slot = ^ctr_wr_rsp_i;

endmodule
