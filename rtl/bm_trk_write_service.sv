// Shared services of the write trackers. Each service takes one tracker at a time into its own
// output register, and the MAC-line accesses, the new-tag store and the write data path sit here.
module bm_trk_write_service
  import bm_pkg::*;
  import bm_trk_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  trk_cfg_t                               cfg_i,
    input  logic                                   wipe_valid_i,
    input  logic          [        WIPE_ROW_W-1:0] wipe_row_i,
    // tracker view
    input  trk_req_t      [NUM_WRITE_TRACKERS-1:0] req_i,
    input  line_ctr_t     [NUM_WRITE_TRACKERS-1:0] ctr_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] zero_i,
    input  axi_resp_e     [NUM_WRITE_TRACKERS-1:0] resp_i,
    input  beat_mask_t    [NUM_WRITE_TRACKERS-1:0] pad_need_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] in_incr_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] in_old_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] in_tag_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] ctr_want_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] pad_want_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] open_want_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] mask_want_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] cache_want_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] ar_want_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] job_want_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] aw_want_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] b_want_i,
    input  logic          [NUM_WRITE_TRACKERS-1:0] cache_hit_i,
    output logic          [NUM_WRITE_TRACKERS-1:0] ctr_take_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] pad_take_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] open_take_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] mask_take_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] cache_take_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] ar_take_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] job_take_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] aw_take_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] aw_fire_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] b_take_o,
    output logic          [NUM_WRITE_TRACKERS-1:0] w_done_o,
    output beat_mask_t    [NUM_WRITE_TRACKERS-1:0] row_full_o,
    output logic                                   job_done_valid_o,
    output logic          [      WRITE_SLOT_W-1:0] job_done_slot_o,
    // allocation from the intake
    input  logic                                   wr_alloc_valid_i,
    input  logic          [      WRITE_SLOT_W-1:0] wr_alloc_slot_i,
    input  trk_req_t                               wr_alloc_req_i,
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
    output logic                                   wr_mac_gen_valid_o,
    output mac_gen_beat_t                          wr_mac_gen_beat_o,
    input  logic                                   mac_wr_gen_ready_i,
    input  logic                                   mac_wr_gen_valid_i,
    input  mac_gen_rsp_t                           mac_wr_gen_rsp_i,
    // metadata cache, tag client
    output logic                                   wr_cache_req_valid_o,
    output meta_req_t                              wr_cache_req_o,
    input  logic                                   cache_wr_req_ready_i,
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
    input  logic                                   mem_trk_w_ready_i
);

  localparam int unsigned SLOTS = NUM_WRITE_TRACKERS;
  localparam int unsigned SLOT_W = WRITE_SLOT_W;

  localparam logic [AXI_LEN_W-1:0] LINE_LEN = AXI_LEN_W'(BEATS_PER_LINE - 1);
  localparam logic [AXI_SIZE_W-1:0] LINE_SIZE = AXI_SIZE_W'($clog2(AXI_STRB_W));
  localparam logic [3:0] DATA_CACHE = 4'b0010;

  function automatic logic in_write_range(chk_slot_t slot);
    return (slot >= CHK_SLOT_W'(CHK_SLOT_WRITE_BASE)) && (slot < CHK_SLOT_W'(CHK_SLOT_REENC_BASE));
  endfunction

  function automatic chk_slot_t check_slot(int unsigned slot);
    return CHK_SLOT_W'(CHK_SLOT_WRITE_BASE + slot);
  endfunction

  // Requests per tracker
  ctr_req_t [SLOTS-1:0] ctr_payload;
  pad_req_t [SLOTS-1:0] pad_payload;
  chk_slot_t [SLOTS-1:0] open_payload;
  mac_chk_req_t [SLOTS-1:0] mask_payload;
  wr_tag_access_t [SLOTS-1:0] cache_payload;
  dn_ar_t [SLOTS-1:0] ar_payload;
  wr_job_t [SLOTS-1:0] job_payload;
  dn_aw_t [SLOTS-1:0] aw_payload;
  wr_b_rsp_t [SLOTS-1:0] b_payload;
  logic [SLOTS-1:0] upper_half;

  for (genvar s = 0; s < SLOTS; s++) begin : g_payload
    line_addr_t slot_line;

    assign slot_line = req_i[s].addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    assign upper_half[s] = slot_line[0];

    assign ctr_payload[s] = '{
            op: in_incr_i[s] ? CTR_OP_INCREMENT : CTR_OP_LOOKUP,
            slot: check_slot(s),
            line_addr: slot_line
        };

    assign pad_payload[s] = '{
            line_addr: slot_line,
            major: ctr_i[s].major,
            minor: ctr_i[s].minor,
            block: lowest_beat(pad_need_i[s]),
            dest: '{slot: check_slot(s), beat: lowest_beat(pad_need_i[s]), old_ctr: in_old_i[s]}
        };

    assign open_payload[s] = check_slot(s);

    assign mask_payload[s] = '{
            slot: check_slot(s),
            line_addr: slot_line,
            major: ctr_i[s].major,
            minor: ctr_i[s].minor
        };

    assign cache_payload[s] = '{write: in_tag_i[s], line: slot_line};

    assign ar_payload[s] = '{
            slot: check_slot(s),
            pass: 1'b0,
            id: req_i[s].id,
            addr: {slot_line, LINE_OFFSET_W'(0)},
            len: LINE_LEN,
            size: LINE_SIZE,
            burst: AXI_BURST_INCR,
            lock: 1'b0,
            cache: DATA_CACHE,
            prot: '0,
            qos: '0
        };

    assign job_payload[s] = '{line: slot_line, ctr: ctr_i[s], zero: zero_i[s]};

    always_comb begin
      if (req_i[s].kind == TRK_PASS) begin
        aw_payload[s] = '{
            slot: SLOT_W'(s),
            pass: 1'b1,
            id: req_i[s].id,
            addr: req_i[s].addr,
            len: req_i[s].len,
            size: req_i[s].size,
            burst: req_i[s].burst,
            lock: req_i[s].lock,
            cache: req_i[s].cache,
            prot: req_i[s].prot,
            qos: req_i[s].qos
        };
      end else begin
        aw_payload[s] = '{
            slot: SLOT_W'(s),
            pass: 1'b0,
            id: req_i[s].id,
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

    assign b_payload[s] = '{id: req_i[s].id, resp: resp_i[s]};
  end

  // Counter requests. The counter manager's ready comes late through the share, so the
  // register is refilled only when empty to keep it off the slots' state registers. A write needs
  // one lookup per line, which leaves the gap free.
  logic [SLOT_W-1:0] unused_ctr_slot;

  bm_trk_pick #(
      .NUM_SLOTS (SLOTS),
      .WIDTH     ($bits(ctr_req_t)),
      .LOAD_EMPTY(1'b1)
  ) u_ctr_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (1'b0),
      .req_i        (ctr_want_i),
      .payload_i    (ctr_payload),
      .take_o       (ctr_take_o),
      .out_valid_o  (wr_ctr_valid_o),
      .out_slot_o   (unused_ctr_slot),
      .out_payload_o(wr_ctr_req_o),
      .out_ready_i  (ctr_wr_ready_i)
  );

  // Pad requests
  logic [SLOT_W-1:0] unused_pad_slot;

  bm_trk_pick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(pad_req_t))
  ) u_pad_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (cfg_i.fail_held),
      .req_i        (pad_want_i),
      .payload_i    (pad_payload),
      .take_o       (pad_take_o),
      .out_valid_o  (wr_pad_valid_o),
      .out_slot_o   (unused_pad_slot),
      .out_payload_o(wr_pad_req_o),
      .out_ready_i  (pad_wr_ready_i)
  );

  // Check opens and masks
  logic [SLOT_W-1:0] unused_open_slot;
  logic [SLOT_W-1:0] unused_mask_slot;

  bm_trk_pick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(chk_slot_t))
  ) u_open_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (1'b0),
      .req_i        (open_want_i),
      .payload_i    (open_payload),
      .take_o       (open_take_o),
      .out_valid_o  (wr_mac_open_valid_o),
      .out_slot_o   (unused_open_slot),
      .out_payload_o(wr_mac_open_slot_o),
      .out_ready_i  (mac_wr_open_ready_i)
  );

  bm_trk_pick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(mac_chk_req_t))
  ) u_mask_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (cfg_i.fail_held),
      .req_i        (mask_want_i),
      .payload_i    (mask_payload),
      .take_o       (mask_take_o),
      .out_valid_o  (wr_mac_mask_valid_o),
      .out_slot_o   (unused_mask_slot),
      .out_payload_o(wr_mac_mask_o),
      .out_ready_i  (mac_wr_mask_ready_i)
  );

  // Old-line reads. Their ready follows the read side's AR offer, so the register is refilled
  // only when empty to keep the read arbitration off the slots' state registers. The fail bit
  // hides a waiting read at once and drops it, so none reaches the AR output register after the
  // first fail cycle.
  logic [SLOT_W-1:0] unused_ar_slot;
  logic ar_pick_valid;

  bm_trk_pick #(
      .NUM_SLOTS (SLOTS),
      .WIDTH     ($bits(dn_ar_t)),
      .LOAD_EMPTY(1'b1)
  ) u_ar_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (cfg_i.fail),
      .req_i        (ar_want_i),
      .payload_i    (ar_payload),
      .take_o       (ar_take_o),
      .out_valid_o  (ar_pick_valid),
      .out_slot_o   (unused_ar_slot),
      .out_payload_o(wr_mem_ar_o),
      .out_ready_i  (mem_wr_ar_ready_i)
  );

  assign wr_mem_ar_valid_o = ar_pick_valid && !cfg_i.fail;

  // Downstream AWs. The memory port takes no protected AW in the fail state, and the register
  // drops one that waits then. Pass-through AWs go on.
  logic [SLOT_W-1:0] aw_out_slot;

  bm_trk_pick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(dn_aw_t))
  ) u_aw_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (cfg_i.fail && trk_mem_aw_valid_o && !trk_mem_aw_o.pass),
      .req_i        (aw_want_i),
      .payload_i    (aw_payload),
      .take_o       (aw_take_o),
      .out_valid_o  (trk_mem_aw_valid_o),
      .out_slot_o   (aw_out_slot),
      .out_payload_o(trk_mem_aw_o),
      .out_ready_i  (mem_trk_aw_ready_i)
  );

  assign aw_fire_o = {SLOTS{trk_mem_aw_valid_o && mem_trk_aw_ready_i}} & (SLOTS'(1) << aw_out_slot);

  // Upstream B
  logic [SLOT_W-1:0] unused_b_slot;
  wr_b_rsp_t b_out;

  bm_trk_pick #(
      .NUM_SLOTS    (SLOTS),
      .WIDTH        ($bits(wr_b_rsp_t)),
      .RESET_PAYLOAD(1'b1)
  ) u_b_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (1'b0),
      .req_i        (b_want_i),
      .payload_i    (b_payload),
      .take_o       (b_take_o),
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
  wr_tag_access_t tag_pick;
  logic tag_pick_ready;
  logic tag_out_load;
  logic tag_out_valid_q;
  meta_req_t tag_out_q;
  tag_t stored_tag;
  line_addr_t region_mask;

  bm_trk_pick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(wr_tag_access_t))
  ) u_cache_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (1'b0),
      .req_i        (cache_want_i),
      .payload_i    (cache_payload),
      .take_o       (cache_take_o),
      .out_valid_o  (tag_pick_valid),
      .out_slot_o   (tag_pick_slot),
      .out_payload_o(tag_pick),
      .out_ready_i  (tag_pick_ready)
  );

  assign tag_pick_ready = !tag_out_valid_q || cache_wr_req_ready_i;
  assign tag_out_load = tag_pick_valid && tag_pick_ready;

  // The region base is aligned to the region size, so the region offset of a line is its low
  // bits and needs no subtraction.
  assign region_mask = cfg_i.region_line_mask;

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

  // A MAC-line read can come before any tag has been read out of the store, so its data is zero
  always_comb begin
    wr_cache_req_o = tag_out_q;
    wr_cache_req_o.wdata = (tag_out_q.op == META_OP_WRITE) ? {stored_tag, stored_tag} : '0;
  end

  // Stored tags of old lines go to the check
  logic tag_read_hit;
  logic tag_valid_q;
  chk_slot_t tag_slot_q;
  tag_t tag_q;
  logic tag_half;

  assign tag_read_hit = (|(cache_hit_i & in_old_i)) && !cache_wr_rsp_i.err;
  assign tag_half = upper_half[cache_wr_rsp_i.tag[SLOT_W-1:0]];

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
  wr_job_t job;
  logic job_ready;

  bm_trk_pick #(
      .NUM_SLOTS(SLOTS),
      .WIDTH    ($bits(wr_job_t))
  ) u_job_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (1'b0),
      .req_i        (job_want_i),
      .payload_i    (job_payload),
      .take_o       (job_take_o),
      .out_valid_o  (job_valid),
      .out_slot_o   (job_slot),
      .out_payload_o(job),
      .out_ready_i  (job_ready)
  );

  bm_trk_wdata u_wdata (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_fail_i        (cfg_i.fail),
      .wipe_valid_i      (wipe_valid_i),
      .wipe_row_i        (wipe_row_i),
      .wr_alloc_valid_i  (wr_alloc_valid_i),
      .wr_alloc_slot_i   (wr_alloc_slot_i),
      .wr_alloc_req_i    (wr_alloc_req_i),
      .s_axi_wvalid_i    (s_axi_wvalid_i),
      .s_axi_wready_o    (s_axi_wready_o),
      .s_axi_wdata_i     (s_axi_wdata_i),
      .s_axi_wstrb_i     (s_axi_wstrb_i),
      .s_axi_wlast_i     (s_axi_wlast_i),
      .w_done_o          (w_done_o),
      .row_full_o        (row_full_o),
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
      .job_done_valid_o  (job_done_valid_o),
      .job_done_slot_o   (job_done_slot_o),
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


  logic unused_service_signals;
  assign unused_service_signals = ^{
    unused_ctr_slot,
    unused_pad_slot,
    unused_open_slot,
    unused_mask_slot,
    unused_ar_slot,
    unused_b_slot,
    cfg_i,
    cache_wr_rsp_i.miss,
    cache_wr_rsp_i.outstanding
  };

endmodule
