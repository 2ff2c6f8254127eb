// Memory port assertions, bound into bm_mem_port
module bm_mem_port_checker
  import bm_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      ctrl_fail_i,
    input logic                      m_axi_awvalid_o,
    input logic                      m_axi_awready_i,
    input logic   [      M_ID_W-1:0] m_axi_awid_o,
    input logic   [  AXI_ADDR_W-1:0] m_axi_awaddr_o,
    input logic   [   AXI_LEN_W-1:0] m_axi_awlen_o,
    input logic   [  AXI_SIZE_W-1:0] m_axi_awsize_o,
    input logic   [             1:0] m_axi_awburst_o,
    input logic                      m_axi_awlock_o,
    input logic   [             3:0] m_axi_awcache_o,
    input logic   [             2:0] m_axi_awprot_o,
    input logic   [             3:0] m_axi_awqos_o,
    input logic                      m_axi_wvalid_o,
    input logic                      m_axi_wready_i,
    input logic   [  AXI_DATA_W-1:0] m_axi_wdata_o,
    input logic   [  AXI_STRB_W-1:0] m_axi_wstrb_o,
    input logic                      m_axi_wlast_o,
    input logic                      m_axi_bvalid_i,
    input logic                      m_axi_bready_o,
    input logic   [      M_ID_W-1:0] m_axi_bid_i,
    input logic   [             1:0] m_axi_bresp_i,
    input logic                      m_axi_arvalid_o,
    input logic                      m_axi_arready_i,
    input logic   [      M_ID_W-1:0] m_axi_arid_o,
    input logic   [  AXI_ADDR_W-1:0] m_axi_araddr_o,
    input logic   [   AXI_LEN_W-1:0] m_axi_arlen_o,
    input logic   [  AXI_SIZE_W-1:0] m_axi_arsize_o,
    input logic   [             1:0] m_axi_arburst_o,
    input logic                      m_axi_arlock_o,
    input logic   [             3:0] m_axi_arcache_o,
    input logic   [             2:0] m_axi_arprot_o,
    input logic   [             3:0] m_axi_arqos_o,
    input logic                      m_axi_rvalid_i,
    input logic                      m_axi_rready_o,
    input logic   [      M_ID_W-1:0] m_axi_rid_i,
    input logic   [  AXI_DATA_W-1:0] m_axi_rdata_i,
    input logic   [             1:0] m_axi_rresp_i,
    input logic                      m_axi_rlast_i,
    input logic                      trk_mem_ar_valid_i,
    input dn_ar_t                    trk_mem_ar_i,
    input logic                      mem_trk_ar_ready_o,
    input logic                      mem_trk_ar_shown_o,
    input dn_aw_t                    trk_mem_aw_i,
    input logic                      mem_trk_aw_ready_o,
    input logic                      ar_drop_trk,
    input logic                      mem_data_r_valid_o,
    input logic                      trk_mem_pass_rready_i,
    input logic                      mac_mem_rready_hold_i,
    input logic   [NUM_ENG_SRCS-1:0] mem_eng_r_valid_o,
    input logic                      mem_trk_b_valid_o,
    input logic   [NUM_ENG_SRCS-1:0] mem_eng_b_valid_o,
    input logic                      mem_ctrl_eng_idle_o,
    input logic                      eng_ar_stage_valid_q,
    input logic                      ar_take_trk,
    input logic                      aw_take,
    input logic                      w_order_push_ready,
    input logic                      w_order_valid,
    input logic                      w_order_pop,
    input logic                      w_take,
    input logic                      rd_head_valid,
    input logic                      rd_head_pass,
    input logic                      wr_head_valid,
    input logic                      trk_mem_aw_valid_i,
    input logic                      trk_mem_w_valid_i,
    input logic   [NUM_ENG_SRCS-1:0] eng_mem_ar_valid_i,
    input logic   [NUM_ENG_SRCS-1:0] eng_mem_aw_valid_i,
    input logic   [NUM_ENG_SRCS-1:0] eng_mem_w_valid_i,
    input logic                      eng_ar_stage_load,
    input logic                      eng_ar_direct,
    input logic                      ar_take_eng,
    input logic                      clock_enable
);

  localparam int unsigned NUM_M_IDS = 2 ** M_ID_W;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned BURST_W = AXI_LEN_W + 1;

  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;
  logic r_data;
  logic b_data;

  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_o && m_axi_wready_i;
  assign r_fire  = m_axi_rvalid_i && m_axi_rready_o;
  assign b_fire  = m_axi_bvalid_i && m_axi_bready_o;
  assign r_data  = !m_axi_rid_i[M_ID_W-1];
  assign b_data  = !m_axi_bid_i[M_ID_W-1];

  default clocking @(posedge clk_i);
  endclocking

  // The assertions sample rst_ni synchronously while the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Outstanding transactions per downstream ID
  logic [NUM_M_IDS-1:0][COUNT_W-1:0] rd_count_q;
  logic [NUM_M_IDS-1:0][COUNT_W-1:0] wr_count_q;
  logic [COUNT_W-1:0] rd_total_q;
  logic [COUNT_W-1:0] wr_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q <= '0;
      wr_count_q <= '0;
      rd_total_q <= '0;
      wr_total_q <= '0;
    end else begin
      if (ar_fire) begin
        rd_count_q[m_axi_arid_o] <= rd_count_q[m_axi_arid_o] + 1'b1;
      end
      if (r_fire && m_axi_rlast_i) begin
        rd_count_q[m_axi_rid_i] <= rd_count_q[m_axi_rid_i] - 1'b1
            + COUNT_W'(ar_fire && m_axi_arid_o == m_axi_rid_i);
      end
      if (aw_fire) begin
        wr_count_q[m_axi_awid_o] <= wr_count_q[m_axi_awid_o] + 1'b1;
      end
      if (b_fire) begin
        wr_count_q[m_axi_bid_i] <= wr_count_q[m_axi_bid_i] - 1'b1
            + COUNT_W'(aw_fire && m_axi_awid_o == m_axi_bid_i);
      end
      rd_total_q <= rd_total_q + COUNT_W'(ar_fire) - COUNT_W'(r_fire && m_axi_rlast_i);
      wr_total_q <= wr_total_q + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
    end
  end

  // W bursts against AW lengths, matched in order
  logic [BURST_W-1:0] aw_len_queue[$];
  logic [BURST_W-1:0] w_len_queue[$];
  logic [BURST_W-1:0] w_beats_q;
  logic w_order_mismatch_q;
  int unsigned aw_loaded_q;
  int unsigned w_bursts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_len_queue.delete();
      w_len_queue.delete();
      w_beats_q <= '0;
      w_order_mismatch_q <= 1'b0;
      aw_loaded_q <= 0;
      w_bursts_q <= 0;
    end else begin
      if (aw_take) begin
        aw_loaded_q <= aw_loaded_q + 1;
      end
      if (aw_fire) begin
        aw_len_queue.push_back(BURST_W'(m_axi_awlen_o) + 1'b1);
      end
      if (w_fire) begin
        w_beats_q <= m_axi_wlast_o ? '0 : w_beats_q + 1'b1;
        if (m_axi_wlast_o) begin
          w_len_queue.push_back(w_beats_q + 1'b1);
          w_bursts_q <= w_bursts_q + 1;
        end
      end
      w_order_mismatch_q <= 1'b0;
      if (aw_len_queue.size() > 0 && w_len_queue.size() > 0) begin
        w_order_mismatch_q <= (aw_len_queue[0] != w_len_queue[0]);
        void'(aw_len_queue.pop_front());
        void'(w_len_queue.pop_front());
      end
    end
  end

  // Engine fills and write-backs of one line never overlap. An engine ID is unique while
  // outstanding, so each one keeps the line it moves. A response in the handshake cycle still
  // counts as outstanding.
  localparam int unsigned LINE_W = AXI_ADDR_W - LINE_OFFSET_W;

  logic [NUM_M_IDS-1:0] eng_rd_busy_q;
  logic [NUM_M_IDS-1:0] eng_wr_busy_q;
  logic [NUM_M_IDS-1:0][LINE_W-1:0] eng_rd_line_q;
  logic [NUM_M_IDS-1:0][LINE_W-1:0] eng_wr_line_q;
  logic fill_meets_write;
  logic write_meets_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_rd_busy_q <= '0;
      eng_wr_busy_q <= '0;
    end else begin
      if (r_fire && !r_data && m_axi_rlast_i) eng_rd_busy_q[m_axi_rid_i] <= 1'b0;
      if (ar_fire && m_axi_arid_o[M_ID_W-1]) eng_rd_busy_q[m_axi_arid_o] <= 1'b1;
      if (b_fire && !b_data) eng_wr_busy_q[m_axi_bid_i] <= 1'b0;
      if (aw_fire && m_axi_awid_o[M_ID_W-1]) eng_wr_busy_q[m_axi_awid_o] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire && m_axi_arid_o[M_ID_W-1]) begin
      eng_rd_line_q[m_axi_arid_o] <= m_axi_araddr_o[AXI_ADDR_W-1:LINE_OFFSET_W];
    end
    if (aw_fire && m_axi_awid_o[M_ID_W-1]) begin
      eng_wr_line_q[m_axi_awid_o] <= m_axi_awaddr_o[AXI_ADDR_W-1:LINE_OFFSET_W];
    end
  end

  always_comb begin
    fill_meets_write = 1'b0;
    write_meets_fill = 1'b0;
    for (int i = 0; i < NUM_M_IDS; i++) begin
      if (eng_wr_busy_q[i] && eng_wr_line_q[i] == m_axi_araddr_o[AXI_ADDR_W-1:LINE_OFFSET_W]) begin
        fill_meets_write = 1'b1;
      end
      if (eng_rd_busy_q[i] && eng_rd_line_q[i] == m_axi_awaddr_o[AXI_ADDR_W-1:LINE_OFFSET_W]) begin
        write_meets_fill = 1'b1;
      end
    end
  end

  a_fill_after_write_back :
  assert property (ar_fire && m_axi_arid_o[M_ID_W-1] |-> !fill_meets_write);

  a_write_back_after_fill :
  assert property (aw_fire && m_axi_awid_o[M_ID_W-1] |-> !write_meets_fill);

  // Handshake stability
  a_ar_stable :
  assert property (m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(
      {
        m_axi_arid_o,
        m_axi_araddr_o,
        m_axi_arlen_o,
        m_axi_arsize_o,
        m_axi_arburst_o,
        m_axi_arlock_o,
        m_axi_arcache_o,
        m_axi_arprot_o,
        m_axi_arqos_o
      }
  ));

  a_aw_stable :
  assert property (m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      {
        m_axi_awid_o,
        m_axi_awaddr_o,
        m_axi_awlen_o,
        m_axi_awsize_o,
        m_axi_awburst_o,
        m_axi_awlock_o,
        m_axi_awcache_o,
        m_axi_awprot_o,
        m_axi_awqos_o
      }
  ));

  a_w_stable :
  assert property (m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ));

  a_r_stable :
  assert property (m_axi_rvalid_i && !m_axi_rready_o |=> m_axi_rvalid_i && $stable(
      {m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}
  ));

  a_b_stable :
  assert property (m_axi_bvalid_i && !m_axi_bready_o |=> m_axi_bvalid_i && $stable(
      {m_axi_bid_i, m_axi_bresp_i}
  ));

  // W order
  a_w_in_aw_order :
  assert property (!w_order_mismatch_q);

  a_w_after_aw_accepted :
  assert property (w_fire && m_axi_wlast_o |-> aw_loaded_q > w_bursts_q);

  a_w_order_no_overflow :
  assert property (aw_take |-> w_order_push_ready);

  a_w_order_no_underflow :
  assert property (w_order_pop |-> w_order_valid && w_take);

  // Responses only for outstanding IDs
  a_r_id_outstanding :
  assert property (m_axi_rvalid_i |-> rd_count_q[m_axi_rid_i] != '0);

  a_b_id_outstanding :
  assert property (m_axi_bvalid_i |-> wr_count_q[m_axi_bid_i] != '0);

  a_r_data_has_slot :
  assert property (r_fire && r_data |-> rd_head_valid);

  a_b_data_has_slot :
  assert property (b_fire && b_data |-> wr_head_valid);

  // Routing
  a_r_routed_once :
  assert property (r_fire |-> $countones({mem_data_r_valid_o, mem_eng_r_valid_o}) == 1);

  a_b_routed_once :
  assert property (b_fire |-> $countones({mem_trk_b_valid_o, mem_eng_b_valid_o}) == 1);

  a_no_r_without_fire :
  assert property (!r_fire |-> !mem_data_r_valid_o && mem_eng_r_valid_o == '0);

  a_no_b_without_fire :
  assert property (!b_fire |-> !mem_trk_b_valid_o && mem_eng_b_valid_o == '0);

  // RREADY and BREADY
  a_rready_idle :
  assert property (rd_total_q == '0 |-> !m_axi_rready_o);

  a_rready_pass :
  assert property (rd_total_q != '0 && m_axi_rvalid_i && r_data && rd_head_pass
      |-> m_axi_rready_o == trk_mem_pass_rready_i);

  a_rready_protected :
  assert property (rd_total_q != '0 && !(m_axi_rvalid_i && r_data && rd_head_pass)
      |-> m_axi_rready_o == !mac_mem_rready_hold_i);

  a_bready :
  assert property (m_axi_bready_o == (wr_total_q != '0));

  // Tracker fast path and engine turns
  a_ar_fast_path :
  assert property (trk_mem_ar_valid_i && mem_trk_ar_ready_o && !ar_drop_trk
      |-> m_axi_arvalid_o && m_axi_arready_i && {
      m_axi_arid_o,
      m_axi_araddr_o,
      m_axi_arlen_o,
      m_axi_arsize_o,
      m_axi_arburst_o,
      m_axi_arlock_o,
      m_axi_arcache_o,
      m_axi_arprot_o,
      m_axi_arqos_o
  } == {
      M_ID_W'(trk_mem_ar_i.id),
      trk_mem_ar_i.addr,
      trk_mem_ar_i.len,
      trk_mem_ar_i.size,
      trk_mem_ar_i.burst,
      trk_mem_ar_i.lock,
      trk_mem_ar_i.cache,
      trk_mem_ar_i.prot,
      trk_mem_ar_i.qos
  });

  a_ar_ready_when_free :
  assert property (m_axi_arready_i && !(m_axi_arvalid_o && m_axi_arid_o[M_ID_W-1])
      |-> mem_trk_ar_ready_o);

  a_ar_ready_only_with_port :
  assert property (mem_trk_ar_ready_o && !ar_drop_trk |-> m_axi_arready_i);

  a_ar_shown :
  assert property (mem_trk_ar_shown_o == !(m_axi_arvalid_o && m_axi_arid_o[M_ID_W-1]));

  // Fail state. A protected tracker read that m_axi does not show is dropped, one that it shows
  // is never dropped, and no protected tracker AW is taken.
  a_fail_drops_hidden_read :
  assert property (ctrl_fail_i && trk_mem_ar_valid_i && !trk_mem_ar_i.pass
      && !mem_trk_ar_shown_o |-> ar_drop_trk && mem_trk_ar_ready_o);

  a_drop_only_hidden :
  assert property (ar_drop_trk |-> ctrl_fail_i && !mem_trk_ar_shown_o && !trk_mem_ar_i.pass
      && !ar_take_trk);

  a_fail_takes_no_protected_aw :
  assert property (ctrl_fail_i && trk_mem_aw_valid_i && !trk_mem_aw_i.pass |-> !mem_trk_aw_ready_o);

  c_fail_drops_read :
  cover property (ar_drop_trk);

  c_fail_refuses_aw :
  cover property (ctrl_fail_i && trk_mem_aw_valid_i && !trk_mem_aw_i.pass);

  a_engine_waits_for_shown_read :
  assert property (trk_mem_ar_valid_i && !m_axi_arready_i && !m_axi_arid_o[M_ID_W-1]
      |-> !ar_take_eng && !eng_ar_direct);

  // Unit clock gate
  localparam int unsigned IDLE_CYCLES = 16;

  logic quiet;

  assign quiet = !trk_mem_ar_valid_i && !trk_mem_aw_valid_i && !trk_mem_w_valid_i
      && eng_mem_ar_valid_i == '0 && eng_mem_aw_valid_i == '0 && eng_mem_w_valid_i == '0
      && !m_axi_rvalid_i && !m_axi_bvalid_i && !ar_fire && !aw_fire && !w_fire;

  a_gate_covers_ar :
  assert property (ar_take_trk || ar_take_eng || eng_ar_stage_load || eng_ar_direct || ar_fire
      |-> clock_enable);

  a_gate_covers_aw_w :
  assert property (aw_take || aw_fire || w_take || w_order_pop || w_fire |-> clock_enable);

  a_gate_covers_responses :
  assert property (r_fire || b_fire |-> clock_enable);

  /* verilator lint_off TICKCOUNT */
  a_gate_closes_when_quiet :
  assert property (quiet [* IDLE_CYCLES] |-> !clock_enable);
  /* verilator lint_on TICKCOUNT */

  c_gate_closed_with_reads_out :
  cover property (!clock_enable && rd_total_q != '0);

  // Known control outputs
  a_outputs_known :
  assert property (!$isunknown(
      {
        m_axi_arvalid_o,
        m_axi_awvalid_o,
        m_axi_wvalid_o,
        m_axi_rready_o,
        m_axi_bready_o,
        mem_trk_ar_ready_o,
        mem_ctrl_eng_idle_o
      }
  ));

  // Cover points
  c_engine_turn_after_tracker_read :
  cover property (ar_take_trk && ar_take_eng);

  c_pass_beat_stalled :
  cover property (m_axi_rvalid_i && r_data && rd_head_pass && !m_axi_rready_o);

  c_hold_stalls_beat :
  cover property (m_axi_rvalid_i && mac_mem_rready_hold_i && !m_axi_rready_o);

  c_w_order_full :
  cover property (!w_order_push_ready);

  logic unused_checker_inputs;
  assign unused_checker_inputs = ^{trk_mem_ar_i.slot};

endmodule
