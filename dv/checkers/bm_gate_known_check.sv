// Control outputs of the netlist must be known from the first clock after reset
module bm_gate_known_check #(
    parameter int unsigned CONTROL_W = 1,
    parameter int unsigned PAYLOAD_W = 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [CONTROL_W-1:0] control_i,
    input logic [PAYLOAD_W-1:0] payload_i,
    input logic [PAYLOAD_W-1:0] payload_valid_i
);

  bit reset_seen;
  int unsigned checked_cycles;
  int unsigned unknown_cycles;
  int unsigned idle_unknown_cycles;

  // Every output but the address and data buses (write strobes included) is checked in every
  // cycle, whatever its valid. Addresses and data are checked only while their valid is asserted,
  // and cycles where they are unknown with the valid low are only counted.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
    if (reset_seen && rst_ni === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown({control_i, payload_valid_i}) || $isunknown(payload_i & payload_valid_i)) begin
        unknown_cycles <= unknown_cycles + 1;
        if (unknown_cycles < 10) begin
          $error("gate: control outputs unknown at cycle %0d after reset: %b, payload unknown %b",
                 checked_cycles + 1, control_i, $isunknown(payload_i & payload_valid_i));
        end
      end else if ($isunknown(payload_i)) begin
        idle_unknown_cycles <= idle_unknown_cycles + 1;
      end
    end
  end

  final begin
    if (checked_cycles == 0) begin
      $error("gate: reset was never released, no control output was checked");
    end else begin
      $display("gate: control outputs checked on %0d cycles, unknown on %0d", checked_cycles,
               unknown_cycles);
      $display("gate: addresses or data unknown with their valid low on %0d cycles",
               idle_unknown_cycles);
    end
  end

endmodule

bind tb_top bm_gate_known_check #(
    .CONTROL_W(130),
    .PAYLOAD_W(352)
) u_gate_known_check (
    .clk_i(clock_if.clk),
    .rst_ni(clock_if.rst_n),
    .control_i({
      u_dut.s_axi_awready_o,
      u_dut.s_axi_wready_o,
      u_dut.s_axi_bvalid_o,
      u_dut.s_axi_bid_o,
      u_dut.s_axi_bresp_o,
      u_dut.s_axi_arready_o,
      u_dut.s_axi_rvalid_o,
      u_dut.s_axi_rid_o,
      u_dut.s_axi_rresp_o,
      u_dut.s_axi_rlast_o,
      u_dut.m_axi_awvalid_o,
      u_dut.m_axi_awid_o,
      u_dut.m_axi_awlen_o,
      u_dut.m_axi_awsize_o,
      u_dut.m_axi_awburst_o,
      u_dut.m_axi_awlock_o,
      u_dut.m_axi_awcache_o,
      u_dut.m_axi_awprot_o,
      u_dut.m_axi_awqos_o,
      u_dut.m_axi_wvalid_o,
      u_dut.m_axi_wlast_o,
      u_dut.m_axi_bready_o,
      u_dut.m_axi_arvalid_o,
      u_dut.m_axi_arid_o,
      u_dut.m_axi_arlen_o,
      u_dut.m_axi_arsize_o,
      u_dut.m_axi_arburst_o,
      u_dut.m_axi_arlock_o,
      u_dut.m_axi_arcache_o,
      u_dut.m_axi_arprot_o,
      u_dut.m_axi_arqos_o,
      u_dut.m_axi_rready_o,
      u_dut.pready_o,
      u_dut.prdata_o,
      u_dut.pslverr_o,
      u_dut.key_ack_o,
      u_dut.irq_o
    }),
    .payload_i({
      u_dut.s_axi_rdata_o,
      u_dut.m_axi_awaddr_o,
      u_dut.m_axi_wdata_o,
      u_dut.m_axi_wstrb_o,
      u_dut.m_axi_araddr_o
    }),
    .payload_valid_i({
      {128{u_dut.s_axi_rvalid_o}},
      {40{u_dut.m_axi_awvalid_o}},
      {144{u_dut.m_axi_wvalid_o}},
      {40{u_dut.m_axi_arvalid_o}}
    })
);
