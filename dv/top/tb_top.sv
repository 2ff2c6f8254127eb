// Top-level testbench of bm_top
module tb_top #(
    parameter int unsigned META_CACHE_KB = 16,
    parameter int unsigned NUM_READ_TRACKERS = 32
);
  import bm_tb_pkg::*;

  bm_tb_clock_if clock_if ();
  bm_tb_axi_if up_if (
      .clk  (clock_if.clk),
      .rst_n(clock_if.rst_n)
  );
  bm_tb_axi_if dn_if (
      .clk  (clock_if.clk),
      .rst_n(clock_if.rst_n)
  );
  bm_tb_apb_if apb_if (
      .clk  (clock_if.clk),
      .rst_n(clock_if.rst_n)
  );
  bm_tb_key_if key_if (
      .clk  (clock_if.clk),
      .rst_n(clock_if.rst_n)
  );

  logic [5:0] s_axi_bid;
  logic [5:0] s_axi_rid;

  assign up_if.bid = {2'b00, s_axi_bid};
  assign up_if.rid = {2'b00, s_axi_rid};

  bm_top #(
      .META_CACHE_KB(META_CACHE_KB),
      .NUM_READ_TRACKERS(NUM_READ_TRACKERS)
  ) u_dut (
      .clk_i(clock_if.clk),
      .rst_ni(clock_if.rst_n),
      .s_axi_awvalid_i(up_if.awvalid),
      .s_axi_awready_o(up_if.awready),
      .s_axi_awid_i(up_if.awid[5:0]),
      .s_axi_awaddr_i(up_if.awaddr),
      .s_axi_awlen_i(up_if.awlen),
      .s_axi_awsize_i(up_if.awsize),
      .s_axi_awburst_i(up_if.awburst),
      .s_axi_awlock_i(up_if.awlock),
      .s_axi_awcache_i(up_if.awcache),
      .s_axi_awprot_i(up_if.awprot),
      .s_axi_awqos_i(up_if.awqos),
      .s_axi_wvalid_i(up_if.wvalid),
      .s_axi_wready_o(up_if.wready),
      .s_axi_wdata_i(up_if.wdata),
      .s_axi_wstrb_i(up_if.wstrb),
      .s_axi_wlast_i(up_if.wlast),
      .s_axi_bvalid_o(up_if.bvalid),
      .s_axi_bready_i(up_if.bready),
      .s_axi_bid_o(s_axi_bid),
      .s_axi_bresp_o(up_if.bresp),
      .s_axi_arvalid_i(up_if.arvalid),
      .s_axi_arready_o(up_if.arready),
      .s_axi_arid_i(up_if.arid[5:0]),
      .s_axi_araddr_i(up_if.araddr),
      .s_axi_arlen_i(up_if.arlen),
      .s_axi_arsize_i(up_if.arsize),
      .s_axi_arburst_i(up_if.arburst),
      .s_axi_arlock_i(up_if.arlock),
      .s_axi_arcache_i(up_if.arcache),
      .s_axi_arprot_i(up_if.arprot),
      .s_axi_arqos_i(up_if.arqos),
      .s_axi_rvalid_o(up_if.rvalid),
      .s_axi_rready_i(up_if.rready),
      .s_axi_rid_o(s_axi_rid),
      .s_axi_rdata_o(up_if.rdata),
      .s_axi_rresp_o(up_if.rresp),
      .s_axi_rlast_o(up_if.rlast),
      .m_axi_awvalid_o(dn_if.awvalid),
      .m_axi_awready_i(dn_if.awready),
      .m_axi_awid_o(dn_if.awid),
      .m_axi_awaddr_o(dn_if.awaddr),
      .m_axi_awlen_o(dn_if.awlen),
      .m_axi_awsize_o(dn_if.awsize),
      .m_axi_awburst_o(dn_if.awburst),
      .m_axi_awlock_o(dn_if.awlock),
      .m_axi_awcache_o(dn_if.awcache),
      .m_axi_awprot_o(dn_if.awprot),
      .m_axi_awqos_o(dn_if.awqos),
      .m_axi_wvalid_o(dn_if.wvalid),
      .m_axi_wready_i(dn_if.wready),
      .m_axi_wdata_o(dn_if.wdata),
      .m_axi_wstrb_o(dn_if.wstrb),
      .m_axi_wlast_o(dn_if.wlast),
      .m_axi_bvalid_i(dn_if.bvalid),
      .m_axi_bready_o(dn_if.bready),
      .m_axi_bid_i(dn_if.bid),
      .m_axi_bresp_i(dn_if.bresp),
      .m_axi_arvalid_o(dn_if.arvalid),
      .m_axi_arready_i(dn_if.arready),
      .m_axi_arid_o(dn_if.arid),
      .m_axi_araddr_o(dn_if.araddr),
      .m_axi_arlen_o(dn_if.arlen),
      .m_axi_arsize_o(dn_if.arsize),
      .m_axi_arburst_o(dn_if.arburst),
      .m_axi_arlock_o(dn_if.arlock),
      .m_axi_arcache_o(dn_if.arcache),
      .m_axi_arprot_o(dn_if.arprot),
      .m_axi_arqos_o(dn_if.arqos),
      .m_axi_rvalid_i(dn_if.rvalid),
      .m_axi_rready_o(dn_if.rready),
      .m_axi_rid_i(dn_if.rid),
      .m_axi_rdata_i(dn_if.rdata),
      .m_axi_rresp_i(dn_if.rresp),
      .m_axi_rlast_i(dn_if.rlast),
      .psel_i(apb_if.psel),
      .penable_i(apb_if.penable),
      .pwrite_i(apb_if.pwrite),
      .paddr_i(apb_if.paddr),
      .pwdata_i(apb_if.pwdata),
      .pstrb_i(apb_if.pstrb),
      .pprot_i(apb_if.pprot),
      .prdata_o(apb_if.prdata),
      .pready_o(apb_if.pready),
      .pslverr_o(apb_if.pslverr),
      .key_valid_i(key_if.key_valid),
      .key_enc_i(key_if.key_enc),
      .key_mac_i(key_if.key_mac),
      .key_ack_o(key_if.key_ack),
      .fail_i(key_if.fail),
      .irq_o(key_if.irq)
  );

  initial begin
    clock_if.clk = 0;
    forever #5 clock_if.clk = ~clock_if.clk;
  end

`ifdef BM_TB_TREE_VIEWS
  // On-chip tree state for the consistency check, read through the views bound into the design
  class bm_tb_design_tree_view extends bm_tb_tree_view;
    virtual function bit get_line(line_t line, output bit dirty, output line_data_t data);
      return u_dut.u_meta_cache.u_tb_meta_view.get_line(line, dirty, data);
    endfunction

    virtual function bit in_evict(line_t line);
      return u_dut.u_meta_cache.u_tb_meta_view.in_evict(line);
    endfunction

    virtual function bit [63:0] root_entry(int k);
      return u_dut.u_tree_engine.u_tb_tree_view.root_entry(k);
    endfunction

    virtual function bit evict_entry(int e, output line_t line);
      return u_dut.u_meta_cache.u_tb_meta_view.evict_entry(e, line);
    endfunction

    virtual function int unsigned sets();
      return u_dut.u_meta_cache.u_tb_meta_view.sets();
    endfunction

    virtual function bit way_line(int set, int way, output bit dirty, output line_t line);
      return u_dut.u_meta_cache.u_tb_meta_view.way_line(set, way, dirty, line);
    endfunction

    virtual function bit waiting(int r, output line_t line);
      return u_dut.u_tree_engine.u_tb_tree_view.waiting(r, line);
    endfunction
  endclass
`endif

  initial begin
    bm_tb_env env;
    bm_tb_tests tests;
    string name;
    int unsigned seed;

    // Hold reset before anything else runs. It starts high and falls at once, so that every
    // asynchronous reset sees an edge whatever the registers' random start values are. The
    // synchronizer's register may start low and would then pass no edge on, so its output is
    // held high until reset falls.
`ifndef BM_GATE_LEVEL
    force u_dut.rst_n = 1'b1;
`endif
    clock_if.rst_n = 1;
    key_if.fail = 0;
    #1 clock_if.rst_n = 0;
`ifndef BM_GATE_LEVEL
    release u_dut.rst_n;
`endif
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);
    $display("test %s, META_CACHE_KB %0d, NUM_READ_TRACKERS %0d", name, META_CACHE_KB,
             NUM_READ_TRACKERS);

`ifdef BM_TB_TREE_VIEWS
    begin
      automatic bm_tb_design_tree_view view = new();
      bm_tb_pkg::tree_view = view;
    end
`endif
    env   = new(clock_if, up_if, dn_if, apb_if, key_if);
    tests = new(env);
    void'($value$plusargs("MAX_CYCLES=%d", env.max_cycles));
    fork
      env.run();
    join_none
    repeat (10) @(posedge clock_if.clk);
    #2;
    clock_if.rst_n = 1;
    env.wait_cycles(5);
    tests.run(name);
  end
endmodule
