// Requests of the read trackers to the counter manager, the cache, the pad engine and the MAC engine
module bm_trk_read_service
  import bm_pkg::*;
  import bm_trk_pkg::*;
#(
    parameter int unsigned NUM_READ_TRACKERS = 32
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  trk_cfg_t                             cfg_i,
    // tracker view
    input  logic                                 rd_alloc_valid_i,
    input  logic         [      READ_SLOT_W-1:0] rd_alloc_slot_i,
    input  trk_kind_e                            rd_alloc_kind_i,
    input  line_addr_t   [NUM_READ_TRACKERS-1:0] line_i,
    input  line_ctr_t    [NUM_READ_TRACKERS-1:0] ctr_i,
    input  beat_mask_t   [NUM_READ_TRACKERS-1:0] pad_todo_i,
    input  logic         [NUM_READ_TRACKERS-1:0] ctr_want_i,
    input  logic         [NUM_READ_TRACKERS-1:0] tag_want_i,
    input  logic         [NUM_READ_TRACKERS-1:0] mask_want_i,
    input  logic         [NUM_READ_TRACKERS-1:0] pad_want_i,
    input  logic         [NUM_READ_TRACKERS-1:0] open_want_i,
    input  logic                                 tag_keep_i,
    output logic         [NUM_READ_TRACKERS-1:0] ctr_take_o,
    output logic         [NUM_READ_TRACKERS-1:0] tag_take_o,
    output logic         [NUM_READ_TRACKERS-1:0] mask_take_o,
    output logic         [NUM_READ_TRACKERS-1:0] mask_sent_o,
    output logic         [NUM_READ_TRACKERS-1:0] pad_take_o,
    output logic         [NUM_READ_TRACKERS-1:0] tag_sent_o,
    output logic         [NUM_READ_TRACKERS-1:0] open_sent_o,
    // counter manager
    output logic                                 rd_ctr_valid_o,
    output ctr_req_t                             rd_ctr_req_o,
    input  logic                                 rd_ctr_ready_i,
    // pad engine
    output logic                                 rd_pad_valid_o,
    output pad_req_t                             rd_pad_req_o,
    input  logic                                 rd_pad_ready_i,
    // MAC engine
    output logic                                 rd_mac_open_valid_o,
    output chk_slot_t                            rd_mac_open_slot_o,
    output logic                                 rd_mac_mask_valid_o,
    output mac_chk_req_t                         rd_mac_mask_o,
    input  logic                                 rd_mac_mask_ready_i,
    output logic                                 rd_mac_tag_valid_o,
    output chk_slot_t                            rd_mac_tag_slot_o,
    output tag_t                                 rd_mac_tag_o,
    // metadata cache, tag reads
    output logic                                 rd_cache_req_valid_o,
    output meta_req_t                            rd_cache_req_o,
    input  logic                                 rd_cache_req_ready_i,
    input  meta_rsp_t                            cache_rd_rsp_i
);

  localparam int unsigned N = NUM_READ_TRACKERS;
  localparam int unsigned INDEX_W = $clog2(N);

  function automatic logic [N-1:0] slot_select(logic valid, chk_slot_t slot);
    logic [N-1:0] select;
    for (int s = 0; s < N; s++) begin
      select[s] = valid && (slot == CHK_SLOT_W'(s));
    end
    return select;
  endfunction

  // Counter lookups

  ctr_req_t [N-1:0] ctr_payload;
  logic [INDEX_W-1:0] unused_ctr_slot;

  for (genvar s = 0; s < N; s++) begin : g_ctr_payload
    assign ctr_payload[s] = '{op: CTR_OP_LOOKUP, slot: CHK_SLOT_W'(s), line_addr: line_i[s]};
  end

  bm_trk_pick #(
      .NUM_SLOTS(N),
      .WIDTH    ($bits(ctr_req_t))
  ) u_ctr_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (1'b0),
      .req_i        (ctr_want_i),
      .payload_i    (ctr_payload),
      .take_o       (ctr_take_o),
      .out_valid_o  (rd_ctr_valid_o),
      .out_slot_o   (unused_ctr_slot),
      .out_payload_o(rd_ctr_req_o),
      .out_ready_i  (rd_ctr_ready_i)
  );

  // Stored-tag reads from the MAC line

  logic [INDEX_W-1:0] tag_pick_slot;
  line_addr_t tag_pick_line;
  line_addr_t region_mask;

  bm_trk_pick #(
      .NUM_SLOTS(N),
      .WIDTH    ($bits(line_addr_t))
  ) u_tag_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (1'b0),
      .req_i        (tag_want_i),
      .payload_i    (line_i),
      .take_o       (tag_take_o),
      .out_valid_o  (rd_cache_req_valid_o),
      .out_slot_o   (tag_pick_slot),
      .out_payload_o(tag_pick_line),
      .out_ready_i  (rd_cache_req_ready_i)
  );

  // The region is aligned to its size, so the offset of a line is a mask of its address. The
  // MAC-line add sits behind the pick register, off the arbitration path. The tag of line L is
  // half L[0] of word L[2:1] of its MAC line.
  assign region_mask = cfg_i.region_line_mask;

  always_comb begin
    rd_cache_req_o.op = META_OP_READ;
    rd_cache_req_o.cls = META_CLASS_MAC;
    rd_cache_req_o.line_addr = cfg_i.mac_base_line +
        ((tag_pick_line & region_mask) >> $clog2(TAGS_PER_MAC_LINE));
    rd_cache_req_o.word = tag_pick_line[2:1];
    rd_cache_req_o.wmask = '0;
    rd_cache_req_o.wdata = '0;
    rd_cache_req_o.tag = META_TAG_W'(tag_pick_slot);
  end

  // The stored tag goes to the MAC engine exactly one cycle after the cache answers

  logic [INDEX_W-1:0] tag_rsp_index;
  logic tag_fwd_valid_q;
  chk_slot_t tag_fwd_slot_q;
  tag_t tag_fwd_q;

  assign tag_rsp_index = cache_rd_rsp_i.tag[INDEX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_fwd_valid_q <= 1'b0;
    end else if (tag_fwd_valid_q || tag_keep_i) begin
      tag_fwd_valid_q <= tag_keep_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_keep_i) begin
      tag_fwd_slot_q <= CHK_SLOT_W'(tag_rsp_index);
      tag_fwd_q <= line_i[tag_rsp_index][0] ? cache_rd_rsp_i.rdata[2*TAG_W-1:TAG_W]
                                            : cache_rd_rsp_i.rdata[TAG_W-1:0];
    end
  end

  assign rd_mac_tag_valid_o = tag_fwd_valid_q;
  assign rd_mac_tag_slot_o = tag_fwd_slot_q;
  assign rd_mac_tag_o = tag_fwd_q;
  assign tag_sent_o = slot_select(tag_fwd_valid_q, tag_fwd_slot_q);

  // Check opening, one cycle after allocation. A read that starts over opens its check again
  // through the pick, in a cycle without an allocation open.

  logic open_valid_q;
  chk_slot_t open_slot_q;
  logic reopen_valid;
  logic [INDEX_W-1:0] reopen_slot;
  logic [N-1:0] unused_reopen_take;
  logic [INDEX_W-1:0] unused_reopen_slot;
  logic [N-1:0][INDEX_W-1:0] reopen_payload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
    end else if (open_valid_q || rd_alloc_valid_i) begin
      open_valid_q <= rd_alloc_valid_i && (rd_alloc_kind_i == TRK_PROTECTED);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_alloc_valid_i) begin
      open_slot_q <= CHK_SLOT_W'(rd_alloc_slot_i);
    end
  end

  for (genvar s = 0; s < N; s++) begin : g_reopen_payload
    assign reopen_payload[s] = INDEX_W'(s);
  end

  bm_trk_pick #(
      .NUM_SLOTS(N),
      .WIDTH    (INDEX_W)
  ) u_reopen_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (1'b0),
      .req_i        (open_want_i),
      .payload_i    (reopen_payload),
      .take_o       (unused_reopen_take),
      .out_valid_o  (reopen_valid),
      .out_slot_o   (unused_reopen_slot),
      .out_payload_o(reopen_slot),
      .out_ready_i  (!open_valid_q)
  );

  assign rd_mac_open_valid_o = open_valid_q || reopen_valid;
  assign rd_mac_open_slot_o = open_valid_q ? open_slot_q : CHK_SLOT_W'(reopen_slot);
  assign open_sent_o = slot_select(reopen_valid && !open_valid_q, CHK_SLOT_W'(reopen_slot));

  // Tag masks

  mac_chk_req_t [N-1:0] mask_payload;
  logic [INDEX_W-1:0] unused_mask_slot;

  for (genvar s = 0; s < N; s++) begin : g_mask_payload
    assign mask_payload[s] = '{
            slot: CHK_SLOT_W'(s),
            line_addr: line_i[s],
            major: ctr_i[s].major,
            minor: ctr_i[s].minor
        };
  end

  bm_trk_pick #(
      .NUM_SLOTS(N),
      .WIDTH    ($bits(mac_chk_req_t))
  ) u_mask_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (cfg_i.fail_held),
      .req_i        (mask_want_i),
      .payload_i    (mask_payload),
      .take_o       (mask_take_o),
      .out_valid_o  (rd_mac_mask_valid_o),
      .out_slot_o   (unused_mask_slot),
      .out_payload_o(rd_mac_mask_o),
      .out_ready_i  (rd_mac_mask_ready_i)
  );

  assign mask_sent_o = slot_select(rd_mac_mask_valid_o && rd_mac_mask_ready_i, rd_mac_mask_o.slot);

  // Pads, lowest beat first

  pad_req_t [N-1:0] pad_payload;
  logic [INDEX_W-1:0] unused_pad_slot;

  for (genvar s = 0; s < N; s++) begin : g_pad_payload
    assign pad_payload[s] = '{
            line_addr: line_i[s],
            major: ctr_i[s].major,
            minor: ctr_i[s].minor,
            block: lowest_beat(pad_todo_i[s]),
            dest: '{slot: CHK_SLOT_W'(s), beat: lowest_beat(pad_todo_i[s]), old_ctr: 1'b0}
        };
  end

  bm_trk_pick #(
      .NUM_SLOTS(N),
      .WIDTH    ($bits(pad_req_t))
  ) u_pad_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (cfg_i.fail_held),
      .req_i        (pad_want_i),
      .payload_i    (pad_payload),
      .take_o       (pad_take_o),
      .out_valid_o  (rd_pad_valid_o),
      .out_slot_o   (unused_pad_slot),
      .out_payload_o(rd_pad_req_o),
      .out_ready_i  (rd_pad_ready_i)
  );

  logic unused_service;
  assign unused_service = ^{
    unused_ctr_slot,
    unused_mask_slot,
    unused_pad_slot,
    unused_reopen_take,
    unused_reopen_slot,
    cfg_i.fail,
    cfg_i.protect,
    cfg_i.region_base,
    cfg_i.region_mask,
    cfg_i.meta_base_line,
    cfg_i.meta_end_line,
    cache_rd_rsp_i.err,
    cache_rd_rsp_i.miss,
    cache_rd_rsp_i.outstanding
  };

endmodule
