// Test-plan cover points seen at the ports and units of bm_top, bound into bm_top
module bm_top_cover
  import bm_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        s_axi_awvalid_i,
    input logic                        s_axi_awready_o,
    input logic                        s_axi_bvalid_o,
    input logic                        s_axi_bready_i,
    input logic   [               1:0] s_axi_bresp_o,
    input logic                        s_axi_rvalid_o,
    input logic                        s_axi_rready_i,
    input logic   [               1:0] s_axi_rresp_o,
    input logic                        s_axi_rlast_o,
    input logic                        m_axi_arvalid_o,
    input logic                        m_axi_arready_i,
    input logic   [        M_ID_W-1:0] m_axi_arid_o,
    input logic   [    AXI_ADDR_W-1:0] m_axi_araddr_o,
    input logic                        m_axi_awvalid_o,
    input logic                        m_axi_awready_i,
    input logic   [        M_ID_W-1:0] m_axi_awid_o,
    input logic   [    AXI_ADDR_W-1:0] m_axi_awaddr_o,
    input logic                        psel_i,
    input logic                        penable_i,
    input logic                        pwrite_i,
    input logic   [              11:0] paddr_i,
    input logic   [              31:0] pwdata_i,
    input logic                        pready_o,
    input logic                        pslverr_o,
    input logic   [              31:0] prdata_o,
    input logic                        fail_i,
    input cfg_t                        ctrl_cfg,
    input logic   [NUM_FAULT_SRCS-1:0] src_ctrl_fault_valid,
    input fault_t                      src_ctrl_fault      [NUM_FAULT_SRCS],
    input logic                        trk_ctrl_idle,
    input logic                        seq_ctrl_busy
);

  localparam logic [11:0] REG_CTRL = 12'h004;

  // Fault types by source

  logic [NUM_FAULT_SRCS-1:0] fault_seen;

  for (genvar i = 0; i < NUM_FAULT_SRCS; i++) begin : g_fault
    assign fault_seen[i] = rst_ni && src_ctrl_fault_valid[i];
  end

  covergroup fault_cg with function sample (int unsigned source, fault_type_e fault_type);
    option.per_instance = 1;
    type_any_source: coverpoint fault_type {
      bins data_tag = {FAULT_DATA_TAG};
      bins data_resp = {FAULT_DATA_RESP};
      bins meta_read = {FAULT_META_READ};
      bins meta_write = {FAULT_META_WRITE};
      bins tree_verify = {FAULT_TREE_VERIFY};
      bins tree_update = {FAULT_TREE_UPDATE};
      bins major_wrap = {FAULT_MAJOR_WRAP};
    }
    reenc_type: coverpoint fault_type iff (source == FAULT_SRC_REENC) {
      bins data_tag = {FAULT_DATA_TAG}; bins data_resp = {FAULT_DATA_RESP};
    }
  endgroup

  covergroup tree_fault_cg with function sample (logic [TREE_LEVEL_W-1:0] level);
    option.per_instance = 1;
    verify_level: coverpoint level {
      bins level_0 = {0};
      bins level_1 = {1};
      bins level_2 = {2};
      bins level_3 = {3};
      bins level_4 = {4};
    }
  endgroup

  fault_cg fault_cover = new();
  tree_fault_cg tree_fault_cover = new();

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_FAULT_SRCS; i++) begin
      if (fault_seen[i]) begin
        fault_cover.sample(i, src_ctrl_fault[i].fault_type);
        if (src_ctrl_fault[i].fault_type == FAULT_TREE_VERIFY) begin
          tree_fault_cover.sample(src_ctrl_fault[i].level);
        end
      end
    end
  end

  // Responses at the ports

  logic region_active;
  logic fail_taken;

  assign region_active = ctrl_cfg.protect && !ctrl_cfg.fail;
  assign fail_taken = fail_i && region_active;

  covergroup response_cg @(posedge clk_i);
    option.per_instance = 1;
    read_resp: coverpoint s_axi_rresp_o iff (rst_ni && s_axi_rvalid_o && s_axi_rready_i &&
                                            s_axi_rlast_o && ctrl_cfg.protect) {
      bins slverr = {AXI_RESP_SLVERR}; bins decerr = {AXI_RESP_DECERR};
    }
    write_resp: coverpoint s_axi_bresp_o iff (rst_ni && s_axi_bvalid_o && s_axi_bready_i &&
                                             ctrl_cfg.protect) {
      bins slverr = {AXI_RESP_SLVERR}; bins decerr = {AXI_RESP_DECERR};
    }
    fail_state_read: coverpoint s_axi_rresp_o iff (rst_ni && s_axi_rvalid_o && s_axi_rready_i &&
                                                   s_axi_rlast_o && ctrl_cfg.fail) {
      bins slverr = {AXI_RESP_SLVERR};
    }
    fail_input: coverpoint fail_taken iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  // Tree levels reached by engine reads and writes

  function automatic int tree_level_of(logic [AXI_ADDR_W-1:0] addr);
    line_addr_t line;
    int level;
    line  = addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    level = (line >= ctrl_cfg.ctr_base_line) ? 0 : -1;
    for (int k = 1; k < TREE_DEPTH_MAX; k++) begin
      if (k < int'(ctrl_cfg.tree_depth) && line >= ctrl_cfg.tree_base_line[k]) level = k;
    end
    return level;
  endfunction

  covergroup tree_level_cg with function sample (int level, logic write);
    option.per_instance = 1;
    read_level: coverpoint level iff (!write) {
      bins level_0 = {0};
      bins level_1 = {1};
      bins level_2 = {2};
      bins level_3 = {3};
      bins level_4 = {4};
      bins level_5 = {5};
      bins level_6 = {6};
      bins level_7 = {7};
    }
    write_level: coverpoint level iff (write) {
      bins level_0 = {0};
      bins level_1 = {1};
      bins level_2 = {2};
      bins level_3 = {3};
      bins level_4 = {4};
      bins level_5 = {5};
      bins level_6 = {6};
      bins level_7 = {7};
    }
  endgroup

  tree_level_cg tree_level_cover = new();

  always_ff @(posedge clk_i) begin
    if (rst_ni && ctrl_cfg.protect) begin
      if (m_axi_arvalid_o && m_axi_arready_i && m_axi_arid_o[M_ID_W-1]) begin
        tree_level_cover.sample(tree_level_of(m_axi_araddr_o), 1'b0);
      end
      if (m_axi_awvalid_o && m_axi_awready_i && m_axi_awid_o[M_ID_W-1]) begin
        tree_level_cover.sample(tree_level_of(m_axi_awaddr_o), 1'b1);
      end
    end
  end

  // Mode changes and resets under traffic

  logic ctrl_write;
  logic enable_under_traffic;
  logic disable_under_traffic;
  logic fail_under_traffic;
  logic fail_q;
  logic reenc_busy_q;
  logic reset_during_reenc;

  assign ctrl_write = rst_ni && psel_i && penable_i && pready_o && pwrite_i && !pslverr_o &&
      paddr_i == REG_CTRL;
  assign enable_under_traffic = ctrl_write && !pwdata_i[0] && !ctrl_cfg.protect && !trk_ctrl_idle;
  assign disable_under_traffic = ctrl_write && pwdata_i[0] && region_active && !trk_ctrl_idle;
  assign fail_under_traffic = rst_ni && ctrl_cfg.fail && !fail_q && !trk_ctrl_idle;

  // Unreset on purpose, so that the cycle in which the reset arrives still sees the old state.
  always_ff @(posedge clk_i) begin
    fail_q <= ctrl_cfg.fail;
    reenc_busy_q <= rst_ni && seq_ctrl_busy;
  end

  assign reset_during_reenc = !rst_ni && reenc_busy_q;

  covergroup mode_cg @(posedge clk_i);
    option.per_instance = 1;
    enable_under_traffic: coverpoint enable_under_traffic {bins hit = {1'b1};}
    disable_under_traffic: coverpoint disable_under_traffic {bins hit = {1'b1};}
    fail_under_traffic: coverpoint fail_under_traffic {bins hit = {1'b1};}
    reset_during_reenc: coverpoint reset_during_reenc {bins hit = {1'b1};}
  endgroup

  response_cg response_cover = new();
  mode_cg mode_cover = new();

  // Wiping and the fail state under writes

  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam int unsigned STATUS_WIPING = 5;

  logic status_read;
  logic [7:0] writes_open_q;
  logic fail_with_writes;

  assign status_read = rst_ni && psel_i && penable_i && pready_o && !pwrite_i && !pslverr_o &&
      paddr_i == REG_STATUS && prdata_o[STATUS_WIPING];
  assign fail_with_writes = rst_ni && ctrl_cfg.fail && !fail_q && writes_open_q != '0;

  // Upstream writes between their AW and their B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open_q <= '0;
    end else if ((s_axi_awvalid_i && s_axi_awready_o) != (s_axi_bvalid_o && s_axi_bready_i)) begin
      writes_open_q <= s_axi_awvalid_i && s_axi_awready_o ? writes_open_q + 1'b1 :
          writes_open_q - 1'b1;
    end
  end

  covergroup wipe_cg @(posedge clk_i);
    option.per_instance = 1;
    wiping_seen: coverpoint prdata_o[1:0] iff (status_read) {
      bins leaving_protection = {2'd1}; bins fail_state = {2'd2};
    }
    fail_with_writes: coverpoint fail_with_writes {bins hit = {1'b1};}
  endgroup

  wipe_cg wipe_cover = new();

endmodule
