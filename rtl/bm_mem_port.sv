// Downstream AXI master shared by the request tracker and the engine's own sources. The tracker's
// AR output register drives m_axi AR directly whenever the port's own AR register is empty, and the
// engine reads go through that register, loaded in any cycle that leaves no tracker read waiting.
// R and B of upstream traffic are steered to their tracker slot through per-ID queues, engine
// responses by the source and index held in the ID, and W beats leave in downstream AW order, kept
// in a small FIFO of AW owners. In the fail state no protected tracker read or write that is not
// yet on m_axi gets there.
module bm_mem_port
  import bm_pkg::*;
#(
    parameter int unsigned NUM_READ_TRACKERS = 32
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        ctrl_fail_i,
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic     [      M_ID_W-1:0] m_axi_awid_o,
    output logic     [  AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic     [   AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic     [  AXI_SIZE_W-1:0] m_axi_awsize_o,
    output logic     [             1:0] m_axi_awburst_o,
    output logic                        m_axi_awlock_o,
    output logic     [             3:0] m_axi_awcache_o,
    output logic     [             2:0] m_axi_awprot_o,
    output logic     [             3:0] m_axi_awqos_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    output logic     [  AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic     [  AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    input  logic     [      M_ID_W-1:0] m_axi_bid_i,
    input  logic     [             1:0] m_axi_bresp_i,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    output logic     [      M_ID_W-1:0] m_axi_arid_o,
    output logic     [  AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic     [   AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic     [  AXI_SIZE_W-1:0] m_axi_arsize_o,
    output logic     [             1:0] m_axi_arburst_o,
    output logic                        m_axi_arlock_o,
    output logic     [             3:0] m_axi_arcache_o,
    output logic     [             2:0] m_axi_arprot_o,
    output logic     [             3:0] m_axi_arqos_o,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o,
    input  logic     [      M_ID_W-1:0] m_axi_rid_i,
    input  logic     [  AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic     [             1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    input  logic                        trk_mem_ar_valid_i,
    input  dn_ar_t                      trk_mem_ar_i,
    output logic                        mem_trk_ar_ready_o,
    output logic                        mem_trk_ar_shown_o,
    output logic                        mem_data_r_valid_o,
    output dn_r_t                       mem_data_r_o,
    input  logic                        trk_mem_pass_rready_i,
    input  logic                        trk_mem_aw_valid_i,
    input  dn_aw_t                      trk_mem_aw_i,
    output logic                        mem_trk_aw_ready_o,
    input  logic                        trk_mem_w_valid_i,
    input  dn_w_t                       trk_mem_w_i,
    output logic                        mem_trk_w_ready_o,
    output logic                        mem_trk_b_valid_o,
    output dn_b_t                       mem_trk_b_o,
    input  logic     [NUM_ENG_SRCS-1:0] eng_mem_ar_valid_i,
    input  eng_cmd_t                    eng_mem_ar_i         [NUM_ENG_SRCS],
    output logic     [NUM_ENG_SRCS-1:0] mem_eng_ar_ready_o,
    output logic     [NUM_ENG_SRCS-1:0] mem_eng_r_valid_o,
    output eng_r_t                      mem_eng_r_o,
    input  logic     [NUM_ENG_SRCS-1:0] eng_mem_aw_valid_i,
    input  eng_cmd_t                    eng_mem_aw_i         [NUM_ENG_SRCS],
    output logic     [NUM_ENG_SRCS-1:0] mem_eng_aw_ready_o,
    input  logic     [NUM_ENG_SRCS-1:0] eng_mem_w_valid_i,
    input  eng_w_t                      eng_mem_w_i          [NUM_ENG_SRCS],
    output logic     [NUM_ENG_SRCS-1:0] mem_eng_w_ready_o,
    output logic     [NUM_ENG_SRCS-1:0] mem_eng_b_valid_o,
    output eng_b_t                      mem_eng_b_o,
    input  logic                        mac_mem_rready_hold_i,
    output logic                        mem_ctrl_eng_idle_o
);

  localparam int unsigned NUM_IDS = 2 ** S_ID_W;
  localparam int unsigned READ_SLOTS = NUM_READ_TRACKERS + NUM_WRITE_TRACKERS;
  localparam int unsigned READ_INDEX_W = $clog2(READ_SLOTS);
  localparam int unsigned WRITE_INDEX_W = $clog2(NUM_WRITE_TRACKERS);
  localparam int unsigned ENG_SRC_W = M_ID_W - 1 - ENG_INDEX_W;
  localparam int unsigned ENG_SRC_INDEX_W = $clog2(NUM_ENG_SRCS);
  localparam int unsigned ENG_PER_SRC = 2 ** ENG_INDEX_W;
  localparam int unsigned ENG_OUT_MAX = NUM_ENG_SRCS * ENG_PER_SRC;
  localparam int unsigned ENG_OUT_W = $clog2(ENG_OUT_MAX + 1);
  localparam int unsigned READ_OUT_W = $clog2(READ_SLOTS + ENG_OUT_MAX + 1);
  localparam int unsigned WRITE_OUT_W = $clog2(NUM_WRITE_TRACKERS + ENG_OUT_MAX + 1);
  localparam int unsigned NUM_WRITERS = NUM_ENG_SRCS + 1;
  localparam int unsigned WRITER_W = $clog2(NUM_WRITERS);
  localparam int unsigned W_ORDER_DEPTH = 4;

  // Engine traffic always moves whole lines as one INCR burst of four 16-byte beats. Metadata
  // writes are issued non-bufferable so that B only comes back from the memory itself.
  localparam logic [AXI_LEN_W-1:0] ENG_LEN = AXI_LEN_W'(BEATS_PER_LINE - 1);
  localparam logic [AXI_SIZE_W-1:0] ENG_SIZE = AXI_SIZE_W'($clog2(AXI_STRB_W));
  localparam logic [3:0] ENG_CACHE = 4'b0010;
  localparam logic [2:0] ENG_PROT = 3'b000;

  typedef struct packed {
    logic [M_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_SIZE_W-1:0] size;
    axi_burst_e burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_cmd_t;

  // Read trackers and the write trackers' old-line reads share one dense slot index
  function automatic logic [READ_INDEX_W-1:0] read_index_of(chk_slot_t slot);
    if (slot >= CHK_SLOT_W'(CHK_SLOT_WRITE_BASE)) begin
      return READ_INDEX_W'(NUM_READ_TRACKERS) + READ_INDEX_W'(slot[WRITE_SLOT_W-1:0]);
    end
    return READ_INDEX_W'(slot);
  endfunction

  function automatic chk_slot_t read_slot_of(logic [READ_INDEX_W-1:0] index);
    if (index >= READ_INDEX_W'(NUM_READ_TRACKERS)) begin
      return CHK_SLOT_W'(CHK_SLOT_WRITE_BASE) + CHK_SLOT_W'(index - READ_INDEX_W'(NUM_READ_TRACKERS));
    end
    return CHK_SLOT_W'(index);
  endfunction

  function automatic axi_cmd_t engine_cmd(logic [ENG_SRC_INDEX_W-1:0] source, eng_cmd_t cmd);
    axi_cmd_t result;
    result.id = {1'b1, ENG_SRC_W'(source), cmd.index};
    result.addr = {cmd.line_addr, LINE_OFFSET_W'(0)};
    result.len = ENG_LEN;
    result.size = ENG_SIZE;
    result.burst = AXI_BURST_INCR;
    result.lock = 1'b0;
    result.cache = ENG_CACHE;
    result.prot = ENG_PROT;
    result.qos = '0;
    return result;
  endfunction

  // Unit clock gate

  logic clock_enable;
  logic clk_gated;

  bm_clock_gate u_clock_gate (
      .clk_i        (clk_i),
      .enable_i     (clock_enable),
      .test_enable_i(1'b0),
      .clk_o        (clk_gated)
  );

  // AR channel

  logic eng_ar_arb_valid;
  logic [NUM_ENG_SRCS-1:0] eng_ar_grant;
  logic [ENG_SRC_INDEX_W-1:0] eng_ar_grant_index;
  logic eng_ar_accept;
  logic eng_ar_direct;
  logic eng_ar_stage_load;
  logic eng_ar_stage_valid_q;
  axi_cmd_t eng_ar_stage_cmd_q;

  logic ar_free;
  logic trk_ar_waiting;
  logic ar_take_trk;
  logic ar_drop_trk;
  logic ar_take_eng;
  logic ar_fire;
  logic m_axi_ar_fire;
  logic ar_valid_q;
  axi_cmd_t ar_cmd_q;
  axi_cmd_t trk_ar_cmd;
  axi_cmd_t eng_ar_cmd;

  // Engine read staging
  bm_rr_arb #(
      .NUM_REQS(NUM_ENG_SRCS)
  ) u_eng_ar_arb (
      .clk_i        (clk_gated),
      .rst_ni       (rst_ni),
      .req_i        (eng_mem_ar_valid_i),
      .advance_i    (eng_ar_accept),
      .grant_o      (eng_ar_grant),
      .grant_index_o(eng_ar_grant_index),
      .grant_valid_o(eng_ar_arb_valid)
  );

  assign eng_ar_accept = eng_ar_arb_valid && !eng_ar_stage_valid_q;
  assign eng_ar_direct = eng_ar_accept && ar_free && !trk_ar_waiting;
  assign eng_ar_stage_load = eng_ar_accept && !eng_ar_direct;
  assign mem_eng_ar_ready_o = eng_ar_grant & {NUM_ENG_SRCS{!eng_ar_stage_valid_q}};
  assign eng_ar_cmd = engine_cmd(eng_ar_grant_index, eng_mem_ar_i[eng_ar_grant_index]);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_ar_stage_valid_q <= 1'b0;
    end else if (eng_ar_stage_load || ar_take_eng) begin
      eng_ar_stage_valid_q <= eng_ar_stage_load;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (eng_ar_stage_load) begin
      eng_ar_stage_cmd_q <= eng_ar_cmd;
    end
  end

  assign trk_ar_cmd = '{
          id: M_ID_W'(trk_mem_ar_i.id),
          addr: trk_mem_ar_i.addr,
          len: trk_mem_ar_i.len,
          size: trk_mem_ar_i.size,
          burst: trk_mem_ar_i.burst,
          lock: trk_mem_ar_i.lock,
          cache: trk_mem_ar_i.cache,
          prot: trk_mem_ar_i.prot,
          qos: trk_mem_ar_i.qos
      };

  // The AR register holds engine reads only. While it is empty, m_axi AR shows the tracker's own
  // output register through one mux, so a tracker read costs no cycle here. An engine read is
  // loaded only when the bus is free in the next cycle, which keeps a shown tracker read stable.
  assign ar_take_trk = trk_mem_ar_valid_i && !ar_valid_q && m_axi_arready_i;
  assign mem_trk_ar_shown_o = !ar_valid_q;

  // A protected tracker read that m_axi does not show when the fail state begins is taken from
  // the tracker's register and dropped. A shown one stays until its handshake, and no new one
  // arrives in the fail state.
  assign ar_drop_trk = ctrl_fail_i && trk_mem_ar_valid_i && ar_valid_q && !trk_mem_ar_i.pass;
  assign mem_trk_ar_ready_o = (!ar_valid_q && m_axi_arready_i) || ar_drop_trk;
  assign ar_fire = ar_valid_q && m_axi_arready_i;
  assign m_axi_ar_fire = ar_fire || ar_take_trk;
  assign ar_free = ar_valid_q ? m_axi_arready_i : (!trk_mem_ar_valid_i || m_axi_arready_i);
  assign trk_ar_waiting = trk_mem_ar_valid_i && !ar_take_trk;
  // A staged engine read loads the AR register in any cycle in which the tracker is not left
  // waiting, and a tracker read that takes the bus never waits, so the two simply alternate.
  assign ar_take_eng = ar_free && eng_ar_stage_valid_q && !trk_ar_waiting;

  // AR register, reset in full so that the ID is known from the first cycle
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_take_eng || eng_ar_direct || ar_fire) begin
      ar_valid_q <= ar_take_eng || eng_ar_direct;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_cmd_q <= '0;
    end else if (ar_take_eng || eng_ar_direct) begin
      ar_cmd_q <= eng_ar_stage_valid_q ? eng_ar_stage_cmd_q : eng_ar_cmd;
    end
  end

  assign m_axi_arvalid_o = ar_valid_q || trk_mem_ar_valid_i;
  assign m_axi_arid_o = ar_valid_q ? ar_cmd_q.id : trk_ar_cmd.id;
  assign m_axi_araddr_o = ar_valid_q ? ar_cmd_q.addr : trk_ar_cmd.addr;
  assign m_axi_arlen_o = ar_valid_q ? ar_cmd_q.len : trk_ar_cmd.len;
  assign m_axi_arsize_o = ar_valid_q ? ar_cmd_q.size : trk_ar_cmd.size;
  assign m_axi_arburst_o = ar_valid_q ? ar_cmd_q.burst : trk_ar_cmd.burst;
  assign m_axi_arlock_o = ar_valid_q ? ar_cmd_q.lock : trk_ar_cmd.lock;
  assign m_axi_arcache_o = ar_valid_q ? ar_cmd_q.cache : trk_ar_cmd.cache;
  assign m_axi_arprot_o = ar_valid_q ? ar_cmd_q.prot : trk_ar_cmd.prot;
  assign m_axi_arqos_o = ar_valid_q ? ar_cmd_q.qos : trk_ar_cmd.qos;

  // R channel

  logic r_fire;
  logic r_engine;
  logic r_pass_beat;
  logic r_data_last;
  logic rd_head_valid;
  logic [READ_INDEX_W-1:0] rd_head_slot;
  logic rd_head_pass;
  logic [BEAT_W-1:0] r_beat_q;
  logic [READ_OUT_W-1:0] rd_outstanding_q;

  bm_id_queue #(
      .NUM_IDS  (NUM_IDS),
      .NUM_SLOTS(READ_SLOTS)
  ) u_rd_queue (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .push_i      (ar_take_trk),
      .push_id_i   (trk_mem_ar_i.id[S_ID_W-1:0]),
      .push_slot_i (read_index_of(trk_mem_ar_i.slot)),
      .push_flag_i (trk_mem_ar_i.pass),
      .lookup_id_i (m_axi_rid_i[S_ID_W-1:0]),
      .pop_i       (r_data_last),
      .head_valid_o(rd_head_valid),
      .head_slot_o (rd_head_slot),
      .head_flag_o (rd_head_pass)
  );

  assign r_engine = m_axi_rid_i[M_ID_W-1];
  assign r_pass_beat = m_axi_rvalid_i && !r_engine && rd_head_pass;
  assign r_fire = m_axi_rvalid_i && m_axi_rready_o;
  assign r_data_last = r_fire && !r_engine && m_axi_rlast_i;

  // Pass-through beats go upstream without a buffer, so they follow the tracker's ready and
  // ignore the MAC engine's hold.
  always_comb begin
    if (rd_outstanding_q == '0) begin
      m_axi_rready_o = 1'b0;
    end else if (r_pass_beat) begin
      m_axi_rready_o = trk_mem_pass_rready_i;
    end else begin
      m_axi_rready_o = !mac_mem_rready_hold_i;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_outstanding_q <= '0;
    end else if (m_axi_ar_fire || (r_fire && m_axi_rlast_i)) begin
      rd_outstanding_q <= rd_outstanding_q + READ_OUT_W'(m_axi_ar_fire)
          - READ_OUT_W'(r_fire && m_axi_rlast_i);
    end
  end

  // Beat within the burst, which never interleaves with another
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q <= '0;
    end else if (r_fire) begin
      r_beat_q <= m_axi_rlast_i ? '0 : r_beat_q + 1'b1;
    end
  end

  assign mem_data_r_valid_o = r_fire && !r_engine;
  assign mem_data_r_o.slot  = read_slot_of(rd_head_slot);
  assign mem_data_r_o.data  = m_axi_rdata_i;
  assign mem_data_r_o.resp  = axi_resp_e'(m_axi_rresp_i);
  assign mem_data_r_o.last  = m_axi_rlast_i;
  assign mem_data_r_o.beat  = r_beat_q;
  assign mem_data_r_o.pass  = rd_head_pass;

  for (genvar s = 0; s < NUM_ENG_SRCS; s++) begin : g_eng_r
    assign mem_eng_r_valid_o[s] = r_fire && r_engine
        && (m_axi_rid_i[M_ID_W-2-:ENG_SRC_W] == ENG_SRC_W'(s));
  end

  assign mem_eng_r_o.index = m_axi_rid_i[ENG_INDEX_W-1:0];
  assign mem_eng_r_o.data  = m_axi_rdata_i;
  assign mem_eng_r_o.resp  = axi_resp_e'(m_axi_rresp_i);
  assign mem_eng_r_o.last  = m_axi_rlast_i;
  assign mem_eng_r_o.beat  = r_beat_q;

  // AW channel

  logic [NUM_WRITERS-1:0] aw_req;
  logic [NUM_WRITERS-1:0] aw_grant;
  logic [WRITER_W-1:0] aw_grant_index;
  logic aw_arb_valid;
  logic aw_free;
  logic aw_take;
  logic aw_fire;
  logic aw_valid_q;
  axi_cmd_t aw_cmd_q;
  logic aw_data_q;
  logic [WRITE_INDEX_W-1:0] aw_slot_q;
  axi_cmd_t aw_next_cmd;
  logic w_order_push_ready;

  // A protected AW of the tracker is not taken in the fail state, where the tracker drops it
  assign aw_req = {eng_mem_aw_valid_i, trk_mem_aw_valid_i && !(ctrl_fail_i && !trk_mem_aw_i.pass)};

  bm_rr_arb #(
      .NUM_REQS(NUM_WRITERS)
  ) u_aw_arb (
      .clk_i        (clk_gated),
      .rst_ni       (rst_ni),
      .req_i        (aw_req),
      .advance_i    (aw_take),
      .grant_o      (aw_grant),
      .grant_index_o(aw_grant_index),
      .grant_valid_o(aw_arb_valid)
  );

  assign aw_free = !aw_valid_q || m_axi_awready_i;
  assign aw_take = aw_arb_valid && aw_free && w_order_push_ready;
  assign aw_fire = aw_valid_q && m_axi_awready_i;

  assign mem_trk_aw_ready_o = aw_grant[0] && aw_free && w_order_push_ready;
  assign mem_eng_aw_ready_o = aw_grant[NUM_WRITERS-1:1]
      & {NUM_ENG_SRCS{aw_free && w_order_push_ready}};

  always_comb begin
    if (aw_grant_index == '0) begin
      aw_next_cmd = '{
          id: M_ID_W'(trk_mem_aw_i.id),
          addr: trk_mem_aw_i.addr,
          len: trk_mem_aw_i.len,
          size: trk_mem_aw_i.size,
          burst: trk_mem_aw_i.burst,
          lock: trk_mem_aw_i.lock,
          cache: trk_mem_aw_i.cache,
          prot: trk_mem_aw_i.prot,
          qos: trk_mem_aw_i.qos
      };
    end else begin
      aw_next_cmd = engine_cmd(ENG_SRC_INDEX_W'(aw_grant_index - 1'b1),
                               eng_mem_aw_i[ENG_SRC_INDEX_W'(aw_grant_index-1'b1)]);
    end
  end

  // AW register, reset in full so that the ID is known from the first cycle
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_take || aw_fire) begin
      aw_valid_q <= aw_take;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_cmd_q <= '0;
    end else if (aw_take) begin
      aw_cmd_q <= aw_next_cmd;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (aw_take) begin
      aw_data_q <= (aw_grant_index == '0);
      aw_slot_q <= trk_mem_aw_i.slot;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o = aw_cmd_q.id;
  assign m_axi_awaddr_o = aw_cmd_q.addr;
  assign m_axi_awlen_o = aw_cmd_q.len;
  assign m_axi_awsize_o = aw_cmd_q.size;
  assign m_axi_awburst_o = aw_cmd_q.burst;
  assign m_axi_awlock_o = aw_cmd_q.lock;
  assign m_axi_awcache_o = aw_cmd_q.cache;
  assign m_axi_awprot_o = aw_cmd_q.prot;
  assign m_axi_awqos_o = aw_cmd_q.qos;

  // W channel

  logic w_order_valid;
  logic [WRITER_W-1:0] w_owner;
  logic w_order_pop;
  logic [$clog2(W_ORDER_DEPTH+1)-1:0] w_order_count;
  logic w_free;
  logic w_take;
  logic w_fire;
  logic w_source_valid;
  logic [AXI_DATA_W-1:0] w_source_data;
  logic [AXI_STRB_W-1:0] w_source_strb;
  logic w_source_last;
  logic w_valid_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic w_last_q;

  // Owners of accepted AWs, oldest first
  bm_fifo #(
      .WIDTH(WRITER_W),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_take),
      .push_data_i (aw_grant_index),
      .push_ready_o(w_order_push_ready),
      .pop_valid_o (w_order_valid),
      .pop_data_o  (w_owner),
      .pop_ready_i (w_order_pop),
      .count_o     (w_order_count)
  );

  always_comb begin
    if (w_owner == '0) begin
      w_source_valid = trk_mem_w_valid_i;
      w_source_data  = trk_mem_w_i.data;
      w_source_strb  = trk_mem_w_i.strb;
      w_source_last  = trk_mem_w_i.last;
    end else begin
      w_source_valid = eng_mem_w_valid_i[ENG_SRC_INDEX_W'(w_owner-1'b1)];
      w_source_data  = eng_mem_w_i[ENG_SRC_INDEX_W'(w_owner-1'b1)].data;
      w_source_strb  = '1;
      w_source_last  = eng_mem_w_i[ENG_SRC_INDEX_W'(w_owner-1'b1)].last;
    end
  end

  assign w_free = !w_valid_q || m_axi_wready_i;
  assign w_take = w_order_valid && w_source_valid && w_free;
  assign w_fire = w_valid_q && m_axi_wready_i;
  assign w_order_pop = w_take && w_source_last;

  assign mem_trk_w_ready_o = w_order_valid && (w_owner == '0) && w_free;
  for (genvar s = 0; s < NUM_ENG_SRCS; s++) begin : g_eng_w_ready
    assign mem_eng_w_ready_o[s] = w_order_valid && (w_owner == WRITER_W'(s + 1)) && w_free;
  end

  // W register
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_take || w_fire) begin
      w_valid_q <= w_take;
    end
  end

  // The last flag is reset so that it is known from the first cycle, not only with valid
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      w_last_q <= 1'b0;
    end else if (w_take) begin
      w_last_q <= w_source_last;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (w_take) begin
      w_data_q <= w_source_data;
      w_strb_q <= w_source_strb;
    end
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = w_strb_q;
  assign m_axi_wlast_o  = w_last_q;

  // B channel

  logic b_fire;
  logic b_engine;
  logic wr_head_valid;
  logic [WRITE_INDEX_W-1:0] wr_head_slot;
  logic wr_head_flag;
  logic [WRITE_OUT_W-1:0] wr_outstanding_q;

  bm_id_queue #(
      .NUM_IDS  (NUM_IDS),
      .NUM_SLOTS(NUM_WRITE_TRACKERS)
  ) u_wr_queue (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .push_i      (aw_fire && aw_data_q),
      .push_id_i   (aw_cmd_q.id[S_ID_W-1:0]),
      .push_slot_i (aw_slot_q),
      .push_flag_i (1'b0),
      .lookup_id_i (m_axi_bid_i[S_ID_W-1:0]),
      .pop_i       (b_fire && !b_engine),
      .head_valid_o(wr_head_valid),
      .head_slot_o (wr_head_slot),
      .head_flag_o (wr_head_flag)
  );

  assign b_engine = m_axi_bid_i[M_ID_W-1];
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign m_axi_bready_o = (wr_outstanding_q != '0);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_outstanding_q <= '0;
    end else if (aw_fire || b_fire) begin
      wr_outstanding_q <= wr_outstanding_q + WRITE_OUT_W'(aw_fire) - WRITE_OUT_W'(b_fire);
    end
  end

  assign mem_trk_b_valid_o = b_fire && !b_engine;
  assign mem_trk_b_o.slot  = wr_head_slot;
  assign mem_trk_b_o.resp  = axi_resp_e'(m_axi_bresp_i);

  for (genvar s = 0; s < NUM_ENG_SRCS; s++) begin : g_eng_b
    assign mem_eng_b_valid_o[s] = b_fire && b_engine
        && (m_axi_bid_i[M_ID_W-2-:ENG_SRC_W] == ENG_SRC_W'(s));
  end

  assign mem_eng_b_o.index = m_axi_bid_i[ENG_INDEX_W-1:0];
  assign mem_eng_b_o.resp  = axi_resp_e'(m_axi_bresp_i);

  // Engine idle

  logic eng_r_done;
  logic eng_aw_accept;
  logic eng_b_done;
  logic [ENG_OUT_W-1:0] eng_rd_count_q;
  logic [ENG_OUT_W-1:0] eng_wr_count_q;

  assign eng_r_done = r_fire && r_engine && m_axi_rlast_i;
  assign eng_aw_accept = aw_take && (aw_grant_index != '0);
  assign eng_b_done = b_fire && b_engine;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_rd_count_q <= '0;
    end else if (eng_ar_accept || eng_r_done) begin
      eng_rd_count_q <= eng_rd_count_q + ENG_OUT_W'(eng_ar_accept) - ENG_OUT_W'(eng_r_done);
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_wr_count_q <= '0;
    end else if (eng_aw_accept || eng_b_done) begin
      eng_wr_count_q <= eng_wr_count_q + ENG_OUT_W'(eng_aw_accept) - ENG_OUT_W'(eng_b_done);
    end
  end

  assign mem_ctrl_eng_idle_o = (eng_rd_count_q == '0) && (eng_wr_count_q == '0);

  // Every register loads on one of these
  assign clock_enable = ar_take_trk || eng_ar_accept || ar_take_eng || ar_fire || r_fire
      || aw_take || aw_fire || w_take || w_fire || b_fire;

  // Only the checker looks at these
  logic unused_port_signals;
  assign unused_port_signals = ^{
    rd_head_valid,
    wr_head_valid,
    wr_head_flag,
    w_order_count,
    m_axi_rid_i[M_ID_W-2],
    m_axi_bid_i[M_ID_W-2]
  };

endmodule
