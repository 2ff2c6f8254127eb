// Request tracker assertions, bound into bm_req_tracker
module bm_req_tracker_checker
  import bm_pkg::*;
  import bm_trk_pkg::*;
#(
    parameter int unsigned NUM_READ_TRACKERS = 32,
    parameter int unsigned AGE_LIMIT = 100000,
    parameter int unsigned LOST_BOUND = 128,
    parameter int unsigned DISPLACED_BOUND = 512
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    // upstream
    input logic                                s_axi_awvalid_i,
    input logic                                s_axi_awready_o,
    input logic       [            S_ID_W-1:0] s_axi_awid_i,
    input logic                                s_axi_wvalid_i,
    input logic                                s_axi_wready_o,
    input logic                                s_axi_wlast_i,
    input logic                                s_axi_bvalid_o,
    input logic                                s_axi_bready_i,
    input logic       [            S_ID_W-1:0] s_axi_bid_o,
    input logic       [                   1:0] s_axi_bresp_o,
    input logic                                s_axi_arvalid_i,
    input logic                                s_axi_arready_o,
    input logic       [            S_ID_W-1:0] s_axi_arid_i,
    input logic       [         AXI_LEN_W-1:0] s_axi_arlen_i,
    input logic                                s_axi_rvalid_o,
    input logic                                s_axi_rready_i,
    input logic       [            S_ID_W-1:0] s_axi_rid_o,
    input logic       [        AXI_DATA_W-1:0] s_axi_rdata_o,
    input logic       [                   1:0] s_axi_rresp_o,
    input logic                                s_axi_rlast_o,
    // internal
    input logic                                rd_alloc_valid,
    input logic       [       READ_SLOT_W-1:0] rd_alloc_slot,
    input trk_req_t                            rd_alloc_req,
    input trk_dep_t                            rd_alloc_dep,
    input logic                                wr_alloc_valid,
    input logic       [      WRITE_SLOT_W-1:0] wr_alloc_slot,
    input trk_req_t                            wr_alloc_req,
    input logic       [ MAX_READ_TRACKERS-1:0] rd_free,
    input logic       [ MAX_READ_TRACKERS-1:0] rd_pending,
    input logic       [ MAX_READ_TRACKERS-1:0] rd_release,
    input line_addr_t [ MAX_READ_TRACKERS-1:0] rd_active_line,
    input logic       [NUM_WRITE_TRACKERS-1:0] wr_free,
    input logic       [NUM_WRITE_TRACKERS-1:0] wr_pending,
    input logic       [NUM_WRITE_TRACKERS-1:0] wr_done,
    input line_addr_t [NUM_WRITE_TRACKERS-1:0] wr_active_line,
    input logic                                rd_done_valid,
    input logic       [       READ_SLOT_W-1:0] rd_done_slot,
    input logic       [            S_ID_W-1:0] rd_done_id,
    input logic       [NUM_WRITE_TRACKERS-1:0] rd_dep_q              [NUM_READ_TRACKERS],
    // services
    input logic                                trk_ctr_valid_o,
    input ctr_req_t                            trk_ctr_req_o,
    input logic                                ctr_trk_ready_i,
    input logic                                trk_mem_ar_valid_o,
    input dn_ar_t                              trk_mem_ar_o,
    input logic                                mem_trk_ar_ready_i,
    input logic                                mem_trk_ar_shown_i,
    input dn_r_t                               mem_data_r_i,
    input logic                                trk_mem_aw_valid_o,
    input dn_aw_t                              trk_mem_aw_o,
    input logic                                mem_trk_aw_ready_i,
    input dn_b_t                               mem_trk_b_i,
    input line_ctr_t                           ctr_trk_rsp_ctr,
    input logic       [        META_TAG_W-1:0] cache_trk_rsp_tag,
    input logic       [                   1:0] tag_valid,
    input logic       [                   1:0] open_valid,
    // clock gate
    input logic                                ctr_trk_valid_i,
    input logic                                pad_trk_valid_i,
    input logic                                mac_trk_result_valid_i,
    input logic                                mac_trk_gen_valid_i,
    input logic                                cache_trk_rsp_valid_i,
    input logic                                mem_data_r_valid_i,
    input logic                                mem_trk_b_valid_i,
    input logic                                trk_ctrl_idle_o,
    input logic                                ctrl_trk_wipe_i,
    input logic                                trk_ctrl_wiping_o,
    input cfg_t                                cfg_i,
    input logic                                ctrl_trk_accept_i,
    input logic                                fault_valid_q,
    input logic                                tag_fault,
    input logic                                read_fault,
    input logic                                write_fault,
    input logic       [     NUM_CHK_SLOTS-1:0] slot_discard,
    input logic                                clock_enable,
    // re-encryption sequencer
    input logic                                ctr_trk_rsp_err,
    input logic                                ctr_trk_rsp_overflow,
    input chk_slot_t                           ctr_trk_rsp_slot,
    input logic                                trk_seq_ovf_valid_o,
    input page_addr_t                          trk_seq_ovf_page_o,
    input logic                                seq_trk_ovf_ready_i,
    input logic                                seq_trk_block_valid_i,
    input page_addr_t                          seq_trk_block_page_i,
    input logic                                trk_seq_page_busy_o
);

  localparam int unsigned NUM_IDS = 2 ** S_ID_W;
  localparam int unsigned N = NUM_READ_TRACKERS;

  logic ar_fire;
  logic aw_fire;
  logic r_fire;
  logic b_fire;

  assign ar_fire = s_axi_arvalid_i && s_axi_arready_o;
  assign aw_fire = s_axi_awvalid_i && s_axi_awready_o;
  assign r_fire  = s_axi_rvalid_o && s_axi_rready_i;
  assign b_fire  = s_axi_bvalid_o && s_axi_bready_i;

  // AXI slave handshakes

  r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable(
      {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o}
  ));

  b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable(
      {s_axi_bid_o, s_axi_bresp_o}
  ));

  r_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axi_rvalid_o |-> !$isunknown(
      {s_axi_rid_o, s_axi_rresp_o, s_axi_rlast_o}
  ));

  b_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axi_bvalid_o |-> !$isunknown(
      {s_axi_bid_o, s_axi_bresp_o}
  ));

  ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {s_axi_arready_o, s_axi_awready_o, s_axi_wready_o, s_axi_rvalid_o, s_axi_bvalid_o}
  ));

  // Nothing is accepted in the first cycle after reset
  no_accept_after_reset :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !s_axi_arready_o && !s_axi_awready_o);

  // Response bookkeeping per ID. The queues hold the length and the tracker of every open read
  // in request order.

  int unsigned writes_open[NUM_IDS];
  int unsigned read_len[NUM_IDS][$];
  int unsigned read_slot[NUM_IDS][$];
  int unsigned finish_slot[NUM_IDS][$];
  int unsigned beat_count;
  logic burst_open;
  logic [S_ID_W-1:0] burst_id;
  logic r_has_request;
  logic r_last_expected;
  logic b_has_request;
  logic done_is_oldest;
  logic r_finish_known;
  int unsigned r_finish_slot;

  always_comb begin
    r_has_request = read_len[s_axi_rid_o].size() > 0;
    r_last_expected = r_has_request && beat_count == read_len[s_axi_rid_o][0];
    b_has_request = writes_open[s_axi_bid_o] > 0 || aw_fire && s_axi_awid_i == s_axi_bid_o;
    done_is_oldest = read_slot[rd_done_id].size() > 0
        && read_slot[rd_done_id][0] == int'(rd_done_slot);
    r_finish_known = finish_slot[s_axi_rid_o].size() > 0;
    r_finish_slot = r_finish_known ? finish_slot[s_axi_rid_o][0] : 0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        writes_open[i] <= 0;
        read_len[i].delete();
        read_slot[i].delete();
        finish_slot[i].delete();
      end
      beat_count <= 0;
      burst_open <= 1'b0;
      burst_id   <= '0;
    end else begin
      if (ar_fire) begin
        read_len[s_axi_arid_i].push_back(int'(s_axi_arlen_i));
        read_slot[s_axi_arid_i].push_back(int'(rd_alloc_slot));
        finish_slot[s_axi_arid_i].push_back(int'(rd_alloc_slot));
      end
      if (aw_fire) writes_open[s_axi_awid_i] <= writes_open[s_axi_awid_i] + 1;
      if (r_fire) begin
        if (s_axi_rlast_o) begin
          beat_count <= 0;
          burst_open <= 1'b0;
          if (read_len[s_axi_rid_o].size() > 0) void'(read_len[s_axi_rid_o].pop_front());
          if (finish_slot[s_axi_rid_o].size() > 0) void'(finish_slot[s_axi_rid_o].pop_front());
        end else begin
          beat_count <= beat_count + 1;
          burst_open <= 1'b1;
          burst_id   <= s_axi_rid_o;
        end
      end
      if (b_fire && writes_open[s_axi_bid_o] > 0) begin
        writes_open[s_axi_bid_o] <= writes_open[s_axi_bid_o] - 1
            + ((aw_fire && s_axi_awid_i == s_axi_bid_o) ? 1 : 0);
      end
      if (rd_done_valid) begin
        for (int i = 0; i < NUM_IDS; i++) begin
          foreach (read_slot[i][k]) begin
            if (read_slot[i][k] == int'(rd_done_slot)) begin
              read_slot[i].delete(k);
              break;
            end
          end
        end
      end
    end
  end

  // Exactly one response per accepted request, RLAST on the last beat, no interleaving
  r_for_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> r_has_request)
  else $error("R beat for ID %0d with no read outstanding", s_axi_rid_o);

  rlast_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire && r_has_request |-> s_axi_rlast_o == r_last_expected)
  else $error("RLAST %0d on beat %0d", s_axi_rlast_o, beat_count);

  r_not_interleaved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire && burst_open |-> s_axi_rid_o == burst_id)
  else $error("R of ID %0d inside a burst of ID %0d", s_axi_rid_o, burst_id);

  b_for_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> b_has_request)
  else $error("B for ID %0d with no write outstanding", s_axi_bid_o);

  // Per-ID order: a read finishes upstream only as the oldest of its ID
  r_id_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_done_valid |-> done_is_oldest)
  else $error("read slot %0d of ID %0d finished ahead of an older one", rd_done_slot, rd_done_id);

  // Same-line order, kept here from the request stream alone

  logic [NUM_WRITE_TRACKERS-1:0] read_waits[N];
  logic [MAX_READ_TRACKERS-1:0] write_waits[NUM_WRITE_TRACKERS];
  logic [NUM_WRITE_TRACKERS-1:0] alloc_older_writes;
  logic [MAX_READ_TRACKERS-1:0] alloc_older_reads;

  always_comb begin
    for (int w = 0; w < NUM_WRITE_TRACKERS; w++) begin
      alloc_older_writes[w] = wr_pending[w] && !wr_done[w]
          && wr_active_line[w] == rd_alloc_req.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    end
    if (wr_alloc_valid && wr_alloc_req.kind == TRK_PROTECTED
        && wr_alloc_req.addr[AXI_ADDR_W-1:LINE_OFFSET_W]
        == rd_alloc_req.addr[AXI_ADDR_W-1:LINE_OFFSET_W]) begin
      alloc_older_writes[wr_alloc_slot] = 1'b1;
    end
    if (rd_alloc_req.kind != TRK_PROTECTED) alloc_older_writes = '0;
    for (int s = 0; s < MAX_READ_TRACKERS; s++) begin
      alloc_older_reads[s] = rd_pending[s] && !rd_release[s]
          && rd_active_line[s] == wr_alloc_req.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    end
    if (wr_alloc_req.kind != TRK_PROTECTED) alloc_older_reads = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < N; s++) read_waits[s] <= '0;
      for (int w = 0; w < NUM_WRITE_TRACKERS; w++) write_waits[w] <= '0;
    end else begin
      for (int s = 0; s < N; s++) read_waits[s] <= read_waits[s] & ~wr_done;
      for (int w = 0; w < NUM_WRITE_TRACKERS; w++) write_waits[w] <= write_waits[w] & ~rd_release;
      if (rd_alloc_valid) read_waits[rd_alloc_slot] <= alloc_older_writes;
      if (wr_alloc_valid) write_waits[wr_alloc_slot] <= alloc_older_reads;
    end
  end

  // The intake hands over exactly the older pending writes of the line
  read_dep_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_alloc_valid |-> rd_alloc_dep == {alloc_older_writes, {MAX_READ_TRACKERS{1'b0}}});

  // No data read of a protected line while an older write to it is pending
  logic ar_read_fire;
  logic [READ_SLOT_W-1:0] ar_read_slot;
  assign ar_read_fire = trk_mem_ar_valid_o && mem_trk_ar_ready_i && mem_trk_ar_shown_i
      && !trk_mem_ar_o.pass
      && (trk_mem_ar_o.slot < CHK_SLOT_W'(CHK_SLOT_WRITE_BASE));
  assign ar_read_slot = READ_SLOT_W'(trk_mem_ar_o.slot);

  // From the cycle after the first fail cycle, m_axi AR shows no protected read of the tracker
  // that it did not already show, and it keeps showing that one until its handshake
  logic ar_shown_protected;
  assign ar_shown_protected = trk_mem_ar_valid_o && mem_trk_ar_shown_i && !trk_mem_ar_o.pass;

  fail_no_new_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_i.fail && $past(
      cfg_i.fail
  ) && ar_shown_protected |-> $past(
      ar_shown_protected && !mem_trk_ar_ready_i
  ) && $stable(
      trk_mem_ar_o
  ))
  else $error("protected read newly offered on m_axi in the fail state");

  read_ar_after_older_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_read_fire |->
      (rd_alloc_valid && rd_alloc_slot == ar_read_slot) ? (alloc_older_writes == '0)
                                                        : (read_waits[ar_read_slot] == '0));

  // A younger write never increments before the older reads of its line are released
  logic increment_fire;
  logic [WRITE_SLOT_W-1:0] increment_slot;
  assign increment_fire = trk_ctr_valid_o && ctr_trk_ready_i
      && trk_ctr_req_o.op == CTR_OP_INCREMENT;
  assign increment_slot = WRITE_SLOT_W'(trk_ctr_req_o.slot);

  write_increment_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      increment_fire |-> write_waits[increment_slot] == '0);

  // Dependency bits of the read trackers only clear on a write's done event
  for (genvar s = 0; s < N; s++) begin : g_dep
    for (genvar w = 0; w < NUM_WRITE_TRACKERS; w++) begin : g_bit
      dep_clears_on_event :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rd_dep_q[s][w] && !rd_free[s] |=> rd_dep_q[s][w] || $past(
          wr_done[w]
      ) || rd_free[s]);
    end
  end

  // Same-line order seen from the ports, the twin of the whole-tracker proof. A write is pending
  // until its downstream B, or until it ends without a downstream write. A read has settled
  // once its data, its counter and its stored tag are in (no tag for a counter error or an
  // unwritten line), or once it has finished upstream.

  logic mem_aw_fire;
  logic [NUM_WRITE_TRACKERS-1:0] line_write_pending_q;
  logic [NUM_WRITE_TRACKERS-1:0] line_write_aw_sent_q;
  logic [NUM_WRITE_TRACKERS-1:0] line_write_end;
  logic [N-1:0] line_read_open_q;
  logic [N-1:0] line_read_data_q;
  logic [N-1:0] line_read_ctr_q;
  logic [N-1:0] line_read_skip_q;
  logic [N-1:0] line_read_tag_q;
  logic [N-1:0] line_read_settled;
  logic [N-1:0] line_read_finish;
  logic [NUM_WRITE_TRACKERS-1:0] line_read_waits_q[N];
  logic [NUM_WRITE_TRACKERS-1:0] line_write_waits_write_q[NUM_WRITE_TRACKERS];
  logic [N-1:0] line_write_waits_read_q[NUM_WRITE_TRACKERS];
  logic [NUM_WRITE_TRACKERS-1:0] line_alloc_read_waits;
  logic [NUM_WRITE_TRACKERS-1:0] line_alloc_write_waits_write;
  logic [N-1:0] line_alloc_write_waits_read;
  logic [NUM_WRITE_TRACKERS-1:0] line_write_waits;
  line_addr_t rd_alloc_line;
  line_addr_t wr_alloc_line;

  assign mem_aw_fire   = trk_mem_aw_valid_o && mem_trk_aw_ready_i;
  assign rd_alloc_line = rd_alloc_req.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
  assign wr_alloc_line = wr_alloc_req.addr[AXI_ADDR_W-1:LINE_OFFSET_W];

  for (genvar w = 0; w < NUM_WRITE_TRACKERS; w++) begin : g_line_write
    assign line_write_end[w] = line_write_pending_q[w] && (mem_trk_b_valid_i
        && mem_trk_b_i.slot == WRITE_SLOT_W'(w) || wr_done[w] && !line_write_aw_sent_q[w]);
    assign line_write_waits[w] = line_write_waits_write_q[w] != '0
        || line_write_waits_read_q[w] != '0;
  end

  for (genvar s = 0; s < N; s++) begin : g_line_read
    assign line_read_settled[s] = !line_read_open_q[s]
        || line_read_data_q[s] && line_read_ctr_q[s] && (line_read_tag_q[s] || line_read_skip_q[s]);
    assign line_read_finish[s] = r_fire && s_axi_rlast_o && r_finish_known && r_finish_slot == s;
  end

  always_comb begin
    for (int w = 0; w < NUM_WRITE_TRACKERS; w++) begin
      line_alloc_read_waits[w] = line_write_pending_q[w] && !line_write_end[w]
          && wr_active_line[w] == rd_alloc_line;
      line_alloc_write_waits_write[w] = line_write_pending_q[w] && !line_write_end[w]
          && wr_active_line[w] == wr_alloc_line;
    end
    if (wr_alloc_valid && wr_alloc_req.kind == TRK_PROTECTED && wr_alloc_line == rd_alloc_line) begin
      line_alloc_read_waits[wr_alloc_slot] = 1'b1;
    end
    if (rd_alloc_req.kind != TRK_PROTECTED) line_alloc_read_waits = '0;
    for (int s = 0; s < N; s++) begin
      line_alloc_write_waits_read[s] = !line_read_settled[s] && !line_read_finish[s]
          && rd_active_line[s] == wr_alloc_line;
    end
    if (wr_alloc_req.kind != TRK_PROTECTED) begin
      line_alloc_write_waits_write = '0;
      line_alloc_write_waits_read  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_write_pending_q <= '0;
      line_write_aw_sent_q <= '0;
      line_read_open_q <= '0;
      line_read_data_q <= '0;
      line_read_ctr_q <= '0;
      line_read_skip_q <= '0;
      line_read_tag_q <= '0;
      for (int s = 0; s < N; s++) line_read_waits_q[s] <= '0;
      for (int w = 0; w < NUM_WRITE_TRACKERS; w++) begin
        line_write_waits_write_q[w] <= '0;
        line_write_waits_read_q[w]  <= '0;
      end
    end else begin
      line_write_pending_q <= line_write_pending_q & ~line_write_end;
      for (int w = 0; w < NUM_WRITE_TRACKERS; w++) begin
        line_write_waits_write_q[w] <= line_write_waits_write_q[w] & ~line_write_end;
        line_write_waits_read_q[w]  <= line_write_waits_read_q[w]
            & ~(line_read_settled | line_read_finish);
      end
      if (mem_aw_fire && !trk_mem_aw_o.pass) line_write_aw_sent_q[trk_mem_aw_o.slot] <= 1'b1;
      for (int s = 0; s < N; s++) begin
        line_read_waits_q[s] <= line_read_waits_q[s] & ~line_write_end;
        if (mem_data_r_valid_i && !mem_data_r_i.pass && mem_data_r_i.last
            && mem_data_r_i.slot == chk_slot_t'(s)) begin
          line_read_data_q[s] <= 1'b1;
        end
        if (ctr_trk_valid_i && ctr_trk_rsp_slot == chk_slot_t'(s)) begin
          line_read_ctr_q[s]  <= 1'b1;
          line_read_skip_q[s] <= ctr_trk_rsp_err || ctr_trk_rsp_ctr == '0;
        end
        if (cache_trk_rsp_valid_i && cache_trk_rsp_tag == META_TAG_W'(s)) begin
          line_read_tag_q[s] <= 1'b1;
        end
        if (line_read_finish[s]) line_read_open_q[s] <= 1'b0;
      end
      if (rd_alloc_valid) begin
        line_read_open_q[rd_alloc_slot]  <= rd_alloc_req.kind == TRK_PROTECTED;
        line_read_data_q[rd_alloc_slot]  <= 1'b0;
        line_read_ctr_q[rd_alloc_slot]   <= 1'b0;
        line_read_skip_q[rd_alloc_slot]  <= 1'b0;
        line_read_tag_q[rd_alloc_slot]   <= 1'b0;
        line_read_waits_q[rd_alloc_slot] <= line_alloc_read_waits;
      end
      if (wr_alloc_valid) begin
        line_write_pending_q[wr_alloc_slot] <= wr_alloc_req.kind == TRK_PROTECTED;
        line_write_aw_sent_q[wr_alloc_slot] <= 1'b0;
        line_write_waits_write_q[wr_alloc_slot] <= line_alloc_write_waits_write;
        line_write_waits_read_q[wr_alloc_slot] <= line_alloc_write_waits_read;
      end
    end
  end

  logic ctr_from_write;
  logic ar_from_write;
  logic [WRITE_SLOT_W-1:0] ctr_write_slot;
  logic [WRITE_SLOT_W-1:0] ar_write_slot;
  logic read_ar_clear;

  assign ctr_from_write = trk_ctr_req_o.slot >= chk_slot_t'(CHK_SLOT_WRITE_BASE);
  assign ctr_write_slot = WRITE_SLOT_W'(trk_ctr_req_o.slot);
  assign ar_from_write = trk_mem_ar_o.slot >= chk_slot_t'(CHK_SLOT_WRITE_BASE);
  assign ar_write_slot = WRITE_SLOT_W'(trk_mem_ar_o.slot);
  assign read_ar_clear = (rd_alloc_valid && rd_alloc_slot == ar_read_slot) ?
      line_alloc_read_waits == '0 : line_read_waits_q[ar_read_slot] == '0;

  line_read_after_write_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cfg_i.fail)
      ar_read_fire |-> read_ar_clear)
  else $error("read slot %0d reads its line before an older write has its response", ar_read_slot);

  line_write_counter_after_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cfg_i.fail)
      trk_ctr_valid_o && ctr_trk_ready_i && ctr_from_write |-> !line_write_waits[ctr_write_slot])
  else
    $error("write slot %0d uses its counter before the older requests of its line", ctr_write_slot);

  line_write_read_after_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cfg_i.fail)
      trk_mem_ar_valid_o && mem_trk_ar_ready_i && mem_trk_ar_shown_i && ar_from_write
      |-> !line_write_waits[ar_write_slot])
  else
    $error(
        "write slot %0d reads its old line before the older requests of its line", ar_write_slot
    );

  line_write_aw_after_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cfg_i.fail)
      mem_aw_fire && !trk_mem_aw_o.pass |-> !line_write_waits[trk_mem_aw_o.slot])
  else
    $error(
        "write slot %0d goes downstream before the older requests of its line", trk_mem_aw_o.slot
    );

  line_write_aw_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cfg_i.fail)
      mem_aw_fire && !trk_mem_aw_o.pass |-> line_write_pending_q[trk_mem_aw_o.slot])
  else $error("write slot %0d goes downstream after it has ended", trk_mem_aw_o.slot);

  // Services without a ready never collide
  tag_one_side :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&tag_valid));

  // Bounded age of every tracker
  int unsigned read_age[N];
  int unsigned write_age[NUM_WRITE_TRACKERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < N; s++) read_age[s] <= 0;
      for (int w = 0; w < NUM_WRITE_TRACKERS; w++) write_age[w] <= 0;
    end else begin
      for (int s = 0; s < N; s++) read_age[s] <= rd_free[s] ? 0 : read_age[s] + 1;
      for (int w = 0; w < NUM_WRITE_TRACKERS; w++)
      write_age[w] <= wr_free[w] ? 0 : write_age[w] + 1;
    end
  end

  for (genvar s = 0; s < N; s++) begin : g_read_age
    read_age_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_age[s] < AGE_LIMIT);
  end

  for (genvar w = 0; w < NUM_WRITE_TRACKERS; w++) begin : g_write_age
    write_age_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_age[w] < AGE_LIMIT);
  end

  // Waiting bursts overtaken

  // Early starts of armed reads and the hold for arriving armed lines may take a free R path
  // from a waiting burst, but only a bounded number of times in a row. The R channel signals are
  // reached by upward reference because the bind list does not carry them.
  int unsigned wait_lost;
  logic burst_waits;
  logic burst_started;

  assign burst_waits = u_read.u_rresp.path_free
      && (u_read.u_rresp.normal_valid || u_read.u_rresp.displaced_valid);
  assign burst_started = u_read.u_rresp.normal_go || u_read.u_rresp.displaced_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_lost <= 0;
    end else if (burst_started) begin
      wait_lost <= 0;
    end else if (burst_waits) begin
      wait_lost <= wait_lost + 1;
    end
  end

  waiting_burst_not_starved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_lost < LOST_BOUND)
  else $error("waiting burst lost %0d free cycles in a row", wait_lost);

  // A displaced read is a counter hit that missed its early start. A normal burst goes ahead of
  // it only on an overdue start, and every displaced read starts within a bounded number of free
  // cycles.
  displaced_before_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_read.u_rresp.displaced_valid && u_read.u_rresp.normal_go |-> u_read.u_rresp.wait_overdue);

  int unsigned displaced_lost[N];

  for (genvar s = 0; s < N; s++) begin : g_displaced
    logic waits;
    logic starts;

    assign waits  = u_read.u_rresp.displaced_req[s] && u_read.u_rresp.path_free;
    assign starts = u_read.u_rresp.first_go && (u_read.u_rresp.first_index == s);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        displaced_lost[s] <= 0;
      end else if (starts || !u_read.u_rresp.displaced_req[s]) begin
        displaced_lost[s] <= 0;
      end else if (waits) begin
        displaced_lost[s] <= displaced_lost[s] + 1;
      end
    end

    displaced_not_starved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) displaced_lost[s] < DISPLACED_BOUND)
    else $error("displaced read %0d lost %0d free cycles", s, displaced_lost[s]);
  end

  // Page re-encryption

  logic ovf_fire;
  logic [WRITE_SLOT_W-1:0] rsp_write_slot;
  logic incr_answer;

  assign ovf_fire = trk_seq_ovf_valid_o && seq_trk_ovf_ready_i;
  assign rsp_write_slot = WRITE_SLOT_W'(ctr_trk_rsp_slot);
  assign incr_answer = ctr_trk_valid_i && (ctr_trk_rsp_slot >= chk_slot_t'(CHK_SLOT_WRITE_BASE))
      && (ctr_trk_rsp_slot < chk_slot_t'(CHK_SLOT_REENC_BASE)) && u_write.in_incr[rsp_write_slot]
      && !cfg_i.fail;

  // What the tracker relies on from the sequencer
  a_seq_ready_only_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_trk_ovf_ready_i |-> !seq_trk_block_valid_i)
  else $error("sequencer takes an overflow while a page is blocked");

  a_seq_block_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cfg_i.fail)
      ovf_fire |=> seq_trk_block_valid_i && seq_trk_block_page_i == $past(
      trk_seq_ovf_page_o
  ))
  else $error("page not blocked in the cycle after its overflow was taken");

  a_block_page_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_trk_block_valid_i && $past(
      seq_trk_block_valid_i
  ) |-> $stable(
      seq_trk_block_page_i
  ))
  else $error("blocked page changed while blocked");

  // Overflow requests
  a_ovf_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cfg_i.fail)
      trk_seq_ovf_valid_o && !seq_trk_ovf_ready_i |=> trk_seq_ovf_valid_o
      && $stable(
      trk_seq_ovf_page_o
  ))
  else $error("overflow request withdrawn or changed before it was taken");

  a_ovf_other_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_seq_ovf_valid_o && seq_trk_block_valid_i |-> trk_seq_ovf_page_o != seq_trk_block_page_i)
  else $error("overflow request for the page that is already blocked");

  a_ovf_from_waiting_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_seq_ovf_valid_o |-> (u_write.ovf_loaded & u_write.in_ovf) != '0)
  else $error("overflow request without a write waiting for it");

  // Held requests start no counter access, tag read or data read
  a_held_read_no_counter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_read.held & u_read.ctr_take_hit[N-1:0]) == '0)
  else $error("counter lookup picked for a held read");

  a_held_read_no_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_read.held & u_read.tag_take_hit[N-1:0]) == '0)
  else $error("stored-tag read picked for a held read");

  a_held_read_no_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_read.held & u_read.ar_hit) == '0
      && !(u_read.u_issue.fast_valid && u_read.u_issue.alloc_blocked
      && rd_alloc_req.kind == TRK_PROTECTED))
  else $error("data read issued for a held read");

  a_held_read_no_pad_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_read.held & (u_read.pad_take_hit | u_read.mask_take_hit)) == '0)
  else $error("pad or mask picked for a held read");

  a_held_write_no_counter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (u_write.held & u_write.ctr_take) == '0)
  else $error("counter lookup or increment picked for a held write");

  a_held_write_no_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_write.held & (u_write.ar_take | u_write.mask_take | u_write.open_take | u_write.pad_take))
      == '0)
  else $error("merge step picked for a held write");

  a_restarted_read_reopens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_read.redo_q & (u_read.ar_hit | u_read.ctr_take_hit[N-1:0] | u_read.tag_take_hit[N-1:0]))
      == '0)
  else $error("held read starts over before its check is opened again");

  // Users of the blocked page
  a_busy_only_while_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_seq_page_busy_o |-> $past(
      seq_trk_block_valid_i
  ))
  else $error("page busy without a blocked page");

  a_busy_covers_users :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_read.page_user != '0 || u_write.page_user != '0 |=> trk_seq_page_busy_o)
  else $error("a user of the blocked page is not reported busy");

  a_user_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_read.page_user & u_read.held) == '0 && (u_write.page_user & u_write.held) == '0)
  else $error("tracker both held and a user of the blocked page");

  // Increment answers. An error ends the write at once, and an overflow never does.
  a_incr_error_ends_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      incr_answer && ctr_trk_rsp_err |=> wr_done[$past(
      rsp_write_slot
  )])
  else $error("write goes on after its increment answered an error");

  a_incr_overflow_retries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      incr_answer && ctr_trk_rsp_overflow && !ctr_trk_rsp_err |=> !wr_done[$past(
      rsp_write_slot
  )])
  else $error("write ended by an overflowing increment");

  c_ovf_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovf_fire);

  c_read_reopened :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_read.open_sent_hit != '0);

  c_read_data_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_read.data_stale_q & u_read.data_hit) != '0);

  c_lookup_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (u_read.ctr_rsp_hit & u_read.ctr_drop) != '0 || (u_write.ctr_hit & u_write.held) != '0);

  c_merge_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_write.wr_discard_o != '0);

  c_busy_seen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(trk_seq_page_busy_o));

  // Unit clock gate

  localparam int unsigned IDLE_CYCLES = 16;

  logic read_request_load;
  logic write_request_load;
  logic read_stream_load;
  logic write_data_load;
  logic accept_q;
  cfg_t cfg_q;
  logic quiet;

  assign read_request_load = (u_read.ctr_take_hit != '0) || (u_read.tag_take_hit != '0)
      || (u_read.mask_take_hit != '0) || (u_read.pad_take_hit != '0)
      || u_read.u_service.u_ctr_pick.out_valid_q || u_read.u_service.u_tag_pick.out_valid_q
      || u_read.u_service.u_mask_pick.out_valid_q || u_read.u_service.u_pad_pick.out_valid_q
      || u_read.u_service.u_reopen_pick.out_valid_q || u_read.u_service.open_valid_q
      || u_read.u_service.tag_fwd_valid_q;

  assign write_request_load = (u_write.ctr_take != '0) || (u_write.pad_take != '0)
      || (u_write.open_take != '0) || (u_write.mask_take != '0) || (u_write.cache_take != '0)
      || (u_write.ar_take != '0) || (u_write.job_take != '0) || (u_write.aw_take != '0)
      || (u_write.b_take != '0) || u_write.u_service.tag_pick_valid
      || u_write.u_service.tag_out_valid_q || u_write.u_service.tag_valid_q
      || u_write.u_service.job_valid || u_write.ovf_valid_q;

  assign read_stream_load = u_read.u_rresp.issue || u_read.u_rresp.s1_valid_q
      || u_read.u_rresp.out_valid_q || u_read.u_rresp.skid_valid_q
      || u_read.u_rresp.stream_active_q || u_read.u_rresp.pass_active_q
      || u_read.u_rresp.data_write || u_read.u_rresp.pad_write || u_read.u_rresp.line_beat;

  assign write_data_load = u_write.u_service.u_wdata.w_push
      || u_write.u_service.u_wdata.beat_take || u_write.u_service.u_wdata.row_write
      || u_write.u_service.u_wdata.old_write || u_write.u_service.u_wdata.pad_write
      || u_write.u_service.u_wdata.cipher_issue || u_write.u_service.u_wdata.cipher_valid_q
      || u_write.u_service.u_wdata.w_read || u_write.u_service.u_wdata.out_valid_q
      || u_write.u_service.u_wdata.wready_q != u_write.u_service.u_wdata.wready_next;

  gate_covers_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_alloc_valid || wr_alloc_valid || u_intake.ready_load || u_intake.tail_done
      |-> clock_enable);

  gate_covers_read_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_read.rd_mem_ar_valid_o || u_write.wr_mem_ar_valid_o || trk_mem_ar_valid_o
      |-> clock_enable);

  // The held configuration runs on the free clock and loads only on a change
  cfg_loads_only_on_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(
      cfg_i
  ) && $past(
      rst_ni
  ) |=> $stable(
      u_cfg.held_q
  ));

  gate_covers_trackers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_read.valid_q != '0 || wr_free != '1 |-> clock_enable);

  gate_covers_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_request_load || write_request_load || trk_ctr_valid_o || trk_mem_ar_valid_o
      |-> clock_enable);

  gate_covers_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_stream_load || write_data_load || r_fire || b_fire || s_axi_bvalid_o |-> clock_enable);

  gate_covers_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid_q || tag_fault || read_fault || write_fault |-> clock_enable);

  // A new accept opens the gate for one cycle to load the ready flops, and a wipe request opens it
  // to start the wipe.
  assign quiet = !s_axi_arvalid_i && !s_axi_awvalid_i && !s_axi_wvalid_i && !ctr_trk_valid_i
      && !pad_trk_valid_i && !mac_trk_result_valid_i && !mac_trk_gen_valid_i
      && !cache_trk_rsp_valid_i && !mem_data_r_valid_i && !mem_trk_b_valid_i && trk_ctrl_idle_o
      && !s_axi_bvalid_o && ctrl_trk_accept_i == accept_q && cfg_i == cfg_q
      && !trk_seq_page_busy_o && !trk_seq_ovf_valid_o && !ctrl_trk_wipe_i
      && !trk_ctrl_wiping_o;

  always_ff @(posedge clk_i) begin
    accept_q <= ctrl_trk_accept_i;
    cfg_q <= cfg_i;
  end

  /* verilator lint_off TICKCOUNT */
  gate_closes_when_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet [* IDLE_CYCLES] |-> !clock_enable)
  else $error("tracker clock gate open after %0d quiet cycles", IDLE_CYCLES);
  /* verilator lint_on TICKCOUNT */

  gate_closes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(clock_enable));

  // Idle flag. Every accepted request has had its last R beat or its B taken upstream, and no
  // wipe runs.
  logic [7:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 8'(ar_fire) + 8'(aw_fire) - 8'(r_fire && s_axi_rlast_o)
          - 8'(b_fire);
    end
  end

  idle_means_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_ctrl_idle_o |-> outstanding_q == '0 && !s_axi_rvalid_o && !s_axi_bvalid_o
      && !trk_ctrl_wiping_o)
  else $error("tracker idle with %0d requests unanswered", outstanding_q);

  idle_with_b_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_bvalid_o && !s_axi_bready_i && wr_free == '1);

  // Downstream data-read errors. Whichever beat of a protected burst carries the error, the burst
  // records one fault at its last beat unless the tracker drops its data.
  logic [NUM_CHK_SLOTS-1:0] burst_err_q;
  logic burst_err;

  assign burst_err = burst_err_q[mem_data_r_i.slot] || mem_data_r_i.resp != AXI_RESP_OKAY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_err_q <= '0;
    end else if (mem_data_r_valid_i && !mem_data_r_i.pass) begin
      burst_err_q[mem_data_r_i.slot] <= burst_err && !mem_data_r_i.last;
    end
  end

  read_fault_any_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_data_r_valid_i && mem_data_r_i.last && !mem_data_r_i.pass && burst_err
      && !slot_discard[mem_data_r_i.slot] |-> read_fault);

  read_fault_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_fault |-> mem_data_r_valid_i && mem_data_r_i.last && !mem_data_r_i.pass && burst_err);

  read_fault_early_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_fault && burst_err_q[mem_data_r_i.slot]);

  logic unused_checker;
  assign unused_checker = ^{
    s_axi_wvalid_i,
    s_axi_wready_o,
    s_axi_wlast_i,
    open_valid,
    rd_alloc_req,
    wr_alloc_req,
    trk_ctr_req_o,
    trk_mem_ar_o,
    mem_data_r_i,
    trk_mem_aw_o,
    mem_trk_b_i
  };

endmodule
