// Pad engine unit testbench
module tb_pad_engine;
  import bm_pkg::*;
  import pad_engine_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  pad_engine_if bus (.clk(clk));

  bm_pad_engine dut (
      .clk_i               (clk),
      .rst_ni              (bus.rst_n),
      .ctrl_pad_key_load_i (bus.key_load),
      .ctrl_pad_key_i      (bus.key),
      .ctrl_pad_zeroize_i  (bus.zeroize),
      .pad_ctrl_key_ready_o(bus.key_ready),
      .req_pad_valid_i     (bus.req_valid),
      .req_pad_req_i       (bus.req),
      .pad_req_ready_o     (bus.req_ready),
      .pad_rsp_valid_o     (bus.rsp_valid),
      .pad_rsp_o           (bus.rsp),
      .pad_ctrl_busy_o     (bus.busy)
  );

  initial begin
    pad_env env;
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
