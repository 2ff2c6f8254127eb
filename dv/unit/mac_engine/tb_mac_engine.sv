// MAC engine unit testbench
module tb_mac_engine;
  import bm_pkg::*;
  import mac_engine_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mac_engine_if bus (.clk(clk));

  initial bus.cycle = 0;
  always @(posedge clk) bus.cycle <= bus.cycle + 1;

  bm_mac_engine dut (
      .clk_i                 (clk),
      .rst_ni                (bus.rst_n),
      .ctrl_mac_key_load_i   (bus.key_load),
      .ctrl_mac_key_i        (bus.key),
      .ctrl_mac_zeroize_i    (bus.zeroize),
      .mac_ctrl_key_ready_o  (bus.key_ready),
      .chk_mac_open_valid_i  (bus.open_valid),
      .chk_mac_open_slot_i   (bus.open_slot),
      .chk_mac_mask_valid_i  (bus.mask_valid),
      .chk_mac_mask_i        (bus.mask),
      .mac_chk_mask_ready_o  (bus.mask_ready),
      .chk_mac_tag_valid_i   (bus.tag_valid),
      .chk_mac_tag_slot_i    (bus.tag_slot),
      .chk_mac_tag_i         (bus.tag),
      .mem_mac_rbeat_valid_i (bus.rbeat_valid),
      .mem_mac_rbeat_slot_i  (bus.rbeat_slot),
      .mem_mac_rbeat_index_i (bus.rbeat_index),
      .mem_mac_rbeat_data_i  (bus.rbeat_data),
      .mac_chk_result_valid_o(bus.result_valid),
      .mac_chk_result_slot_o (bus.result_slot),
      .mac_chk_result_match_o(bus.result_match),
      .gen_mac_beat_valid_i  (bus.gen_valid),
      .gen_mac_beat_i        (bus.gen_beat),
      .mac_gen_beat_ready_o  (bus.gen_ready),
      .mac_gen_valid_o       (bus.rsp_valid),
      .mac_gen_rsp_o         (bus.rsp),
      .mac_mem_rready_hold_o (bus.hold),
      .mac_ctrl_busy_o       (bus.busy)
  );

  initial begin
    mac_env env;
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
