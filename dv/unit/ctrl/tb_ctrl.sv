// Control unit testbench
module tb_ctrl;
  import bm_pkg::*;
  import ctrl_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ctrl_if bus (.clk(clk));

  bm_ctrl dut (
      .clk_i                     (clk),
      .rst_ni                    (bus.rst_n),
      .psel_i                    (bus.psel),
      .penable_i                 (bus.penable),
      .pwrite_i                  (bus.pwrite),
      .paddr_i                   (bus.paddr),
      .pwdata_i                  (bus.pwdata),
      .pstrb_i                   (bus.pstrb),
      .pprot_i                   (bus.pprot),
      .prdata_o                  (bus.prdata),
      .pready_o                  (bus.pready),
      .pslverr_o                 (bus.pslverr),
      .key_valid_i               (bus.key_valid),
      .key_enc_i                 (bus.key_enc),
      .key_mac_i                 (bus.key_mac),
      .key_ack_o                 (bus.key_ack),
      .fail_i                    (bus.fail),
      .irq_o                     (bus.irq),
      .ctrl_cfg_o                (bus.cfg),
      .ctrl_trk_accept_o         (bus.accept),
      .trk_ctrl_idle_i           (bus.trk_idle),
      .eng_ctrl_idle_i           (bus.eng_idle),
      .ctrl_flush_o              (bus.flush),
      .ctrl_trk_wipe_o           (bus.trk_wipe),
      .trk_ctrl_wiping_i         (bus.trk_wiping),
      .ctrl_pad_key_load_o       (bus.pad_key_load),
      .ctrl_pad_key_o            (bus.pad_key),
      .ctrl_mac_key_load_o       (bus.mac_key_load),
      .ctrl_mac_key_o            (bus.mac_key),
      .ctrl_zeroize_o            (bus.zeroize),
      .pad_ctrl_key_ready_i      (bus.pad_key_ready),
      .mac_ctrl_key_ready_i      (bus.mac_key_ready),
      .src_ctrl_fault_valid_i    (bus.fault_valid),
      .src_ctrl_fault_i          (bus.fault),
      .trk_ctrl_decrypted_lines_i(bus.decrypted_lines),
      .src_ctrl_validated_lines_i(bus.validated_lines),
      .unit_ctrl_busy_i          (bus.busy)
  );

  assign bus.fail_out = dut.u_mode.fail_q;

  // Counters are set close to a carry of their low word by force, because counting there
  // would take tens of millions of cycles
  always @(posedge bus.preset_request) begin
    force dut.u_regs.decrypted_lines_q = bus.preset_decrypted;
    force dut.u_regs.validated_lines_q = bus.preset_validated;
    #1;
    release dut.u_regs.decrypted_lines_q;
    release dut.u_regs.validated_lines_q;
  end

  initial begin
    ctrl_env env;
    env = new(bus);
    env.run();
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end
endmodule
