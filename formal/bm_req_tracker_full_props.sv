// Formal harness of the whole request tracker with free counter, pad, MAC, cache and memory sides
module bm_req_tracker_full_props
  import bm_pkg::*;
  import bm_trk_pkg::*;
#(
    parameter int unsigned NUM_READ_TRACKERS = 4
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    // upstream
    input logic                          s_axi_awvalid_i,
    input logic         [    S_ID_W-1:0] s_axi_awid_i,
    input logic         [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input logic         [ AXI_LEN_W-1:0] s_axi_awlen_i,
    input logic         [AXI_SIZE_W-1:0] s_axi_awsize_i,
    input logic         [           1:0] s_axi_awburst_i,
    input logic                          s_axi_wvalid_i,
    input logic         [AXI_DATA_W-1:0] s_axi_wdata_i,
    input logic         [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input logic                          s_axi_wlast_i,
    input logic                          s_axi_bready_i,
    input logic                          s_axi_arvalid_i,
    input logic         [    S_ID_W-1:0] s_axi_arid_i,
    input logic         [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input logic         [ AXI_LEN_W-1:0] s_axi_arlen_i,
    input logic         [AXI_SIZE_W-1:0] s_axi_arsize_i,
    input logic         [           1:0] s_axi_arburst_i,
    input logic                          s_axi_rready_i,
    input cfg_t                          cfg_i,
    input logic                          ctrl_trk_accept_i,
    // counter manager, pad engine and MAC engine
    input logic                          ctr_trk_ready_i,
    input logic                          ctr_trk_valid_i,
    input ctr_rsp_t                      ctr_trk_rsp_i,
    input logic                          pad_trk_ready_i,
    input logic                          pad_trk_valid_i,
    input pad_rsp_t                      pad_trk_rsp_i,
    input logic                          mac_trk_mask_ready_i,
    input logic                          mac_trk_result_valid_i,
    input chk_slot_t                     mac_trk_result_slot_i,
    input logic                          mac_trk_result_match_i,
    input logic                          mac_trk_gen_ready_i,
    input logic                          mac_trk_gen_valid_i,
    input mac_gen_rsp_t                  mac_trk_gen_rsp_i,
    // metadata cache
    input logic                          cache_trk_req_ready_i,
    input logic                          cache_trk_rsp_valid_i,
    input meta_rsp_t                     cache_trk_rsp_i,
    // memory port
    input logic                          mem_trk_ar_ready_i,
    input logic                          mem_data_r_valid_i,
    input dn_r_t                         mem_data_r_i,
    input logic                          mem_trk_aw_ready_i,
    input logic                          mem_trk_w_ready_i,
    input logic                          mem_trk_b_valid_i,
    input dn_b_t                         mem_trk_b_i,
    input logic                          mem_r_pick_id_i,
    input logic                          mem_b_pick_id_i,
    // sequencer
    input logic                          seq_trk_ovf_ready_i,
    input logic                          seq_trk_block_valid_i,
    input page_addr_t                    seq_trk_block_page_i
);

  localparam int unsigned N = NUM_READ_TRACKERS;
  localparam int unsigned WRITES = 2;
  localparam int unsigned IDS = 2;
  localparam int unsigned SLOTS = 2 ** CHK_SLOT_W;
  localparam int unsigned READ_QUEUE = N + 2;
  localparam int unsigned MEM_QUEUE = N + WRITES;

  // Two protected lines of one page and one pass-through line
  localparam line_addr_t LINE_A = line_addr_t'(40'h00_4000_0000 >> LINE_OFFSET_W);
  localparam line_addr_t LINE_B = LINE_A + 1'b1;
  localparam line_addr_t LINE_PASS = line_addr_t'(40'h00_1000_0000 >> LINE_OFFSET_W);

  // Tracker outputs

  logic s_axi_awready;
  logic s_axi_wready;
  logic s_axi_bvalid;
  logic [S_ID_W-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_arready;
  logic s_axi_rvalid;
  logic [S_ID_W-1:0] s_axi_rid;
  logic [AXI_DATA_W-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic trk_ctrl_idle;
  logic trk_ctr_valid;
  ctr_req_t trk_ctr_req;
  logic trk_pad_valid;
  pad_req_t trk_pad_req;
  logic trk_mac_open_valid;
  chk_slot_t trk_mac_open_slot;
  logic trk_mac_mask_valid;
  mac_chk_req_t trk_mac_mask;
  logic trk_mac_tag_valid;
  chk_slot_t trk_mac_tag_slot;
  tag_t trk_mac_tag;
  logic trk_mac_gen_valid;
  mac_gen_beat_t trk_mac_gen_beat;
  logic trk_cache_req_valid;
  meta_req_t trk_cache_req;
  logic trk_mem_ar_valid;
  dn_ar_t trk_mem_ar;
  logic trk_mem_pass_rready;
  logic trk_mem_aw_valid;
  dn_aw_t trk_mem_aw;
  logic trk_mem_w_valid;
  dn_w_t trk_mem_w;
  logic trk_ctrl_fault_valid;
  fault_t trk_ctrl_fault;
  logic trk_seq_ovf_valid;
  page_addr_t trk_seq_ovf_page;
  logic trk_seq_page_busy;
  logic [1:0] trk_ctrl_decrypted_lines;

  // Configuration: free but held in the free-side tasks, a constant with prompt sides
  cfg_t cfg;

`ifdef PROMPT_SIDES
  always_comb begin
    cfg = '0;
    cfg.protect = 1'b1;
    cfg.region_base = 40'h00_4000_0000;
    cfg.region_log2 = 6'd26;
    cfg.meta_base = 40'h00_8000_0000;
    cfg.mac_base_line = line_addr_t'(40'h00_8000_0000 >> LINE_OFFSET_W);
    cfg.ctr_base_line = line_addr_t'(40'h00_8080_0000 >> LINE_OFFSET_W);
    for (int level = 1; level < TREE_DEPTH_MAX; level++) begin
      cfg.tree_base_line[level] = line_addr_t'((40'h00_8090_0000 >> LINE_OFFSET_W) + level * 4096);
    end
    cfg.tree_depth = 4'd5;
  end
`else
  assign cfg = cfg_i;
`endif

  bm_req_tracker #(
      .NUM_READ_TRACKERS(N)
  ) u_tracker (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .s_axi_awvalid_i           (s_axi_awvalid_i),
      .s_axi_awready_o           (s_axi_awready),
      .s_axi_awid_i              (s_axi_awid_i),
      .s_axi_awaddr_i            (s_axi_awaddr_i),
      .s_axi_awlen_i             (s_axi_awlen_i),
      .s_axi_awsize_i            (s_axi_awsize_i),
      .s_axi_awburst_i           (s_axi_awburst_i),
      .s_axi_awlock_i            (1'b0),
      .s_axi_awcache_i           (4'h0),
      .s_axi_awprot_i            (3'h0),
      .s_axi_awqos_i             (4'h0),
      .s_axi_wvalid_i            (s_axi_wvalid_i),
      .s_axi_wready_o            (s_axi_wready),
      .s_axi_wdata_i             (s_axi_wdata_i),
      .s_axi_wstrb_i             (s_axi_wstrb_i),
      .s_axi_wlast_i             (s_axi_wlast_i),
      .s_axi_bvalid_o            (s_axi_bvalid),
      .s_axi_bready_i            (s_axi_bready_i),
      .s_axi_bid_o               (s_axi_bid),
      .s_axi_bresp_o             (s_axi_bresp),
      .s_axi_arvalid_i           (s_axi_arvalid_i),
      .s_axi_arready_o           (s_axi_arready),
      .s_axi_arid_i              (s_axi_arid_i),
      .s_axi_araddr_i            (s_axi_araddr_i),
      .s_axi_arlen_i             (s_axi_arlen_i),
      .s_axi_arsize_i            (s_axi_arsize_i),
      .s_axi_arburst_i           (s_axi_arburst_i),
      .s_axi_arlock_i            (1'b0),
      .s_axi_arcache_i           (4'h0),
      .s_axi_arprot_i            (3'h0),
      .s_axi_arqos_i             (4'h0),
      .s_axi_rvalid_o            (s_axi_rvalid),
      .s_axi_rready_i            (s_axi_rready_i),
      .s_axi_rid_o               (s_axi_rid),
      .s_axi_rdata_o             (s_axi_rdata),
      .s_axi_rresp_o             (s_axi_rresp),
      .s_axi_rlast_o             (s_axi_rlast),
      .cfg_i                     (cfg),
      .ctrl_trk_accept_i         (ctrl_trk_accept_i),
      .trk_ctrl_idle_o           (trk_ctrl_idle),
      .ctrl_trk_wipe_i           (1'b0),
      .trk_ctrl_wiping_o         (),
      .trk_ctr_valid_o           (trk_ctr_valid),
      .trk_ctr_req_o             (trk_ctr_req),
      .ctr_trk_ready_i           (ctr_trk_ready_i),
      .ctr_trk_valid_i           (ctr_trk_valid_i),
      .ctr_trk_rsp_i             (ctr_trk_rsp_i),
      .trk_pad_valid_o           (trk_pad_valid),
      .trk_pad_req_o             (trk_pad_req),
      .pad_trk_ready_i           (pad_trk_ready_i),
      .pad_trk_valid_i           (pad_trk_valid_i),
      .pad_trk_rsp_i             (pad_trk_rsp_i),
      .trk_mac_open_valid_o      (trk_mac_open_valid),
      .trk_mac_open_slot_o       (trk_mac_open_slot),
      .trk_mac_mask_valid_o      (trk_mac_mask_valid),
      .trk_mac_mask_o            (trk_mac_mask),
      .mac_trk_mask_ready_i      (mac_trk_mask_ready_i),
      .trk_mac_tag_valid_o       (trk_mac_tag_valid),
      .trk_mac_tag_slot_o        (trk_mac_tag_slot),
      .trk_mac_tag_o             (trk_mac_tag),
      .mac_trk_result_valid_i    (mac_trk_result_valid_i),
      .mac_trk_result_slot_i     (mac_trk_result_slot_i),
      .mac_trk_result_match_i    (mac_trk_result_match_i),
      .trk_mac_gen_valid_o       (trk_mac_gen_valid),
      .trk_mac_gen_beat_o        (trk_mac_gen_beat),
      .mac_trk_gen_ready_i       (mac_trk_gen_ready_i),
      .mac_trk_gen_valid_i       (mac_trk_gen_valid_i),
      .mac_trk_gen_rsp_i         (mac_trk_gen_rsp_i),
      .trk_cache_req_valid_o     (trk_cache_req_valid),
      .trk_cache_req_o           (trk_cache_req),
      .cache_trk_req_ready_i     (cache_trk_req_ready_i),
      .cache_trk_rsp_valid_i     (cache_trk_rsp_valid_i),
      .cache_trk_rsp_i           (cache_trk_rsp_i),
      .trk_mem_ar_valid_o        (trk_mem_ar_valid),
      .trk_mem_ar_o              (trk_mem_ar),
      .mem_trk_ar_ready_i        (mem_trk_ar_ready_i),
      .mem_trk_ar_shown_i        (1'b1),
      .mem_data_r_valid_i        (mem_data_r_valid_i),
      .mem_data_r_i              (mem_data_r_i),
      .trk_mem_pass_rready_o     (trk_mem_pass_rready),
      .trk_mem_aw_valid_o        (trk_mem_aw_valid),
      .trk_mem_aw_o              (trk_mem_aw),
      .mem_trk_aw_ready_i        (mem_trk_aw_ready_i),
      .trk_mem_w_valid_o         (trk_mem_w_valid),
      .trk_mem_w_o               (trk_mem_w),
      .mem_trk_w_ready_i         (mem_trk_w_ready_i),
      .mem_trk_b_valid_i         (mem_trk_b_valid_i),
      .mem_trk_b_i               (mem_trk_b_i),
      .trk_ctrl_fault_valid_o    (trk_ctrl_fault_valid),
      .trk_ctrl_fault_o          (trk_ctrl_fault),
      .trk_seq_ovf_valid_o       (trk_seq_ovf_valid),
      .trk_seq_ovf_page_o        (trk_seq_ovf_page),
      .seq_trk_ovf_ready_i       (seq_trk_ovf_ready_i),
      .seq_trk_block_valid_i     (seq_trk_block_valid_i),
      .seq_trk_block_page_i      (seq_trk_block_page_i),
      .trk_seq_page_busy_o       (trk_seq_page_busy),
      .trk_ctrl_decrypted_lines_o(trk_ctrl_decrypted_lines)
  );

  // Tracker numbers are read from the intake, the rest of the checks sees only the ports
  logic rd_alloc_valid;
  logic [READ_SLOT_W-1:0] rd_alloc_slot;
  logic wr_alloc_valid;
  logic [WRITE_SLOT_W-1:0] wr_alloc_slot;
  logic [NUM_WRITE_TRACKERS-1:0] wr_done;
  logic rd_done_valid;
  logic [READ_SLOT_W-1:0] rd_done_slot;
  logic [S_ID_W-1:0] rd_done_id;

  assign rd_alloc_valid = u_tracker.rd_alloc_valid;
  assign rd_alloc_slot = u_tracker.rd_alloc_slot;
  assign wr_alloc_valid = u_tracker.wr_alloc_valid;
  assign wr_alloc_slot = u_tracker.wr_alloc_slot;
  assign wr_done = u_tracker.wr_done;
  assign rd_done_valid = u_tracker.rd_done_valid;
  assign rd_done_slot = u_tracker.rd_done_slot;
  assign rd_done_id = u_tracker.rd_done_id;

  // Handshakes

  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;
  logic ctr_fire;
  logic pad_fire;
  logic mask_fire;
  logic gen_fire;
  logic cache_fire;
  logic mem_ar_fire;
  logic mem_aw_fire;
  logic mem_w_fire;

  assign ar_fire = s_axi_arvalid_i && s_axi_arready;
  assign aw_fire = s_axi_awvalid_i && s_axi_awready;
  assign w_fire = s_axi_wvalid_i && s_axi_wready;
  assign r_fire = s_axi_rvalid && s_axi_rready_i;
  assign b_fire = s_axi_bvalid && s_axi_bready_i;
  assign ctr_fire = trk_ctr_valid && ctr_trk_ready_i;
  assign pad_fire = trk_pad_valid && pad_trk_ready_i;
  assign mask_fire = trk_mac_mask_valid && mac_trk_mask_ready_i;
  assign gen_fire = trk_mac_gen_valid && mac_trk_gen_ready_i;
  assign cache_fire = trk_cache_req_valid && cache_trk_req_ready_i;
  assign mem_ar_fire = trk_mem_ar_valid && mem_trk_ar_ready_i;
  assign mem_aw_fire = trk_mem_aw_valid && mem_trk_aw_ready_i;
  assign mem_w_fire = trk_mem_w_valid && mem_trk_w_ready_i;

  // Requests the harness knows as protected: one of the two region lines, inside the burst rule
  logic ar_protected;
  logic aw_protected;
  line_addr_t ar_line;
  line_addr_t aw_line;

  assign ar_line = s_axi_araddr_i[AXI_ADDR_W-1:LINE_OFFSET_W];
  assign aw_line = s_axi_awaddr_i[AXI_ADDR_W-1:LINE_OFFSET_W];
  assign ar_protected = (ar_line == LINE_A || ar_line == LINE_B) && burst_in_line(
      s_axi_araddr_i[LINE_OFFSET_W-1:0], s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i
  );
  assign aw_protected = (aw_line == LINE_A || aw_line == LINE_B) && burst_in_line(
      s_axi_awaddr_i[LINE_OFFSET_W-1:0], s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i
  );

  // Reset in the first cycle
  logic past_valid_q;
  initial past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  // Upstream requests held until taken
  logic ar_hold_q;
  logic aw_hold_q;
  logic w_hold_q;
  logic [S_ID_W+AXI_ADDR_W+AXI_LEN_W+AXI_SIZE_W+1:0] ar_held_q;
  logic [S_ID_W+AXI_ADDR_W+AXI_LEN_W+AXI_SIZE_W+1:0] aw_held_q;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_held_q;
  cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    ar_hold_q <= rst_ni && s_axi_arvalid_i && !s_axi_arready;
    aw_hold_q <= rst_ni && s_axi_awvalid_i && !s_axi_awready;
    w_hold_q  <= rst_ni && s_axi_wvalid_i && !s_axi_wready;
    ar_held_q <= {s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i};
    aw_held_q <= {s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i};
    w_held_q  <= {s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i};
    cfg_q     <= cfg_i;
  end

  // Upstream bookkeeping: open reads per ID in order (tracker and length), open writes per ID

  logic [IDS-1:0][READ_QUEUE-1:0][READ_SLOT_W-1:0] read_slot_q;
  logic [IDS-1:0][READ_QUEUE-1:0][1:0] read_len_q;
  logic [IDS-1:0][$clog2(READ_QUEUE+1)-1:0] read_count_q;
  logic [IDS-1:0][READ_QUEUE-1:0][READ_SLOT_W-1:0] done_slot_q;
  logic [IDS-1:0][$clog2(READ_QUEUE+1)-1:0] done_count_q;
  logic [IDS-1:0][2:0] write_count_q;
  logic [2:0] writes_open;
  logic [3:0] reads_open;
  logic [1:0] r_beat_q;
  logic burst_open_q;
  logic burst_id_q;
  logic r_last_fire;
  logic r_id;
  logic [READ_SLOT_W-1:0] r_finished_slot;

  // Write data owed to accepted AWs, in AW order
  logic [WRITES-1:0][1:0] w_len_q;
  logic [1:0] w_bursts_q;
  logic [1:0] w_beat_q;

  logic [IDS-1:0] read_pop;
  logic [IDS-1:0] read_push;
  logic [IDS-1:0] done_pop;

  for (genvar id = 0; id < IDS; id++) begin : g_read_queue
    assign read_pop[id]  = r_last_fire && r_id == id[0] && read_count_q[id] != '0;
    assign read_push[id] = ar_fire && s_axi_arid_i[0] == id[0];
    assign done_pop[id]  = rd_done_valid && rd_done_id[0] == id[0] && done_count_q[id] != '0;
  end

  assign r_id = s_axi_rid[0];
  assign r_last_fire = r_fire && s_axi_rlast;
  assign r_finished_slot = read_slot_q[r_id][0];
  assign writes_open = write_count_q[0] + write_count_q[1];
  assign reads_open = 4'(read_count_q[0]) + 4'(read_count_q[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
      read_len_q <= '0;
      read_count_q <= '0;
      done_slot_q <= '0;
      done_count_q <= '0;
      write_count_q <= '0;
      r_beat_q <= '0;
      burst_open_q <= 1'b0;
      burst_id_q <= 1'b0;
      w_len_q <= '0;
      w_bursts_q <= '0;
      w_beat_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (read_pop[id]) begin
          for (int k = 0; k < READ_QUEUE - 1; k++) begin
            read_slot_q[id][k] <= read_slot_q[id][k+1];
            read_len_q[id][k]  <= read_len_q[id][k+1];
          end
        end
        if (read_push[id]) begin
          read_slot_q[id][read_count_q[id]-(read_pop[id]?1 : 0)] <= rd_alloc_slot;
          read_len_q[id][read_count_q[id]-(read_pop[id]?1 : 0)]  <= s_axi_arlen_i[1:0];
        end
        read_count_q[id] <= read_count_q[id] + read_push[id] - read_pop[id];
        if (done_pop[id]) begin
          for (int k = 0; k < READ_QUEUE - 1; k++) done_slot_q[id][k] <= done_slot_q[id][k+1];
        end
        if (read_push[id]) begin
          done_slot_q[id][done_count_q[id]-(done_pop[id]?1 : 0)] <= rd_alloc_slot;
        end
        done_count_q[id] <= done_count_q[id] + read_push[id] - done_pop[id];
        write_count_q[id] <= write_count_q[id] + (aw_fire && s_axi_awid_i[0] == id[0])
            - (b_fire && s_axi_bid[0] == id[0] && write_count_q[id] != '0);
      end
      if (r_fire) begin
        r_beat_q <= s_axi_rlast ? '0 : r_beat_q + 1'b1;
        burst_open_q <= !s_axi_rlast;
        burst_id_q <= r_id;
      end

      // AW lengths queue up for the W beats
      if (w_fire && s_axi_wlast_i) begin
        w_len_q[0] <= w_len_q[1];
      end
      if (aw_fire) begin
        w_len_q[w_bursts_q-(w_fire&&s_axi_wlast_i?1 : 0)] <= s_axi_awlen_i[1:0];
      end
      w_bursts_q <= w_bursts_q + aw_fire - (w_fire && s_axi_wlast_i);
      if (w_fire) w_beat_q <= s_axi_wlast_i ? '0 : w_beat_q + 1'b1;
    end
  end

  // Same-line order as the specification states it

  // Writes: line, whether it is protected, its downstream AW sent, and still pending
  logic [WRITES-1:0] write_valid_q;
  logic [WRITES-1:0] write_protected_q;
  logic [WRITES-1:0] write_aw_sent_q;
  logic [WRITES-1:0] write_pending_q;
  line_addr_t [WRITES-1:0] write_line_q;
  logic [WRITES-1:0] write_end;

  // Reads: line, whether it is protected, and what it has received
  logic [N-1:0] read_valid_q;
  logic [N-1:0] read_protected_q;
  logic [N-1:0] read_data_q;
  logic [N-1:0] read_ctr_q;
  logic [N-1:0] read_ctr_skip_q;
  logic [N-1:0] read_tag_q;
  line_addr_t [N-1:0] read_line_q;
  logic [N-1:0] read_settled;
  logic [N-1:0] read_finish;
  logic [N-1:0] read_data_now;
  logic [N-1:0] read_ctr_now;
  logic [N-1:0] read_tag_now;

  // What each younger request waits for
  logic [N-1:0][WRITES-1:0] read_waits_q;
  logic [WRITES-1:0][WRITES-1:0] write_waits_write_q;
  logic [WRITES-1:0][N-1:0] write_waits_read_q;
  logic [WRITES-1:0] alloc_read_waits;
  logic [WRITES-1:0] alloc_write_waits_write;
  logic [N-1:0] alloc_write_waits_read;

  for (genvar w = 0; w < WRITES; w++) begin : g_write_end
    assign write_end[w] = write_pending_q[w]
        && (mem_trk_b_valid_i && mem_trk_b_i.slot == WRITE_SLOT_W'(w)
            || wr_done[w] && !write_aw_sent_q[w]);
  end

  for (genvar s = 0; s < N; s++) begin : g_read_state
    assign read_data_now[s] = mem_data_r_valid_i && !mem_data_r_i.pass && mem_data_r_i.last
        && mem_data_r_i.slot == chk_slot_t'(s);
    assign read_ctr_now[s] = ctr_trk_valid_i && ctr_trk_rsp_i.slot == chk_slot_t'(s);
    assign read_tag_now[s] = cache_trk_rsp_valid_i && cache_trk_rsp_i.tag == META_TAG_W'(s);
    assign read_finish[s] = r_last_fire && read_count_q[r_id] != '0
        && r_finished_slot == READ_SLOT_W'(s);
    assign read_settled[s] = !read_valid_q[s] || !read_protected_q[s]
        || read_data_q[s] && read_ctr_q[s] && (read_tag_q[s] || read_ctr_skip_q[s]);
  end

  always_comb begin
    for (int w = 0; w < WRITES; w++) begin
      alloc_read_waits[w] = write_pending_q[w] && !write_end[w] && write_protected_q[w]
          && write_line_q[w] == ar_line;
      alloc_write_waits_write[w] = write_pending_q[w] && !write_end[w] && write_protected_q[w]
          && write_line_q[w] == aw_line;
    end
    // an AW in the same cycle is ordered first
    if (aw_fire && aw_protected && aw_line == ar_line) alloc_read_waits[wr_alloc_slot[0]] = 1'b1;
    if (!ar_protected) alloc_read_waits = '0;
    for (int s = 0; s < N; s++) begin
      alloc_write_waits_read[s] = read_valid_q[s] && read_protected_q[s] && !read_settled[s]
          && !read_finish[s] && read_line_q[s] == aw_line;
    end
    if (!aw_protected) begin
      alloc_write_waits_write = '0;
      alloc_write_waits_read  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= '0;
      write_protected_q <= '0;
      write_aw_sent_q <= '0;
      write_pending_q <= '0;
      write_line_q <= '0;
      read_valid_q <= '0;
      read_protected_q <= '0;
      read_data_q <= '0;
      read_ctr_q <= '0;
      read_ctr_skip_q <= '0;
      read_tag_q <= '0;
      read_line_q <= '0;
      read_waits_q <= '0;
      write_waits_write_q <= '0;
      write_waits_read_q <= '0;
    end else begin
      for (int w = 0; w < WRITES; w++) begin
        if (write_end[w]) write_pending_q[w] <= 1'b0;
        if (mem_aw_fire && !trk_mem_aw.pass && trk_mem_aw.slot == WRITE_SLOT_W'(w)) begin
          write_aw_sent_q[w] <= 1'b1;
        end
        for (int v = 0; v < WRITES; v++) begin
          if (write_end[v]) write_waits_write_q[w][v] <= 1'b0;
        end
        for (int s = 0; s < N; s++) begin
          if (read_settled[s] || read_finish[s]) write_waits_read_q[w][s] <= 1'b0;
        end
      end
      for (int s = 0; s < N; s++) begin
        for (int w = 0; w < WRITES; w++) begin
          if (write_end[w]) read_waits_q[s][w] <= 1'b0;
        end
        if (read_data_now[s]) read_data_q[s] <= 1'b1;
        if (read_ctr_now[s]) begin
          read_ctr_q[s] <= 1'b1;
          read_ctr_skip_q[s] <= ctr_trk_rsp_i.err || ctr_trk_rsp_i.ctr == '0;
        end
        if (read_tag_now[s]) read_tag_q[s] <= 1'b1;
        if (read_finish[s]) read_valid_q[s] <= 1'b0;
      end
      if (ar_fire) begin
        read_valid_q[rd_alloc_slot] <= 1'b1;
        read_protected_q[rd_alloc_slot] <= ar_protected;
        read_line_q[rd_alloc_slot] <= ar_line;
        read_data_q[rd_alloc_slot] <= 1'b0;
        read_ctr_q[rd_alloc_slot] <= 1'b0;
        read_ctr_skip_q[rd_alloc_slot] <= 1'b0;
        read_tag_q[rd_alloc_slot] <= 1'b0;
        read_waits_q[rd_alloc_slot] <= alloc_read_waits;
      end
      if (aw_fire) begin
        write_valid_q[wr_alloc_slot[0]] <= 1'b1;
        write_protected_q[wr_alloc_slot[0]] <= aw_protected;
        write_line_q[wr_alloc_slot[0]] <= aw_line;
        write_aw_sent_q[wr_alloc_slot[0]] <= 1'b0;
        write_pending_q[wr_alloc_slot[0]] <= aw_protected;
        write_waits_write_q[wr_alloc_slot[0]] <= alloc_write_waits_write;
        write_waits_read_q[wr_alloc_slot[0]] <= alloc_write_waits_read;
      end
    end
  end

  // Free sides. Each answers only what it was asked, once.

  logic [SLOTS-1:0] ctr_open_q;
  logic [SLOTS-1:0][7:0] pad_open_q;
  logic [SLOTS-1:0] mac_open_q;
  logic [SLOTS-1:0] mac_mask_q;
  logic [SLOTS-1:0] mac_tag_q;
  logic [SLOTS-1:0] mac_data_q;
  logic [SLOTS-1:0] gen_open_q;
  logic [SLOTS-1:0][1:0] cache_open_q;
  logic [2:0] pad_index;
  logic [2:0] pad_rsp_index;

  assign pad_index = {trk_pad_req.dest.beat, trk_pad_req.dest.old_ctr};
  assign pad_rsp_index = {pad_trk_rsp_i.dest.beat, pad_trk_rsp_i.dest.old_ctr};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_open_q <= '0;
      pad_open_q <= '0;
      mac_open_q <= '0;
      mac_mask_q <= '0;
      mac_tag_q <= '0;
      mac_data_q <= '0;
      gen_open_q <= '0;
      cache_open_q <= '0;
    end else begin
      if (ctr_trk_valid_i) ctr_open_q[ctr_trk_rsp_i.slot] <= 1'b0;
      if (ctr_fire) ctr_open_q[trk_ctr_req.slot] <= 1'b1;
      if (pad_trk_valid_i) pad_open_q[pad_trk_rsp_i.dest.slot][pad_rsp_index] <= 1'b0;
      if (pad_fire) pad_open_q[trk_pad_req.dest.slot][pad_index] <= 1'b1;

      // a check result clears the slot, an open starts it again
      if (mac_trk_result_valid_i) begin
        mac_open_q[mac_trk_result_slot_i] <= 1'b0;
        mac_mask_q[mac_trk_result_slot_i] <= 1'b0;
        mac_tag_q[mac_trk_result_slot_i]  <= 1'b0;
        mac_data_q[mac_trk_result_slot_i] <= 1'b0;
      end
      if (trk_mac_open_valid) begin
        mac_open_q[trk_mac_open_slot] <= 1'b1;
        mac_mask_q[trk_mac_open_slot] <= 1'b0;
        mac_tag_q[trk_mac_open_slot]  <= 1'b0;
        mac_data_q[trk_mac_open_slot] <= 1'b0;
      end
      if (mask_fire) mac_mask_q[trk_mac_mask.slot] <= 1'b1;
      if (trk_mac_tag_valid) mac_tag_q[trk_mac_tag_slot] <= 1'b1;
      if (mem_data_r_valid_i && !mem_data_r_i.pass && mem_data_r_i.last) begin
        mac_data_q[mem_data_r_i.slot] <= 1'b1;
      end

      if (mac_trk_gen_valid_i) gen_open_q[mac_trk_gen_rsp_i.dest] <= 1'b0;
      if (gen_fire && trk_mac_gen_beat.beat == 2'd3) gen_open_q[trk_mac_gen_beat.dest] <= 1'b1;

      for (int t = 0; t < SLOTS; t++) begin
        cache_open_q[t] <= cache_open_q[t]
            + (cache_fire && trk_cache_req.tag == META_TAG_W'(t))
            - (cache_trk_rsp_valid_i && cache_trk_rsp_i.tag == META_TAG_W'(t));
      end
    end
  end

  // Memory: reads of one ID answered in order and one burst at a time, B after the last W beat

  logic [IDS-1:0][MEM_QUEUE-1:0][CHK_SLOT_W-1:0] mem_slot_q;
  logic [IDS-1:0][MEM_QUEUE-1:0][1:0] mem_len_q;
  logic [IDS-1:0][MEM_QUEUE-1:0] mem_pass_q;
  logic [IDS-1:0][$clog2(MEM_QUEUE+1)-1:0] mem_count_q;
  logic mem_burst_q;
  logic mem_burst_id_q;
  logic [1:0] mem_beat_q;
  logic mem_id;
  logic mem_last;

  logic [IDS-1:0][WRITES-1:0][WRITE_SLOT_W-1:0] b_slot_q;
  logic [IDS-1:0][1:0] b_count_q;
  logic [WRITES:0][WRITE_SLOT_W-1:0] w_order_q;
  logic [1:0] w_order_count_q;
  logic [1:0] w_ahead_q;
  logic [NUM_WRITE_TRACKERS-1:0] w_sent_q;
  logic mem_w_last;

  logic [IDS-1:0] mem_pop;
  logic [IDS-1:0] mem_push;
  logic [IDS-1:0] b_pop;
  logic [IDS-1:0] b_push;

  for (genvar id = 0; id < IDS; id++) begin : g_mem_queue
    assign mem_pop[id] = mem_data_r_valid_i && mem_last && mem_id == id[0];
    assign mem_push[id] = mem_ar_fire && trk_mem_ar.id[0] == id[0];
    assign b_pop[id] = mem_trk_b_valid_i && mem_b_pick_id_i == id[0];
    assign b_push[id] = mem_aw_fire && trk_mem_aw.id[0] == id[0];
  end

  assign mem_id = mem_burst_q ? mem_burst_id_q : mem_r_pick_id_i;
  assign mem_last = mem_beat_q == mem_len_q[mem_id][0];
  assign mem_w_last = mem_w_fire && trk_mem_w.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_slot_q <= '0;
      mem_len_q <= '0;
      mem_pass_q <= '0;
      mem_count_q <= '0;
      mem_burst_q <= 1'b0;
      mem_burst_id_q <= 1'b0;
      mem_beat_q <= '0;
      b_slot_q <= '0;
      b_count_q <= '0;
      w_order_q <= '0;
      w_order_count_q <= '0;
      w_ahead_q <= '0;
      w_sent_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (mem_pop[id]) begin
          for (int k = 0; k < MEM_QUEUE - 1; k++) begin
            mem_slot_q[id][k] <= mem_slot_q[id][k+1];
            mem_len_q[id][k]  <= mem_len_q[id][k+1];
            mem_pass_q[id][k] <= mem_pass_q[id][k+1];
          end
        end
        if (mem_push[id]) begin
          mem_slot_q[id][mem_count_q[id]-(mem_pop[id]?1 : 0)] <= trk_mem_ar.slot;
          mem_len_q[id][mem_count_q[id]-(mem_pop[id]?1 : 0)]  <= trk_mem_ar.len[1:0];
          mem_pass_q[id][mem_count_q[id]-(mem_pop[id]?1 : 0)] <= trk_mem_ar.pass;
        end
        mem_count_q[id] <= mem_count_q[id] + mem_push[id] - mem_pop[id];

        if (b_pop[id]) b_slot_q[id][0] <= b_slot_q[id][1];
        if (b_push[id]) b_slot_q[id][b_count_q[id]-(b_pop[id]?1 : 0)] <= trk_mem_aw.slot;
        b_count_q[id] <= b_count_q[id] + b_push[id] - b_pop[id];
      end
      if (mem_data_r_valid_i) begin
        mem_burst_q <= !mem_last;
        mem_burst_id_q <= mem_id;
        mem_beat_q <= mem_last ? '0 : mem_beat_q + 1'b1;
      end

      // W bursts follow the AW order, and may run ahead of their AW
      if (mem_w_last && w_order_count_q != '0) begin
        w_sent_q[w_order_q[0]] <= 1'b1;
        w_order_q[0] <= w_order_q[1];
        w_order_q[1] <= w_order_q[2];
      end
      if (mem_aw_fire) begin
        if (w_ahead_q != '0 || mem_w_last && w_order_count_q == '0) begin
          w_sent_q[trk_mem_aw.slot] <= 1'b1;
        end else begin
          w_order_q[w_order_count_q-(mem_w_last?1 : 0)] <= trk_mem_aw.slot;
        end
      end
      if (mem_trk_b_valid_i) w_sent_q[mem_trk_b_i.slot] <= 1'b0;
      w_order_count_q <= w_order_count_q
          + (mem_aw_fire && w_ahead_q == '0 && !(mem_w_last && w_order_count_q == '0))
          - (mem_w_last && w_order_count_q != '0);
      w_ahead_q <= w_ahead_q + (mem_w_last && w_order_count_q == '0 && !mem_aw_fire)
          - (mem_aw_fire && w_ahead_q != '0);
    end
  end

  // Environment rules

  always_comb begin
    assume (rst_ni == past_valid_q);

    // configuration: a 64 MiB region, protected, held still
    assume (cfg_i.protect);
    assume (!cfg_i.fail);
    assume (cfg_i.region_log2 == 6'd26);
    assume (cfg_i.region_base == 40'h00_4000_0000);
    assume (cfg_i.meta_base == 40'h00_8000_0000);
    assume (cfg_i.tree_depth == 4'd5);
    if (past_valid_q) assume (cfg_i == cfg_q);

    // upstream: two IDs, three lines, bursts of at most four beats, two writes at a time
    assume (s_axi_arid_i < S_ID_W'(IDS));
    assume (s_axi_awid_i < S_ID_W'(IDS));
    assume (ar_line == LINE_A || ar_line == LINE_B || ar_line == LINE_PASS);
    assume (aw_line == LINE_A || aw_line == LINE_B || aw_line == LINE_PASS);
    assume (s_axi_arlen_i < 8'd4);
    assume (s_axi_awlen_i < 8'd4);
    assume (!s_axi_awvalid_i || writes_open < 3'(WRITES));
    assume (!s_axi_arvalid_i || reads_open < 4'(READ_QUEUE));
    if (ar_hold_q) begin
      assume (s_axi_arvalid_i);
      assume ({s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i}
              == ar_held_q);
    end
    if (aw_hold_q) begin
      assume (s_axi_awvalid_i);
      assume ({s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i}
              == aw_held_q);
    end
    if (w_hold_q) begin
      assume (s_axi_wvalid_i);
      assume ({s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i} == w_held_q);
    end
    assume (!s_axi_wvalid_i || w_bursts_q != '0);
    assume (s_axi_wlast_i == (w_beat_q == w_len_q[0]));

    // counter manager: answers only open requests, never an overflow
    assume (!ctr_trk_valid_i || ctr_open_q[ctr_trk_rsp_i.slot]);
    assume (!ctr_trk_rsp_i.overflow);

    // pad engine, MAC engine and cache answer only what they were asked
    assume (!pad_trk_valid_i || pad_open_q[pad_trk_rsp_i.dest.slot][pad_rsp_index]);
    assume (!mac_trk_result_valid_i || mac_open_q[mac_trk_result_slot_i]
            && mac_mask_q[mac_trk_result_slot_i] && mac_tag_q[mac_trk_result_slot_i]
            && mac_data_q[mac_trk_result_slot_i]);
    assume (!mac_trk_gen_valid_i || gen_open_q[mac_trk_gen_rsp_i.dest]);
    assume (!cache_trk_rsp_valid_i || cache_open_q[cache_trk_rsp_i.tag] != '0);
    assume (!cache_trk_rsp_i.miss);

    // memory: the head read of the chosen ID, beats in order, pass-through beats on ready
    if (mem_data_r_valid_i) begin
      assume (mem_count_q[mem_id] != '0);
      assume (mem_data_r_i.slot == mem_slot_q[mem_id][0]);
      assume (mem_data_r_i.pass == mem_pass_q[mem_id][0]);
      assume (mem_data_r_i.beat == mem_beat_q);
      assume (mem_data_r_i.last == mem_last);
      assume (!mem_data_r_i.pass || trk_mem_pass_rready);
    end
    if (mem_trk_b_valid_i) begin
      assume (b_count_q[mem_b_pick_id_i] != '0);
      assume (mem_trk_b_i.slot == b_slot_q[mem_b_pick_id_i][0]);
      assume (w_sent_q[mem_trk_b_i.slot]);
    end

    // no page is blocked
    assume (!seq_trk_block_valid_i);
  end

`ifdef PROMPT_SIDES
  // Prompt sides: every ready is high and every side answers in the first cycle its interface
  // allows. Memory answers reads in the order it took them, so that no ID is passed over.

  localparam int unsigned ORDER_QUEUE = IDS * MEM_QUEUE;
  localparam int unsigned REQUEST_LIMIT = `REQUEST_LIMIT;
  localparam int unsigned REQUEST_WINDOW = `REQUEST_WINDOW;

  logic [ORDER_QUEUE-1:0] mem_order_q;
  logic [$clog2(ORDER_QUEUE+1)-1:0] mem_order_count_q;
  logic mem_order_pop;
  logic [SLOTS-1:0] mac_complete;
  logic [IDS-1:0] b_answerable;

  logic [2:0] requests_q;
  logic [3:0] window_q;
  logic window_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_q <= '0;
      window_q   <= '0;
    end else begin
      requests_q <= requests_q + 3'(ar_fire) + 3'(aw_fire);
      if (window_open) window_q <= window_q + 1'b1;
    end
  end

  assign window_open   = window_q < 4'(REQUEST_WINDOW);

  assign mem_order_pop = mem_data_r_valid_i && mem_last;
  assign mac_complete  = mac_open_q & mac_mask_q & mac_tag_q & mac_data_q;

  for (genvar id = 0; id < IDS; id++) begin : g_b_answerable
    assign b_answerable[id] = b_count_q[id] != '0 && w_sent_q[b_slot_q[id][0]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_order_q <= '0;
      mem_order_count_q <= '0;
    end else begin
      if (mem_order_pop) begin
        for (int k = 0; k < ORDER_QUEUE - 1; k++) mem_order_q[k] <= mem_order_q[k+1];
      end
      if (mem_ar_fire) begin
        mem_order_q[mem_order_count_q-(mem_order_pop?1 : 0)] <= trk_mem_ar.id[0];
      end
      mem_order_count_q <= mem_order_count_q + mem_ar_fire - mem_order_pop;
    end
  end

  always_comb begin
    assume (ctr_trk_ready_i);
    assume (pad_trk_ready_i);
    assume (mac_trk_mask_ready_i);
    assume (mac_trk_gen_ready_i);
    assume (cache_trk_req_ready_i);
    assume (mem_trk_ar_ready_i);
    assume (mem_trk_aw_ready_i);
    assume (mem_trk_w_ready_i);
    assume (s_axi_rready_i);
    assume (s_axi_bready_i);
    assume (s_axi_wvalid_i == (w_bursts_q != '0));

    assume (ctr_trk_valid_i == (ctr_open_q != '0));
    assume (pad_trk_valid_i == (pad_open_q != '0));
    assume (mac_trk_result_valid_i == (mac_complete != '0));
    assume (mac_trk_gen_valid_i == (gen_open_q != '0));
    assume (cache_trk_rsp_valid_i == (cache_open_q != '0));

    if (!mem_burst_q) assume (mem_order_count_q == '0 || mem_r_pick_id_i == mem_order_q[0]);
    assume (mem_data_r_valid_i == (mem_count_q[mem_id] != '0
                                   && (!mem_pass_q[mem_id][0] || trk_mem_pass_rready)));
    assume (mem_trk_b_valid_i == (b_answerable != '0));
    if (mem_trk_b_valid_i) assume (b_answerable[mem_b_pick_id_i]);

    // no errors from any side
    assume (!ctr_trk_rsp_i.err);
    assume (!cache_trk_rsp_i.err);
    assume (mem_data_r_i.resp == AXI_RESP_OKAY);
    assume (mem_trk_b_i.resp == AXI_RESP_OKAY);
    assume (mac_trk_result_match_i);

    // a few whole-line requests early in the run, with full or half strobes, always accepted
    assume (s_axi_araddr_i[LINE_OFFSET_W-1:0] == '0);
    assume (s_axi_awaddr_i[LINE_OFFSET_W-1:0] == '0);
    assume (s_axi_arsize_i == AXI_SIZE_W'(4));
    assume (s_axi_awsize_i == AXI_SIZE_W'(4));
    assume (s_axi_arburst_i == AXI_BURST_INCR);
    assume (s_axi_awburst_i == AXI_BURST_INCR);
    assume (ctrl_trk_accept_i);
    assume (s_axi_wstrb_i == '1 || s_axi_wstrb_i == AXI_STRB_W'(16'h00ff));
`ifndef ANY_TIME
    assume (4'(requests_q) + 4'(s_axi_arvalid_i) + 4'(s_axi_awvalid_i) <= 4'(REQUEST_LIMIT));
    assume (!s_axi_arvalid_i || ar_hold_q || window_open);
    assume (!s_axi_awvalid_i || aw_hold_q || window_open);
`endif

    // a four-beat write covers its line
    assume (!s_axi_wvalid_i || w_len_q[0] != 2'd3 || s_axi_wstrb_i == '1);

`ifdef SMALL_REQUESTS
    // ID 0, one protected and one pass-through line, one write at a time, data zero
    assume (s_axi_arid_i == '0);
    assume (s_axi_awid_i == '0);
    assume (ar_line == LINE_A || ar_line == LINE_PASS);
    assume (aw_line == LINE_A || aw_line == LINE_PASS);
    assume (!s_axi_awvalid_i || aw_hold_q || writes_open == '0);
    assume (s_axi_wdata_i == '0);
    assume (mem_data_r_i.data == '0);
    assume (pad_trk_rsp_i.pad == '0);
    assume (mac_trk_gen_rsp_i.tag == '0);
    assume (cache_trk_rsp_i.rdata == '0);
`endif
`ifdef SINGLE_BEAT
    assume (s_axi_arlen_i == '0);
    assume (s_axi_awlen_i == '0);
`endif
`ifdef ANSWERED_READ
    // a write of line A in the first cycle and a read of it in the second
    assume (s_axi_awvalid_i == (aw_hold_q || window_q == 4'd0));
    assume (s_axi_arvalid_i == (ar_hold_q || window_q == 4'd1));
    assume (aw_line == LINE_A);
    assume (ar_line == LINE_A);
`endif
  end

  // The unbounded tasks leave out the response-time checks
`ifndef ORDER_ONLY
  // Progress: the oldest open read and write of each ID are answered within the bound of its kind
  localparam int unsigned READ_BOUND = `READ_BOUND;
  localparam int unsigned PASS_READ_BOUND = `PASS_READ_BOUND;
  localparam int unsigned FULL_WRITE_BOUND = `FULL_WRITE_BOUND;
  localparam int unsigned PARTIAL_WRITE_BOUND = `PARTIAL_WRITE_BOUND;
  localparam int unsigned PASS_WRITE_BOUND = `PASS_WRITE_BOUND;

  typedef enum logic [1:0] {
    KIND_PASS    = 2'd0,
    KIND_FULL    = 2'd1,
    KIND_PARTIAL = 2'd2
  } kind_e;

  kind_e read_kind;
  kind_e write_kind;
  kind_e [IDS-1:0][READ_QUEUE-1:0] read_kind_q;
  kind_e [IDS-1:0][WRITES-1:0] write_kind_q;

  // a protected read is of the full kind, since it always reads its whole line
  assign read_kind  = ar_protected ? KIND_FULL : KIND_PASS;
  assign write_kind = !aw_protected ? KIND_PASS : s_axi_awlen_i == 8'd3 ? KIND_FULL : KIND_PARTIAL;

  logic [7:0] time_q;
  logic [IDS-1:0][READ_QUEUE-1:0][7:0] read_time_q;
  logic [IDS-1:0][WRITES-1:0][7:0] write_time_q;
  logic [IDS-1:0][7:0] read_age;
  logic [IDS-1:0][7:0] write_age;
  logic [IDS-1:0] write_pop;

  for (genvar id = 0; id < IDS; id++) begin : g_age
    assign write_pop[id] = b_fire && s_axi_bid[0] == id[0] && write_count_q[id] != '0;
    assign read_age[id]  = time_q - read_time_q[id][0];
    assign write_age[id] = time_q - write_time_q[id][0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
      read_time_q <= '0;
      write_time_q <= '0;
      read_kind_q <= '{default: KIND_PASS};
      write_kind_q <= '{default: KIND_PASS};
    end else begin
      if (time_q != '1) time_q <= time_q + 1'b1;
      for (int id = 0; id < IDS; id++) begin
        if (read_pop[id]) begin
          for (int k = 0; k < READ_QUEUE - 1; k++) begin
            read_time_q[id][k] <= read_time_q[id][k+1];
            read_kind_q[id][k] <= read_kind_q[id][k+1];
          end
        end
        if (read_push[id]) begin
          read_time_q[id][read_count_q[id]-(read_pop[id]?1 : 0)] <= time_q;
          read_kind_q[id][read_count_q[id]-(read_pop[id]?1 : 0)] <= read_kind;
        end
        if (write_pop[id]) begin
          write_time_q[id][0] <= write_time_q[id][1];
          write_kind_q[id][0] <= write_kind_q[id][1];
        end
        if (aw_fire && s_axi_awid_i[0] == id[0]) begin
          write_time_q[id][write_count_q[id]-(write_pop[id]?1 : 0)] <= time_q;
          write_kind_q[id][write_count_q[id]-(write_pop[id]?1 : 0)] <= write_kind;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // requests raised in the window are taken by its end, so the depth covers their bound
      if (!window_open) begin
        assert (!s_axi_arvalid_i || s_axi_arready);
        assert (!s_axi_awvalid_i || s_axi_awready);
      end
      for (int id = 0; id < IDS; id++) begin
        if (read_count_q[id] != '0) begin
          if (read_kind_q[id][0] == KIND_PASS) assert (read_age[id] < 8'(PASS_READ_BOUND));
          if (read_kind_q[id][0] == KIND_FULL) assert (read_age[id] < 8'(READ_BOUND));
        end
        if (write_count_q[id] != '0) begin
          if (write_kind_q[id][0] == KIND_PASS) assert (write_age[id] < 8'(PASS_WRITE_BOUND));
          if (write_kind_q[id][0] == KIND_FULL) assert (write_age[id] < 8'(FULL_WRITE_BOUND));
          if (write_kind_q[id][0] == KIND_PARTIAL) begin
            assert (write_age[id] < 8'(PARTIAL_WRITE_BOUND));
          end
        end
      end
    end
  end

`ifndef SINGLE_BEAT
  // Responses of each kind, for the bounds above
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (r_last_fire && read_kind_q[r_id][0] == KIND_PASS);
      cover (r_last_fire && read_kind_q[r_id][0] == KIND_FULL);
      cover (b_fire && write_kind_q[s_axi_bid[0]][0] == KIND_PASS);
      cover (b_fire && write_kind_q[s_axi_bid[0]][0] == KIND_FULL);
      cover (b_fire && write_kind_q[s_axi_bid[0]][0] == KIND_PARTIAL);
    end
  end
`endif
`endif
`endif

  // Properties

  logic [WRITE_SLOT_W-1:0] ctr_write_slot;
  logic [WRITE_SLOT_W-1:0] ar_write_slot;
  logic ctr_from_write;
  logic ar_from_write;
  logic [WRITES-1:0] write_waits;

  assign ctr_from_write = trk_ctr_req.slot >= chk_slot_t'(CHK_SLOT_WRITE_BASE);
  assign ctr_write_slot = WRITE_SLOT_W'(trk_ctr_req.slot);
  assign ar_from_write  = trk_mem_ar.slot >= chk_slot_t'(CHK_SLOT_WRITE_BASE);
  assign ar_write_slot  = WRITE_SLOT_W'(trk_mem_ar.slot);

  for (genvar w = 0; w < WRITES; w++) begin : g_write_waits
    assign write_waits[w] = write_waits_write_q[w] != '0 || write_waits_read_q[w] != '0;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // the small size holds: two write trackers in use, two IDs downstream
      assert (!wr_alloc_valid || wr_alloc_slot < WRITE_SLOT_W'(WRITES));
      assert (!mem_ar_fire || trk_mem_ar.id < S_ID_W'(IDS));
      assert (!mem_aw_fire || trk_mem_aw.id < S_ID_W'(IDS));

      // exactly one response per accepted request, R beats of one burst together
      assert (!r_fire || s_axi_rid < S_ID_W'(IDS) && read_count_q[r_id] != '0);
      assert (!r_fire || s_axi_rlast == (r_beat_q == read_len_q[r_id][0]));
      assert (!r_fire || !burst_open_q || r_id == burst_id_q);
      assert (!b_fire || s_axi_bid < S_ID_W'(IDS) && write_count_q[s_axi_bid[0]] != '0);

      // reads of one ID finish in request order
      assert (!rd_done_valid || rd_done_id < S_ID_W'(IDS) && done_count_q[rd_done_id[0]] != '0
              && done_slot_q[rd_done_id[0]][0] == rd_done_slot);

      // no data read of a protected line before an older write to it has its response
      if (mem_ar_fire && !trk_mem_ar.pass && !ar_from_write) begin
        assert (rd_alloc_valid && rd_alloc_slot == READ_SLOT_W'(trk_mem_ar.slot)
                ? alloc_read_waits == '0 : read_waits_q[READ_SLOT_W'(trk_mem_ar.slot)] == '0);
      end

      // a younger write touches neither counter nor memory before the older requests of
      // its line are through
      if (ctr_fire && ctr_from_write) assert (!write_waits[ctr_write_slot[0]]);
      if (mem_ar_fire && ar_from_write) assert (!write_waits[ar_write_slot[0]]);
      if (mem_aw_fire && !trk_mem_aw.pass) assert (!write_waits[trk_mem_aw.slot[0]]);

      // a write that has ended sends nothing downstream
      if (mem_aw_fire && !trk_mem_aw.pass) assert (write_pending_q[trk_mem_aw.slot[0]]);
    end
  end

  // A write accepted, its increment sent, a read of its line accepted behind it, the read answered
  logic [WRITES-1:0] write_increment_q;
  logic [WRITES-1:0] increment_now;
  logic [N-1:0] read_behind_increment_q;

  for (genvar w = 0; w < WRITES; w++) begin : g_increment
    assign increment_now[w] = ctr_fire && ctr_from_write && trk_ctr_req.op == CTR_OP_INCREMENT
        && ctr_write_slot[0] == w[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_increment_q <= '0;
      read_behind_increment_q <= '0;
    end else begin
      write_increment_q <= write_increment_q | increment_now;
      if (aw_fire) write_increment_q[wr_alloc_slot[0]] <= 1'b0;
      for (int s = 0; s < N; s++) begin
        if ((read_waits_q[s] & increment_now) != '0) read_behind_increment_q[s] <= 1'b1;
      end
      if (ar_fire) begin
        read_behind_increment_q[rd_alloc_slot] <= (alloc_read_waits & write_increment_q) != '0;
      end
    end
  end

  // Reads accepted behind a pending write to their line
  logic [N-1:0] read_behind_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_behind_write_q <= '0;
    end else if (ar_fire) begin
      read_behind_write_q[rd_alloc_slot] <= alloc_read_waits != '0;
    end
  end

`ifdef ANSWERED_READ
  // The answer of a read that waited behind a write, alone, so that the trace is the only target
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (r_last_fire && s_axi_rresp == AXI_RESP_OKAY && read_behind_write_q[r_finished_slot]);
    end
  end
`else
  // Reachability of the interesting cases
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (r_last_fire && s_axi_rresp == AXI_RESP_OKAY && read_protected_q[r_finished_slot]);
      cover (b_fire && s_axi_bresp == AXI_RESP_OKAY);
      cover (ctr_fire && ctr_from_write && trk_ctr_req.op == CTR_OP_INCREMENT);
      cover (ctr_fire && ctr_from_write);
      cover (ar_fire && alloc_read_waits != '0);
      cover (aw_fire && alloc_write_waits_read != '0);
      cover (r_last_fire && s_axi_rresp == AXI_RESP_OKAY
             && read_behind_increment_q[r_finished_slot]);
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{s_axi_bresp, s_axi_rdata, s_axi_rresp, trk_ctrl_idle, trk_mac_mask,
                            trk_mac_tag, trk_mem_w.data, trk_mem_w.strb, trk_ctrl_fault_valid,
                            trk_ctrl_fault, trk_seq_ovf_valid, trk_seq_ovf_page,
                            trk_seq_page_busy, trk_ctrl_decrypted_lines, write_valid_q,
                            mac_trk_result_match_i, seq_trk_block_page_i, seq_trk_ovf_ready_i};

endmodule
