// Memory port unit testbench
module tb_mem_port #(
    parameter int unsigned NUM_READ_TRACKERS = 32
);
  import bm_pkg::*;
  import mem_port_tb_pkg::*;

  localparam int unsigned NUM_IDS = 2 ** S_ID_W;
  localparam int unsigned ENG_PER_SRC = 2 ** ENG_INDEX_W;
  localparam int unsigned STARVE_LIMIT = 4;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Downstream
  logic m_axi_awvalid, m_axi_awready;
  logic [M_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [AXI_SIZE_W-1:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_wvalid, m_axi_wready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [M_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid, m_axi_arready;
  logic [M_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [AXI_SIZE_W-1:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_rvalid, m_axi_rready;
  logic [M_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  // Tracker side
  logic trk_ar_valid;
  dn_ar_t trk_ar;
  logic trk_ar_ready;
  logic trk_ar_shown;
  logic fail;
  logic data_r_valid;
  dn_r_t data_r;
  logic pass_rready;
  logic trk_aw_valid;
  dn_aw_t trk_aw;
  logic trk_aw_ready;
  logic trk_w_valid;
  dn_w_t trk_w;
  logic trk_w_ready;
  logic trk_b_valid;
  dn_b_t trk_b;

  // Engine side
  logic [NUM_ENG_SRCS-1:0] eng_ar_valid;
  eng_cmd_t eng_ar[NUM_ENG_SRCS];
  logic [NUM_ENG_SRCS-1:0] eng_ar_ready;
  logic [NUM_ENG_SRCS-1:0] eng_r_valid;
  eng_r_t eng_r;
  logic [NUM_ENG_SRCS-1:0] eng_aw_valid;
  eng_cmd_t eng_aw[NUM_ENG_SRCS];
  logic [NUM_ENG_SRCS-1:0] eng_aw_ready;
  logic [NUM_ENG_SRCS-1:0] eng_w_valid;
  eng_w_t eng_w[NUM_ENG_SRCS];
  logic [NUM_ENG_SRCS-1:0] eng_w_ready;
  logic [NUM_ENG_SRCS-1:0] eng_b_valid;
  eng_b_t eng_b;
  logic mac_hold;
  logic eng_idle;

  // Knobs
  int unsigned mem_ready_percent;
  int unsigned mem_valid_percent;
  int unsigned mem_latency_min;
  int unsigned mem_latency_max;
  int unsigned trk_ar_percent;
  int unsigned trk_aw_percent;
  int unsigned eng_percent;
  int unsigned pass_rready_percent;
  int unsigned hold_percent;
  bit generate_traffic;
  bit first_access_pending;

  bm_mem_port #(
      .NUM_READ_TRACKERS(NUM_READ_TRACKERS)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .ctrl_fail_i          (fail),
      .m_axi_awvalid_o      (m_axi_awvalid),
      .m_axi_awready_i      (m_axi_awready),
      .m_axi_awid_o         (m_axi_awid),
      .m_axi_awaddr_o       (m_axi_awaddr),
      .m_axi_awlen_o        (m_axi_awlen),
      .m_axi_awsize_o       (m_axi_awsize),
      .m_axi_awburst_o      (m_axi_awburst),
      .m_axi_awlock_o       (m_axi_awlock),
      .m_axi_awcache_o      (m_axi_awcache),
      .m_axi_awprot_o       (m_axi_awprot),
      .m_axi_awqos_o        (m_axi_awqos),
      .m_axi_wvalid_o       (m_axi_wvalid),
      .m_axi_wready_i       (m_axi_wready),
      .m_axi_wdata_o        (m_axi_wdata),
      .m_axi_wstrb_o        (m_axi_wstrb),
      .m_axi_wlast_o        (m_axi_wlast),
      .m_axi_bvalid_i       (m_axi_bvalid),
      .m_axi_bready_o       (m_axi_bready),
      .m_axi_bid_i          (m_axi_bid),
      .m_axi_bresp_i        (m_axi_bresp),
      .m_axi_arvalid_o      (m_axi_arvalid),
      .m_axi_arready_i      (m_axi_arready),
      .m_axi_arid_o         (m_axi_arid),
      .m_axi_araddr_o       (m_axi_araddr),
      .m_axi_arlen_o        (m_axi_arlen),
      .m_axi_arsize_o       (m_axi_arsize),
      .m_axi_arburst_o      (m_axi_arburst),
      .m_axi_arlock_o       (m_axi_arlock),
      .m_axi_arcache_o      (m_axi_arcache),
      .m_axi_arprot_o       (m_axi_arprot),
      .m_axi_arqos_o        (m_axi_arqos),
      .m_axi_rvalid_i       (m_axi_rvalid),
      .m_axi_rready_o       (m_axi_rready),
      .m_axi_rid_i          (m_axi_rid),
      .m_axi_rdata_i        (m_axi_rdata),
      .m_axi_rresp_i        (m_axi_rresp),
      .m_axi_rlast_i        (m_axi_rlast),
      .trk_mem_ar_valid_i   (trk_ar_valid),
      .trk_mem_ar_i         (trk_ar),
      .mem_trk_ar_ready_o   (trk_ar_ready),
      .mem_trk_ar_shown_o   (trk_ar_shown),
      .mem_data_r_valid_o   (data_r_valid),
      .mem_data_r_o         (data_r),
      .trk_mem_pass_rready_i(pass_rready),
      .trk_mem_aw_valid_i   (trk_aw_valid),
      .trk_mem_aw_i         (trk_aw),
      .mem_trk_aw_ready_o   (trk_aw_ready),
      .trk_mem_w_valid_i    (trk_w_valid),
      .trk_mem_w_i          (trk_w),
      .mem_trk_w_ready_o    (trk_w_ready),
      .mem_trk_b_valid_o    (trk_b_valid),
      .mem_trk_b_o          (trk_b),
      .eng_mem_ar_valid_i   (eng_ar_valid),
      .eng_mem_ar_i         (eng_ar),
      .mem_eng_ar_ready_o   (eng_ar_ready),
      .mem_eng_r_valid_o    (eng_r_valid),
      .mem_eng_r_o          (eng_r),
      .eng_mem_aw_valid_i   (eng_aw_valid),
      .eng_mem_aw_i         (eng_aw),
      .mem_eng_aw_ready_o   (eng_aw_ready),
      .eng_mem_w_valid_i    (eng_w_valid),
      .eng_mem_w_i          (eng_w),
      .mem_eng_w_ready_o    (eng_w_ready),
      .mem_eng_b_valid_o    (eng_b_valid),
      .mem_eng_b_o          (eng_b),
      .mac_mem_rready_hold_i(mac_hold),
      .mem_ctrl_eng_idle_o  (eng_idle)
  );

  mem_port_axi_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .ready_percent(mem_ready_percent),
      .valid_percent(mem_valid_percent),
      .latency_min  (mem_latency_min),
      .latency_max  (mem_latency_max),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // Scoreboard state

  typedef enum int {
    CHECK_ID_MAP,
    CHECK_R_ROUTING,
    CHECK_B_ROUTING,
    CHECK_W_ORDER,
    CHECK_FAST_PATH,
    CHECK_ENGINE_TURN,
    CHECK_IDLE,
    CHECK_RESET,
    NUM_CHECKS
  } check_e;

  string check_name[NUM_CHECKS] = '{
      "id mapping",
      "R routing",
      "B routing",
      "W order",
      "AR fast path",
      "engine AR turn",
      "engine idle",
      "reset"
  };
  int unsigned check_count[NUM_CHECKS];
  int unsigned check_errors[NUM_CHECKS];

  typedef struct {
    bit busy;
    dn_ar_t req;
    int unsigned beat;
  } read_slot_t;

  typedef struct {
    bit busy;
    dn_aw_t req;
  } write_slot_t;

  typedef struct {
    bit busy;
    bit accepted;
    bit issued;
    line_addr_t line;
    int unsigned beat;
    int unsigned waited;
  } eng_read_t;

  typedef struct {
    bit busy;
    line_addr_t line;
  } eng_write_t;

  read_slot_t read_slots[NUM_CHK_SLOTS];
  write_slot_t write_slots[NUM_WRITE_TRACKERS];
  int unsigned read_order[NUM_IDS][$];
  int unsigned write_order[NUM_IDS][$];
  dn_ar_t trk_ar_sent[$];
  dn_aw_t trk_aw_sent[$];
  int unsigned trk_w_queue[$];
  int unsigned trk_w_beat;

  eng_read_t eng_reads[NUM_ENG_SRCS][ENG_PER_SRC];
  eng_write_t eng_writes[NUM_ENG_SRCS][ENG_PER_SRC];
  int unsigned eng_w_queue[NUM_ENG_SRCS][$];
  int unsigned eng_w_beat[NUM_ENG_SRCS];
  int unsigned eng_outstanding;

  bit first_access_checked;
  int unsigned engine_turns;
  int unsigned max_engine_wait;
  int unsigned hold_count;
  int unsigned pass_beats;
  int unsigned reads_done;
  int unsigned writes_done;
  longint cycle;

  function automatic void check(check_e kind, bit ok, string message);
    check_count[kind]++;
    if (!ok) begin
      check_errors[kind]++;
      $error("%s: %s", check_name[kind], message);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [S_ID_W-1:0] random_id();
    // A few IDs carry most of the traffic so that same-ID queues get deep
    if (chance(80)) begin
      return S_ID_W'($urandom_range(3));
    end
    return S_ID_W'($urandom_range(NUM_IDS - 1));
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] random_addr();
    return {$urandom(), 8'($urandom())};
  endfunction

  function automatic int pick_read_slot();
    int unsigned free[$];
    for (int s = 0; s < NUM_READ_TRACKERS; s++) begin
      if (!read_slots[s].busy) free.push_back(s);
    end
    for (int w = 0; w < NUM_WRITE_TRACKERS; w++) begin
      if (!read_slots[CHK_SLOT_WRITE_BASE+w].busy) free.push_back(CHK_SLOT_WRITE_BASE + w);
    end
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size()-1)];
  endfunction

  function automatic int pick_write_slot();
    int unsigned free[$];
    for (int s = 0; s < NUM_WRITE_TRACKERS; s++) begin
      if (!write_slots[s].busy) free.push_back(s);
    end
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size()-1)];
  endfunction

  function automatic int pick_eng_read(int src);
    int unsigned free[$];
    for (int i = 0; i < ENG_PER_SRC; i++) begin
      if (!eng_reads[src][i].busy) free.push_back(i);
    end
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size()-1)];
  endfunction

  function automatic int pick_eng_write(int src);
    int unsigned free[$];
    for (int i = 0; i < ENG_PER_SRC; i++) begin
      if (!eng_writes[src][i].busy) free.push_back(i);
    end
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size()-1)];
  endfunction

  // Pass-through bursts take any length, size and burst type; protected ones are whole lines
  function automatic void shape_burst(bit pass, output logic [AXI_LEN_W-1:0] len,
                                      output logic [AXI_SIZE_W-1:0] size, output axi_burst_e burst);
    if (!pass) begin
      len   = AXI_LEN_W'(BEATS_PER_LINE - 1);
      size  = 3'd4;
      burst = AXI_BURST_INCR;
      return;
    end
    size  = AXI_SIZE_W'($urandom_range(4));
    burst = axi_burst_e'($urandom_range(2));
    if (burst == AXI_BURST_WRAP) begin
      len = AXI_LEN_W'((2 << $urandom_range(3)) - 1);
    end else if (chance(10)) begin
      len = AXI_LEN_W'($urandom_range(255));
    end else begin
      len = AXI_LEN_W'($urandom_range(7));
    end
  endfunction

  function automatic bit outstanding_empty();
    foreach (read_slots[s]) if (read_slots[s].busy) return 0;
    foreach (write_slots[s]) if (write_slots[s].busy) return 0;
    return eng_outstanding == 0 && trk_w_queue.size() == 0;
  endfunction

  task automatic clear_state();
    foreach (read_slots[s]) read_slots[s].busy = 0;
    foreach (write_slots[s]) write_slots[s].busy = 0;
    foreach (read_order[i]) read_order[i].delete();
    foreach (write_order[i]) write_order[i].delete();
    trk_ar_sent.delete();
    trk_aw_sent.delete();
    trk_w_queue.delete();
    trk_w_beat = 0;
    for (int s = 0; s < NUM_ENG_SRCS; s++) begin
      for (int i = 0; i < ENG_PER_SRC; i++) begin
        eng_reads[s][i].busy  = 0;
        eng_writes[s][i].busy = 0;
      end
      eng_w_queue[s].delete();
      eng_w_beat[s] = 0;
    end
    eng_outstanding = 0;
  endtask

  // Observe and drive, once per clock

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      clear_state();
      if (cycle > 2) begin
        // While its own AR register is empty the port shows the tracker's AR register, which the
        // block resets with it. Here the testbench offers the first access in the last reset cycle.
        check(CHECK_RESET,
              (!m_axi_arvalid || trk_ar_valid && !m_axi_arid[M_ID_W-1]) && !m_axi_awvalid
              && !m_axi_wvalid && !m_axi_rready && !m_axi_bready && eng_idle,
              "downstream handshake signals active in reset");
      end
      trk_ar_valid <= 1'b0;
      trk_aw_valid <= 1'b0;
      trk_w_valid <= 1'b0;
      eng_ar_valid <= '0;
      eng_aw_valid <= '0;
      eng_w_valid <= '0;
      pass_rready <= 1'b0;
      mac_hold <= 1'b0;
      first_access_checked = 0;
      if (first_access_pending) begin
        dn_ar_t req;
        req = '0;
        req.slot = 6'd5;
        req.id = 6'd9;
        req.addr = random_addr() & ~40'h3F;
        shape_burst(0, req.len, req.size, req.burst);
        trk_ar_valid <= 1'b1;
        trk_ar <= req;
        first_access_pending = 0;
        first_access_checked = 1;
      end
    end else begin
      observe_fast_path();
      observe_idle();
      // A tracker read reaches m_axi in its own handshake cycle, so it is recorded first
      drive_trk_ar();
      observe_downstream_ar();
      observe_downstream_aw();
      observe_data_r();
      observe_trk_b();
      observe_engine_r();
      observe_engine_b();
      drive_trk_aw();
      drive_trk_w();
      drive_engines();
      pass_rready <= chance(pass_rready_percent);
      mac_hold <= !mac_hold && chance(hold_percent);
      if (mac_hold) hold_count++;
    end
  end

  task automatic observe_fast_path();
    if (trk_ar_valid && trk_ar_ready) begin
      check(CHECK_FAST_PATH,
            m_axi_arvalid && m_axi_arready && m_axi_arid == M_ID_W'(trk_ar.id)
            && m_axi_araddr == trk_ar.addr && m_axi_arlen == trk_ar.len,
            $sformatf("AR of slot %0d not on m_axi in its handshake cycle", trk_ar.slot));
    end else if (trk_ar_valid && m_axi_arready) begin
      check(CHECK_ENGINE_TURN, m_axi_arvalid && m_axi_arid[M_ID_W-1],
            "tracker AR refused with the port ready and no engine read on m_axi");
      engine_turns++;
    end
  endtask

  task automatic observe_idle();
    check(CHECK_IDLE, eng_idle == (eng_outstanding == 0), $sformatf(
          "idle %0b with %0d engine transactions outstanding", eng_idle, eng_outstanding));
  endtask

  task automatic observe_downstream_ar();
    if (!(m_axi_arvalid && m_axi_arready)) return;
    if (!m_axi_arid[M_ID_W-1]) begin
      dn_ar_t req;
      if (trk_ar_sent.size() == 0) begin
        check(CHECK_ID_MAP, 0, $sformatf("data AR id %02h without a tracker request", m_axi_arid));
        return;
      end
      req = trk_ar_sent.pop_front();
      check(CHECK_ID_MAP,
            m_axi_arid == {2'b00, req.id} && m_axi_araddr == req.addr && m_axi_arlen == req.len
            && m_axi_arsize == req.size && m_axi_arburst == req.burst && m_axi_arlock == req.lock
            && m_axi_arcache == req.cache && m_axi_arprot == req.prot && m_axi_arqos == req.qos,
            $sformatf(
            "data AR id %02h addr %h does not match slot %0d", m_axi_arid, m_axi_araddr, req.slot));
      for (int s = 0; s < NUM_ENG_SRCS; s++) begin
        for (int i = 0; i < ENG_PER_SRC; i++) begin
          if (eng_reads[s][i].accepted && !eng_reads[s][i].issued) eng_reads[s][i].waited++;
        end
      end
    end else begin
      int src;
      int index;
      src   = int'(m_axi_arid[6:4]);
      index = int'(m_axi_arid[3:0]);
      check(CHECK_ID_MAP,
            src < NUM_ENG_SRCS && eng_reads[src][index].busy && !eng_reads[src][index].issued
            && m_axi_araddr == {eng_reads[src][index].line, 6'b0} && m_axi_arlen == 8'd3
            && m_axi_arsize == 3'd4 && m_axi_arburst == AXI_BURST_INCR,
            $sformatf("engine AR id %02h addr %h unexpected", m_axi_arid, m_axi_araddr));
      if (src < NUM_ENG_SRCS) begin
        eng_reads[src][index].issued = 1;
        check(CHECK_ENGINE_TURN, eng_reads[src][index].waited <= STARVE_LIMIT, $sformatf(
              "engine read waited behind %0d tracker reads", eng_reads[src][index].waited));
        if (eng_reads[src][index].waited > max_engine_wait) begin
          max_engine_wait = eng_reads[src][index].waited;
        end
      end
    end
  endtask

  task automatic observe_downstream_aw();
    if (!(m_axi_awvalid && m_axi_awready)) return;
    if (!m_axi_awid[M_ID_W-1]) begin
      dn_aw_t req;
      if (trk_aw_sent.size() == 0) begin
        check(CHECK_ID_MAP, 0, $sformatf("data AW id %02h without a tracker request", m_axi_awid));
        return;
      end
      req = trk_aw_sent.pop_front();
      check(CHECK_ID_MAP,
            m_axi_awid == {2'b00, req.id} && m_axi_awaddr == req.addr && m_axi_awlen == req.len
            && m_axi_awsize == req.size && m_axi_awburst == req.burst && m_axi_awlock == req.lock
            && m_axi_awcache == req.cache && m_axi_awprot == req.prot && m_axi_awqos == req.qos,
            $sformatf(
            "data AW id %02h addr %h does not match slot %0d", m_axi_awid, m_axi_awaddr, req.slot));
    end else begin
      int src;
      int index;
      src   = int'(m_axi_awid[6:4]);
      index = int'(m_axi_awid[3:0]);
      check(CHECK_ID_MAP,
            src < NUM_ENG_SRCS && eng_writes[src][index].busy
            && m_axi_awaddr == {eng_writes[src][index].line, 6'b0} && m_axi_awlen == 8'd3
            && m_axi_awsize == 3'd4 && m_axi_awburst == AXI_BURST_INCR,
            $sformatf("engine AW id %02h addr %h unexpected", m_axi_awid, m_axi_awaddr));
    end
  endtask

  task automatic observe_data_r();
    int slot;
    dn_ar_t req;
    if (!data_r_valid) return;
    slot = int'(data_r.slot);
    if (!read_slots[slot].busy) begin
      check(CHECK_R_ROUTING, 0, $sformatf("R beat for idle slot %0d", slot));
      return;
    end
    req = read_slots[slot].req;
    check(CHECK_R_ROUTING, read_order[req.id].size() > 0 && read_order[req.id][0] == slot,
          $sformatf("R beat for slot %0d, which is not the oldest read of id %0d", slot, req.id));
    check(CHECK_R_ROUTING, data_r.data == read_data(req.addr, {2'b00, req.id}, read_slots[slot].beat
          ) && data_r.resp == read_resp(req.addr, read_slots[slot].beat
          ) && data_r.last == (read_slots[slot].beat == int'(req.len)) && data_r.pass == req.pass &&
              (req.pass || data_r.beat == BEAT_W'(read_slots[slot].beat)),
          $sformatf(
          "R beat %0d of slot %0d carries wrong data or flags", read_slots[slot].beat, slot));
    if (req.pass) pass_beats++;
    read_slots[slot].beat++;
    if (data_r.last) begin
      read_slots[slot].busy = 0;
      if (read_order[req.id].size() > 0) void'(read_order[req.id].pop_front());
      reads_done++;
    end
  endtask

  task automatic observe_trk_b();
    int slot;
    dn_aw_t req;
    if (!trk_b_valid) return;
    slot = int'(trk_b.slot);
    if (!write_slots[slot].busy) begin
      check(CHECK_B_ROUTING, 0, $sformatf("B for idle write slot %0d", slot));
      return;
    end
    req = write_slots[slot].req;
    check(CHECK_B_ROUTING,
          write_order[req.id].size() > 0 && write_order[req.id][0] == slot
          && trk_b.resp == write_resp(
          req.addr), $sformatf(
          "B for write slot %0d out of id order or with the wrong response", slot));
    write_slots[slot].busy = 0;
    if (write_order[req.id].size() > 0) void'(write_order[req.id].pop_front());
    writes_done++;
  endtask

  task automatic observe_engine_r();
    for (int src = 0; src < NUM_ENG_SRCS; src++) begin
      if (eng_r_valid[src]) begin
        int index;
        logic [AXI_ADDR_W-1:0] addr;
        logic [M_ID_W-1:0] id;
        index = int'(eng_r.index);
        if (!eng_reads[src][index].busy || !eng_reads[src][index].issued) begin
          check(CHECK_R_ROUTING, 0, $sformatf("R beat for idle engine read %0d.%0d", src, index));
          continue;
        end
        addr = {eng_reads[src][index].line, 6'b0};
        id   = {1'b1, 3'(src), 4'(index)};
        check(CHECK_R_ROUTING, eng_r.data == read_data(addr, id, eng_reads[src][index].beat
              ) && eng_r.resp == read_resp(addr, eng_reads[src][index].beat
              ) && eng_r.beat == BEAT_W'(eng_reads[src][index].beat) &&
                  eng_r.last == (eng_reads[src][index].beat == 3),
              $sformatf("engine R beat of %0d.%0d carries wrong data or flags", src, index));
        eng_reads[src][index].beat++;
        if (eng_r.last) begin
          eng_reads[src][index].busy = 0;
          eng_outstanding--;
          reads_done++;
        end
      end
    end
  endtask

  task automatic observe_engine_b();
    for (int src = 0; src < NUM_ENG_SRCS; src++) begin
      if (eng_b_valid[src]) begin
        int index;
        index = int'(eng_b.index);
        check(CHECK_B_ROUTING, eng_writes[src][index].busy && eng_b.resp == write_resp(
              {eng_writes[src][index].line, 6'b0}), $sformatf(
              "engine B for %0d.%0d unexpected", src, index));
        if (eng_writes[src][index].busy) begin
          eng_writes[src][index].busy = 0;
          eng_outstanding--;
          writes_done++;
        end
      end
    end
  endtask

  task automatic drive_trk_ar();
    if (trk_ar_valid && trk_ar_ready) begin
      read_slots[trk_ar.slot].busy = 1;
      read_slots[trk_ar.slot].req  = trk_ar;
      read_slots[trk_ar.slot].beat = 0;
      read_order[trk_ar.id].push_back(trk_ar.slot);
      trk_ar_sent.push_back(trk_ar);
    end
    if (first_access_checked) begin
      check(CHECK_RESET,
            m_axi_arvalid && m_axi_arid == M_ID_W'(trk_ar.id)
            && m_axi_araddr == trk_ar.addr && trk_ar_ready == m_axi_arready,
            "AR in the first cycle after reset was not offered on m_axi");
      first_access_checked = 0;
    end
    if (!trk_ar_valid || trk_ar_ready) begin
      int slot;
      slot = generate_traffic && chance(trk_ar_percent) ? pick_read_slot() : -1;
      if (slot >= 0) begin
        dn_ar_t req;
        req = '0;
        req.slot = CHK_SLOT_W'(slot);
        req.pass = (slot < CHK_SLOT_WRITE_BASE) && chance(30);
        req.id = random_id();
        req.addr = random_addr();
        if (!req.pass) req.addr[5:0] = '0;
        shape_burst(req.pass, req.len, req.size, req.burst);
        req.lock  = 1'($urandom());
        req.cache = 4'($urandom());
        req.prot  = 3'($urandom());
        req.qos   = 4'($urandom());
        trk_ar_valid <= 1'b1;
        trk_ar <= req;
        // Reserve the slot now so the next pick cannot take it again
        read_slots[slot].busy = 1;
        read_slots[slot].req  = req;
        read_slots[slot].beat = 0;
      end else begin
        trk_ar_valid <= 1'b0;
      end
    end
  endtask

  task automatic drive_trk_aw();
    if (trk_aw_valid && trk_aw_ready) begin
      write_order[trk_aw.id].push_back(trk_aw.slot);
      trk_aw_sent.push_back(trk_aw);
      trk_w_queue.push_back(trk_aw.slot);
    end
    if (!trk_aw_valid || trk_aw_ready) begin
      int slot;
      slot = generate_traffic && chance(trk_aw_percent) ? pick_write_slot() : -1;
      if (slot >= 0) begin
        dn_aw_t req;
        req = '0;
        req.slot = WRITE_SLOT_W'(slot);
        req.pass = chance(30);
        req.id = random_id();
        req.addr = random_addr();
        if (!req.pass) req.addr[5:0] = '0;
        shape_burst(req.pass, req.len, req.size, req.burst);
        req.lock  = 1'($urandom());
        req.cache = 4'($urandom());
        req.prot  = 3'($urandom());
        req.qos   = 4'($urandom());
        trk_aw_valid <= 1'b1;
        trk_aw <= req;
        write_slots[slot].busy = 1;
        write_slots[slot].req  = req;
      end else begin
        trk_aw_valid <= 1'b0;
      end
    end
  endtask

  task automatic drive_trk_w();
    bit advance;
    advance = 0;
    if (trk_w_valid && trk_w_ready) begin
      advance = 1;
      if (trk_w.last) begin
        void'(trk_w_queue.pop_front());
        trk_w_beat = 0;
      end else begin
        trk_w_beat++;
      end
    end
    // A beat once offered stays until taken
    if (!trk_w_valid || advance) begin
      if (trk_w_queue.size() > 0 && chance(70)) begin
        dn_aw_t req;
        req = write_slots[trk_w_queue[0]].req;
        trk_w_valid <= 1'b1;
        trk_w.data  <= write_data(req.addr, {2'b00, req.id}, trk_w_beat);
        trk_w.strb  <= write_strb(req.addr, {2'b00, req.id}, trk_w_beat);
        trk_w.last  <= (trk_w_beat == int'(req.len));
      end else begin
        trk_w_valid <= 1'b0;
      end
    end
  endtask

  task automatic drive_engines();
    for (int src = 0; src < NUM_ENG_SRCS; src++) begin
      // Reads
      if (eng_ar_valid[src] && eng_ar_ready[src]) begin
        eng_outstanding++;
        eng_reads[src][int'(eng_ar[src].index)].accepted = 1;
      end
      if (!eng_ar_valid[src] || eng_ar_ready[src]) begin
        int index;
        index = generate_traffic && chance(eng_percent) ? pick_eng_read(src) : -1;
        if (index >= 0) begin
          eng_reads[src][index].busy = 1;
          eng_reads[src][index].accepted = 0;
          eng_reads[src][index].issued = 0;
          eng_reads[src][index].line = line_addr_t'({$urandom(), 2'($urandom())});
          eng_reads[src][index].beat = 0;
          eng_reads[src][index].waited = 0;
          eng_ar_valid[src] <= 1'b1;
          eng_ar[src] <= '{index: ENG_INDEX_W'(index), line_addr: eng_reads[src][index].line};
        end else begin
          eng_ar_valid[src] <= 1'b0;
        end
      end

      // Writes
      if (eng_aw_valid[src] && eng_aw_ready[src]) begin
        eng_outstanding++;
        eng_w_queue[src].push_back(int'(eng_aw[src].index));
      end
      if (!eng_aw_valid[src] || eng_aw_ready[src]) begin
        int index;
        index = generate_traffic && chance(eng_percent / 2) ? pick_eng_write(src) : -1;
        if (index >= 0) begin
          eng_writes[src][index].busy = 1;
          eng_writes[src][index].line = line_addr_t'({$urandom(), 2'($urandom())});
          eng_aw_valid[src] <= 1'b1;
          eng_aw[src] <= '{index: ENG_INDEX_W'(index), line_addr: eng_writes[src][index].line};
        end else begin
          eng_aw_valid[src] <= 1'b0;
        end
      end

      // Write data, whole line, in the source's own AW order
      begin
        bit advance;
        advance = 0;
        if (eng_w_valid[src] && eng_w_ready[src]) begin
          advance = 1;
          if (eng_w[src].last) begin
            void'(eng_w_queue[src].pop_front());
            eng_w_beat[src] = 0;
          end else begin
            eng_w_beat[src]++;
          end
        end
        if (!eng_w_valid[src] || advance) begin
          if (eng_w_queue[src].size() > 0 && chance(80)) begin
            int index;
            index = eng_w_queue[src][0];
            eng_w_valid[src] <= 1'b1;
            eng_w[src] <= '{
                data:
                write_data
                (
                    {eng_writes[src][index].line, 6'b0}, {1'b1, 3'(src), 4'(index)}, eng_w_beat[src]
                ),
                last: (eng_w_beat[src] == 3)
            };
          end else begin
            eng_w_valid[src] <= 1'b0;
          end
        end
      end
    end
  endtask

  // Phases

  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(string phase);
    int unsigned waited;
    generate_traffic = 0;
    waited = 0;
    while ((!outstanding_empty() || trk_ar_valid || trk_aw_valid || |eng_ar_valid
            || |eng_aw_valid || !u_mem.idle()) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    run_cycles(4);
    check(CHECK_IDLE, outstanding_empty() && eng_idle && !m_axi_rready && !m_axi_bready, $sformatf(
          "%s: traffic did not drain (%0d cycles)", phase, waited));
  endtask

  task automatic apply_reset(int unsigned cycles, bit first_access);
    @(negedge clk);
    rst_n = 1'b0;
    run_cycles(cycles);
    first_access_pending = first_access;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_load(int unsigned ar, int unsigned aw, int unsigned eng,
                          int unsigned mem_ready);
    trk_ar_percent = ar;
    trk_aw_percent = aw;
    eng_percent = eng;
    mem_ready_percent = mem_ready;
  endtask

  initial begin
    rst_n = 1'b0;
    fail = 1'b0;
    cycle = 0;
    generate_traffic = 0;
    first_access_pending = 0;
    mem_valid_percent = 85;
    mem_latency_min = 2;
    mem_latency_max = 60;
    pass_rready_percent = 70;
    hold_percent = 12;
    set_load(0, 0, 0, 80);
    trk_ar = '0;
    trk_aw = '0;
    trk_w  = '0;
    foreach (eng_ar[s]) eng_ar[s] = '0;
    foreach (eng_aw[s]) eng_aw[s] = '0;
    foreach (eng_w[s]) eng_w[s] = '0;
    apply_reset(5, 1'b0);

    // Mixed random traffic
    set_load(40, 25, 20, 75);
    generate_traffic = 1;
    run_cycles(15000);
    drain("random traffic");

    // Tracker reads back to back, engines competing for AR
    set_load(100, 10, 60, 90);
    mem_latency_max  = 20;
    generate_traffic = 1;
    run_cycles(8000);
    drain("saturated AR");

    // Heavy backpressure and long latency
    set_load(50, 40, 30, 30);
    mem_valid_percent = 40;
    mem_latency_max = 150;
    pass_rready_percent = 30;
    generate_traffic = 1;
    run_cycles(10000);
    drain("backpressure");

    // Reset in mid-traffic, then an AR in the first cycle after it
    mem_valid_percent = 85;
    mem_latency_max = 60;
    pass_rready_percent = 70;
    set_load(40, 25, 20, 75);
    generate_traffic = 1;
    run_cycles(1000 + $urandom_range(1000));
    generate_traffic = 0;
    apply_reset(3, 1'b1);
    run_cycles(2);
    check(CHECK_RESET, !first_access_checked && !first_access_pending,
          "first access after reset was never presented");
    generate_traffic = 1;
    run_cycles(5000);
    drain("after reset");

    report();
    $finish;
  end

  task automatic report();
    int unsigned errors;
    errors = 0;
    check_count[CHECK_W_ORDER] = u_mem.w_bursts_checked;
    check_errors[CHECK_W_ORDER] = u_mem.w_errors;
    for (int c = 0; c < NUM_CHECKS; c++) begin
      if (check_count[c] == 0) begin
        $error("%s: no checks ran", check_name[c]);
        errors++;
      end else if (check_errors[c] == 0) begin
        $display("PASS %s (%0d checks)", check_name[c], check_count[c]);
      end else begin
        $display("FAIL %s (%0d of %0d checks failed)", check_name[c], check_errors[c],
                 check_count[c]);
        errors++;
      end
    end
    $display("reads %0d, writes %0d, pass-through beats %0d, hold cycles %0d", reads_done,
             writes_done, pass_beats, hold_count);
    $display("engine turns %0d, longest engine wait %0d tracker ARs", engine_turns,
             max_engine_wait);
    if (errors == 0) begin
      $display("PASS tb_mem_port");
    end else begin
      $error("FAIL tb_mem_port: %0d check groups failed", errors);
    end
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
