// Upstream AR and AW intake of the request tracker. Every accepted request is classified
// (protected, pass-through or refused), given the lowest free tracker of its side and handed
// over with its same-line dependency vector in the cycle of its handshake, so a read without
// a dependency can reach the memory port in that cycle. We also keep the youngest read of each
// ID for response order.
module bm_trk_intake
  import bm_pkg::*;
  import bm_trk_pkg::*;
#(
    parameter int unsigned NUM_READ_TRACKERS = 32
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                s_axi_awvalid_i,
    output logic                                s_axi_awready_o,
    input  logic       [            S_ID_W-1:0] s_axi_awid_i,
    input  logic       [        AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic       [         AXI_LEN_W-1:0] s_axi_awlen_i,
    input  logic       [        AXI_SIZE_W-1:0] s_axi_awsize_i,
    input  logic       [                   1:0] s_axi_awburst_i,
    input  logic                                s_axi_awlock_i,
    input  logic       [                   3:0] s_axi_awcache_i,
    input  logic       [                   2:0] s_axi_awprot_i,
    input  logic       [                   3:0] s_axi_awqos_i,
    input  logic                                s_axi_arvalid_i,
    output logic                                s_axi_arready_o,
    input  logic       [            S_ID_W-1:0] s_axi_arid_i,
    input  logic       [        AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic       [         AXI_LEN_W-1:0] s_axi_arlen_i,
    input  logic       [        AXI_SIZE_W-1:0] s_axi_arsize_i,
    input  logic       [                   1:0] s_axi_arburst_i,
    input  logic                                s_axi_arlock_i,
    input  logic       [                   3:0] s_axi_arcache_i,
    input  logic       [                   2:0] s_axi_arprot_i,
    input  logic       [                   3:0] s_axi_arqos_i,
    input  trk_cfg_t                            cfg_i,
    input  logic                                ctrl_trk_accept_i,
    // tracker state of both sides
    input  logic       [ MAX_READ_TRACKERS-1:0] rd_free_i,
    input  line_addr_t [ MAX_READ_TRACKERS-1:0] rd_active_line_i,
    input  logic       [ MAX_READ_TRACKERS-1:0] rd_pending_i,
    input  logic       [NUM_WRITE_TRACKERS-1:0] wr_free_i,
    input  line_addr_t [NUM_WRITE_TRACKERS-1:0] wr_active_line_i,
    input  logic       [NUM_WRITE_TRACKERS-1:0] wr_pending_i,
    input  logic       [ MAX_READ_TRACKERS-1:0] rd_release_i,
    input  logic       [NUM_WRITE_TRACKERS-1:0] wr_done_i,
    // a read has sent its last beat upstream
    input  logic                                rd_done_valid_i,
    input  logic       [       READ_SLOT_W-1:0] rd_done_slot_i,
    input  logic       [            S_ID_W-1:0] rd_done_id_i,
    // allocation
    output logic                                rd_alloc_valid_o,
    output logic       [       READ_SLOT_W-1:0] rd_alloc_slot_o,
    output trk_req_t                            rd_alloc_req_o,
    output trk_dep_t                            rd_alloc_dep_o,
    output logic                                rd_alloc_pred_valid_o,
    output logic       [       READ_SLOT_W-1:0] rd_alloc_pred_slot_o,
    output logic                                wr_alloc_valid_o,
    output logic       [      WRITE_SLOT_W-1:0] wr_alloc_slot_o,
    output trk_req_t                            wr_alloc_req_o,
    output trk_dep_t                            wr_alloc_dep_o,
    // some register of the intake loads in this cycle
    output logic                                intake_load_o
);

  localparam int unsigned NUM_IDS = 2 ** S_ID_W;
  localparam logic [MAX_READ_TRACKERS-1:0] READ_SLOTS_BUILT = {
    {(MAX_READ_TRACKERS - NUM_READ_TRACKERS) {1'b0}}, {NUM_READ_TRACKERS{1'b1}}
  };

  // Region decode. A request accepted in the first fail cycle is still classified in the old
  // mode, and the trackers then answer it as a request in flight at the fail.

  function automatic trk_kind_e classify(logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
                                         logic [AXI_SIZE_W-1:0] size, logic [1:0] burst);
    logic in_region;
    logic in_meta;
    line_addr_t line;
    line = addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    in_region = ((addr ^ cfg_i.region_base) & cfg_i.region_mask) == '0;
    in_meta = (line >= cfg_i.meta_base_line) && (line < cfg_i.meta_end_line);
    if (cfg_i.fail_held) begin
      return in_region ? TRK_REFUSED : TRK_PASS;
    end
    if (!cfg_i.protect) begin
      return TRK_PASS;
    end
    if (in_meta) begin
      return TRK_REFUSED;
    end
    if (in_region) begin
      return burst_in_line(addr[LINE_OFFSET_W-1:0], len, size, burst) ? TRK_PROTECTED : TRK_REFUSED;
    end
    return TRK_PASS;
  endfunction

  // Request capture

  trk_req_t   ar_req;
  trk_req_t   aw_req;
  line_addr_t ar_line;
  line_addr_t aw_line;

  always_comb begin
    ar_req.id = s_axi_arid_i;
    ar_req.addr = s_axi_araddr_i;
    ar_req.len = s_axi_arlen_i;
    ar_req.size = s_axi_arsize_i;
    ar_req.burst = axi_burst_e'(s_axi_arburst_i);
    ar_req.lock = s_axi_arlock_i;
    ar_req.cache = s_axi_arcache_i;
    ar_req.prot = s_axi_arprot_i;
    ar_req.qos = s_axi_arqos_i;
    ar_req.kind = classify(s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i);
    ar_req.beats = burst_beats(s_axi_araddr_i[LINE_OFFSET_W-1:0], s_axi_arlen_i, s_axi_arsize_i,
                               s_axi_arburst_i);

    aw_req.id = s_axi_awid_i;
    aw_req.addr = s_axi_awaddr_i;
    aw_req.len = s_axi_awlen_i;
    aw_req.size = s_axi_awsize_i;
    aw_req.burst = axi_burst_e'(s_axi_awburst_i);
    aw_req.lock = s_axi_awlock_i;
    aw_req.cache = s_axi_awcache_i;
    aw_req.prot = s_axi_awprot_i;
    aw_req.qos = s_axi_awqos_i;
    aw_req.kind = classify(s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i);
    aw_req.beats = burst_beats(s_axi_awaddr_i[LINE_OFFSET_W-1:0], s_axi_awlen_i, s_axi_awsize_i,
                               s_axi_awburst_i);
  end

  assign ar_line = s_axi_araddr_i[AXI_ADDR_W-1:LINE_OFFSET_W];
  assign aw_line = s_axi_awaddr_i[AXI_ADDR_W-1:LINE_OFFSET_W];

  // Free tracker choice

  logic [MAX_READ_TRACKERS-1:0] rd_usable;
  logic [READ_SLOT_W-1:0] rd_slot;
  logic [MAX_READ_TRACKERS-1:0] rd_take;
  logic [WRITE_SLOT_W-1:0] wr_slot;
  logic [NUM_WRITE_TRACKERS-1:0] wr_take;
  logic arready_q;
  logic awready_q;
  logic arready_next;
  logic awready_next;
  logic ready_load;
  logic ar_fire;
  logic aw_fire;

  assign rd_usable = rd_free_i & READ_SLOTS_BUILT;

  always_comb begin
    rd_slot = '0;
    for (int s = MAX_READ_TRACKERS - 1; s >= 0; s--) begin
      if (rd_usable[s]) rd_slot = READ_SLOT_W'(s);
    end
    wr_slot = '0;
    for (int w = NUM_WRITE_TRACKERS - 1; w >= 0; w--) begin
      if (wr_free_i[w]) wr_slot = WRITE_SLOT_W'(w);
    end
  end

  assign ar_fire = s_axi_arvalid_i && arready_q;
  assign aw_fire = s_axi_awvalid_i && awready_q;
  assign rd_take = ar_fire ? (MAX_READ_TRACKERS'(1) << rd_slot) : '0;
  assign wr_take = aw_fire ? (NUM_WRITE_TRACKERS'(1) << wr_slot) : '0;

  // Registered ready: a tracker stays free for the next cycle. Frees of this cycle only count
  // from the next one on. The ready flops load only on a change, and that change also opens the
  // unit clock gate, so a new accept still reaches them while the unit idles.
  assign arready_next = ctrl_trk_accept_i && |(rd_usable & ~rd_take);
  assign awready_next = ctrl_trk_accept_i && |(wr_free_i & ~wr_take);
  assign ready_load = (arready_next != arready_q) || (awready_next != awready_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_q <= 1'b0;
      awready_q <= 1'b0;
    end else if (ready_load) begin
      arready_q <= arready_next;
      awready_q <= awready_next;
    end
  end

  assign s_axi_arready_o = arready_q;
  assign s_axi_awready_o = awready_q;

  // Same-line dependencies

  logic [ MAX_READ_TRACKERS-1:0] rd_same_line;
  logic [NUM_WRITE_TRACKERS-1:0] wr_same_line_ar;
  logic [NUM_WRITE_TRACKERS-1:0] wr_same_line_aw;
  logic [NUM_WRITE_TRACKERS-1:0] ar_on_new_write;

  for (genvar s = 0; s < MAX_READ_TRACKERS; s++) begin : g_rd_line
    assign rd_same_line[s] = rd_pending_i[s] && !rd_release_i[s] && (rd_active_line_i[s] == aw_line);
  end

  for (genvar w = 0; w < NUM_WRITE_TRACKERS; w++) begin : g_wr_line
    assign wr_same_line_ar[w] = wr_pending_i[w] && !wr_done_i[w] && (wr_active_line_i[w] == ar_line);
    assign wr_same_line_aw[w] = wr_pending_i[w] && !wr_done_i[w] && (wr_active_line_i[w] == aw_line);
  end

  // AR and AW in one cycle on one line: the write goes first
  assign ar_on_new_write = (aw_req.kind == TRK_PROTECTED) && (aw_line == ar_line) ? wr_take : '0;

  assign rd_alloc_valid_o = ar_fire;
  assign rd_alloc_slot_o = rd_slot;
  assign rd_alloc_req_o = ar_req;
  assign rd_alloc_dep_o = (ar_req.kind == TRK_PROTECTED) ?
      {wr_same_line_ar | ar_on_new_write, {MAX_READ_TRACKERS{1'b0}}} : '0;

  assign wr_alloc_valid_o = aw_fire;
  assign wr_alloc_slot_o = wr_slot;
  assign wr_alloc_req_o = aw_req;
  assign wr_alloc_dep_o = (aw_req.kind == TRK_PROTECTED) ? {wr_same_line_aw, rd_same_line} : '0;

  // Youngest read of each ID

  logic [NUM_IDS-1:0] tail_valid_q;
  logic [READ_SLOT_W-1:0] tail_slot_q[NUM_IDS];
  logic tail_done;

  assign tail_done = rd_done_valid_i && tail_valid_q[rd_done_id_i]
      && (tail_slot_q[rd_done_id_i] == rd_done_slot_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= '0;
    end else if (ar_fire || tail_done) begin
      if (tail_done) tail_valid_q[rd_done_id_i] <= 1'b0;
      if (ar_fire) tail_valid_q[s_axi_arid_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      tail_slot_q[s_axi_arid_i] <= rd_slot;
    end
  end

  assign rd_alloc_pred_valid_o = tail_valid_q[s_axi_arid_i]
      && !(tail_done && (rd_done_id_i == s_axi_arid_i));
  assign rd_alloc_pred_slot_o = tail_slot_q[s_axi_arid_i];

  // The unit's clock wake leaves out handshakes and read completions, which come with a valid
  // input or a busy read tracker anyway. A completion would put the whole R path on the wake.
  assign intake_load_o = ready_load;

  logic unused_intake;
  assign unused_intake = ^{cfg_i.fail, cfg_i.region_line_mask, cfg_i.mac_base_line};

endmodule
