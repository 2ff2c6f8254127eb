// Control outputs of the netlist must be known from the first clock after reset
module bm_gate_known_check #(
    parameter int unsigned HANDSHAKE_W = 1,
    parameter int unsigned QUALIFIED_W = 1
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [HANDSHAKE_W-1:0] handshake_i,
    input logic [QUALIFIED_W-1:0] qualified_i,
    input logic [QUALIFIED_W-1:0] qualified_valid_i
);

  bit reset_seen;
  int unsigned checked_cycles;
  int unsigned unknown_cycles;
  int unsigned idle_unknown_cycles;

  // Responses and last flags count only while their valid is asserted, as the AXI receiver
  // reads them. Cycles where they are unknown with the valid low are only counted.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
    if (reset_seen && rst_ni === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown({handshake_i, qualified_valid_i, qualified_i & qualified_valid_i})) begin
        unknown_cycles <= unknown_cycles + 1;
        if (unknown_cycles < 10) begin
          $error("gate: control outputs unknown at cycle %0d after reset: %b %b %b",
                 checked_cycles + 1, handshake_i, qualified_valid_i, qualified_i);
        end
      end else if ($isunknown(qualified_i)) begin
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
      $display("gate: responses or last unknown with their valid low on %0d cycles",
               idle_unknown_cycles);
    end
  end

endmodule

bind tb_top bm_gate_known_check #(
    .HANDSHAKE_W(14),
    .QUALIFIED_W(6)
) u_gate_known_check (
    .clk_i(clock_if.clk),
    .rst_ni(clock_if.rst_n),
    .handshake_i({
      u_dut.s_axi_awready_o,
      u_dut.s_axi_wready_o,
      u_dut.s_axi_bvalid_o,
      u_dut.s_axi_arready_o,
      u_dut.s_axi_rvalid_o,
      u_dut.m_axi_awvalid_o,
      u_dut.m_axi_wvalid_o,
      u_dut.m_axi_bready_o,
      u_dut.m_axi_arvalid_o,
      u_dut.m_axi_rready_o,
      u_dut.pready_o,
      u_dut.pslverr_o,
      u_dut.key_ack_o,
      u_dut.irq_o
    }),
    .qualified_i({
      u_dut.s_axi_bresp_o, u_dut.s_axi_rresp_o, u_dut.s_axi_rlast_o, u_dut.m_axi_wlast_o
    }),
    .qualified_valid_i({{2{u_dut.s_axi_bvalid_o}}, {3{u_dut.s_axi_rvalid_o}}, u_dut.m_axi_wvalid_o})
);
