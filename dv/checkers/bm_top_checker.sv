// Handshake rules at the ports of bm_top
module bm_top_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic s_axi_awvalid_i,
    input logic s_axi_awready_o,
    input logic [5:0] s_axi_awid_i,
    input logic [39:0] s_axi_awaddr_i,
    input logic [7:0] s_axi_awlen_i,
    input logic [2:0] s_axi_awsize_i,
    input logic [1:0] s_axi_awburst_i,
    input logic s_axi_awlock_i,
    input logic [3:0] s_axi_awcache_i,
    input logic [2:0] s_axi_awprot_i,
    input logic [3:0] s_axi_awqos_i,
    input logic s_axi_wvalid_i,
    input logic s_axi_wready_o,
    input logic [127:0] s_axi_wdata_i,
    input logic [15:0] s_axi_wstrb_i,
    input logic s_axi_wlast_i,
    input logic s_axi_bvalid_o,
    input logic s_axi_bready_i,
    input logic [5:0] s_axi_bid_o,
    input logic [1:0] s_axi_bresp_o,
    input logic s_axi_arvalid_i,
    input logic s_axi_arready_o,
    input logic [5:0] s_axi_arid_i,
    input logic [39:0] s_axi_araddr_i,
    input logic [7:0] s_axi_arlen_i,
    input logic [2:0] s_axi_arsize_i,
    input logic [1:0] s_axi_arburst_i,
    input logic s_axi_arlock_i,
    input logic [3:0] s_axi_arcache_i,
    input logic [2:0] s_axi_arprot_i,
    input logic [3:0] s_axi_arqos_i,
    input logic s_axi_rvalid_o,
    input logic s_axi_rready_i,
    input logic [5:0] s_axi_rid_o,
    input logic [127:0] s_axi_rdata_o,
    input logic [1:0] s_axi_rresp_o,
    input logic s_axi_rlast_o,
    input logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    input logic [7:0] m_axi_awid_o,
    input logic [39:0] m_axi_awaddr_o,
    input logic [7:0] m_axi_awlen_o,
    input logic [2:0] m_axi_awsize_o,
    input logic [1:0] m_axi_awburst_o,
    input logic m_axi_awlock_o,
    input logic [3:0] m_axi_awcache_o,
    input logic [2:0] m_axi_awprot_o,
    input logic [3:0] m_axi_awqos_o,
    input logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    input logic [127:0] m_axi_wdata_o,
    input logic [15:0] m_axi_wstrb_o,
    input logic m_axi_wlast_o,
    input logic m_axi_bvalid_i,
    input logic m_axi_bready_o,
    input logic [7:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    input logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    input logic [7:0] m_axi_arid_o,
    input logic [39:0] m_axi_araddr_o,
    input logic [7:0] m_axi_arlen_o,
    input logic [2:0] m_axi_arsize_o,
    input logic [1:0] m_axi_arburst_o,
    input logic m_axi_arlock_o,
    input logic [3:0] m_axi_arcache_o,
    input logic [2:0] m_axi_arprot_o,
    input logic [3:0] m_axi_arqos_o,
    input logic m_axi_rvalid_i,
    input logic m_axi_rready_o,
    input logic [7:0] m_axi_rid_i,
    input logic [127:0] m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    input logic [31:0] prdata_o,
    input logic pready_o,
    input logic pslverr_o,
    input logic key_valid_i,
    input logic [127:0] key_enc_i,
    input logic [127:0] key_mac_i,
    input logic key_ack_o,
    input logic fail_i,
    input logic irq_o
);

  // Valid held until ready, payload stable meanwhile
  `define BM_HANDSHAKE(name, valid, ready, payload) \
    name``_held : assert property (@(posedge clk_i) disable iff (!rst_ni) (valid) && !(ready) |=> (valid)) \
      else $error(`"name: valid dropped before ready`"); \
    name``_stable : assert property (@(posedge clk_i) disable iff (!rst_ni) (valid) && !(ready) |=> $stable(payload)) \
      else $error(`"name: payload changed while waiting`");

  // No acceptance while reset is asserted or in the cycle it is released
  `define BM_NO_READY(name, ready) \
    name``_reset : assert property (@(posedge clk_i) !rst_ni || !$past(rst_ni) |-> !(ready)) \
      else $error(`"name: ready during reset or its release cycle`");

  `define BM_QUIET(name, valid) \
    name``_reset : assert property (@(posedge clk_i) !rst_ni || !$past(rst_ni) |-> !(valid)) \
      else $error(`"name: valid during reset or its release cycle`"); \
    name``_known : assert property (@(posedge clk_i) rst_ni |-> !$isunknown(valid)) \
      else $error(`"name: valid unknown`");

  // Upstream, driven by the system cache
  `BM_HANDSHAKE(s_aw, s_axi_awvalid_i, s_axi_awready_o, {
                s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i,
                s_axi_awlock_i, s_axi_awcache_i, s_axi_awprot_i, s_axi_awqos_i})
  `BM_HANDSHAKE(s_w, s_axi_wvalid_i, s_axi_wready_o, {s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i})
  `BM_HANDSHAKE(s_ar, s_axi_arvalid_i, s_axi_arready_o, {
                s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i,
                s_axi_arlock_i, s_axi_arcache_i, s_axi_arprot_i, s_axi_arqos_i})

  // Upstream, driven by the engine
  `BM_HANDSHAKE(s_r, s_axi_rvalid_o, s_axi_rready_i, {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o,
                                                      s_axi_rlast_o})
  `BM_HANDSHAKE(s_b, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o})
  `BM_NO_READY(s_awready, s_axi_awready_o)
  `BM_NO_READY(s_wready, s_axi_wready_o)
  `BM_NO_READY(s_arready, s_axi_arready_o)
  `BM_QUIET(s_rvalid, s_axi_rvalid_o)
  `BM_QUIET(s_bvalid, s_axi_bvalid_o)

  // Downstream, driven by the engine
  `BM_HANDSHAKE(m_aw, m_axi_awvalid_o, m_axi_awready_i, {
                m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o,
                m_axi_awlock_o, m_axi_awcache_o, m_axi_awprot_o, m_axi_awqos_o})
  `BM_HANDSHAKE(m_w, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o})
  `BM_HANDSHAKE(m_ar, m_axi_arvalid_o, m_axi_arready_i, {
                m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o,
                m_axi_arlock_o, m_axi_arcache_o, m_axi_arprot_o, m_axi_arqos_o})
  `BM_NO_READY(m_rready, m_axi_rready_o)
  `BM_NO_READY(m_bready, m_axi_bready_o)
  `BM_QUIET(m_awvalid, m_axi_awvalid_o)
  `BM_QUIET(m_wvalid, m_axi_wvalid_o)
  `BM_QUIET(m_arvalid, m_axi_arvalid_o)

  // Downstream, driven by the memory
  `BM_HANDSHAKE(m_r, m_axi_rvalid_i, m_axi_rready_o, {m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i,
                                                      m_axi_rlast_i})
  `BM_HANDSHAKE(m_b, m_axi_bvalid_i, m_axi_bready_o, {m_axi_bid_i, m_axi_bresp_i})

  // APB4
  apb_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> psel_i && penable_i)
  else $error("apb: setup phase not followed by access");
  `BM_HANDSHAKE(apb, psel_i && penable_i, pready_o, {paddr_i, pwrite_i, pwdata_i, pstrb_i, pprot_i})
  `BM_NO_READY(apb_pready, pready_o)
  apb_known :
  assert property (@(posedge clk_i) rst_ni && psel_i && penable_i |-> !$isunknown(pready_o))
  else $error("apb: pready unknown");
  apb_data_known :
  assert property (@(posedge clk_i) rst_ni && pready_o |-> !$isunknown({prdata_o, pslverr_o}))
  else $error("apb: read data or error unknown with pready");
  fail_known :
  assert property (@(posedge clk_i) rst_ni |-> !$isunknown(fail_i))
  else $error("fail_i unknown");

  // Key port
  `BM_HANDSHAKE(key, key_valid_i, key_ack_o, {key_enc_i, key_mac_i})
  `BM_NO_READY(key_ack, key_ack_o)
  key_ack_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_ack_o |-> key_valid_i)
  else $error("key: ack without valid");
  key_ack_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_ack_o |=> !key_ack_o)
  else $error("key: ack longer than one cycle");
  `BM_QUIET(irq, irq_o)

  `undef BM_HANDSHAKE
  `undef BM_NO_READY
  `undef BM_QUIET
endmodule
