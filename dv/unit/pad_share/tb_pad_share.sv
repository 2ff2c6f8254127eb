// Pad share unit testbench, with the pad engine behind the share
module tb_pad_share;
  import bm_pkg::*;
  import pad_share_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  pad_share_if bus (.clk(clk));

  initial bus.cycle = 0;
  always @(posedge clk) bus.cycle <= bus.cycle + 1;

  logic req_pad_valid;
  pad_req_t req_pad_req;
  logic pad_req_ready;

  bm_pad_share u_share (
      .clk_i          (clk),
      .rst_ni         (bus.rst_n),
      .trk_pad_valid_i(bus.req_valid[0]),
      .trk_pad_req_i  (bus.req[0]),
      .pad_trk_ready_o(bus.req_ready[0]),
      .seq_pad_valid_i(bus.req_valid[1]),
      .seq_pad_req_i  (bus.req[1]),
      .pad_seq_ready_o(bus.req_ready[1]),
      .req_pad_valid_o(req_pad_valid),
      .req_pad_req_o  (req_pad_req),
      .pad_req_ready_i(pad_req_ready)
  );

  bm_pad_engine u_engine (
      .clk_i               (clk),
      .rst_ni              (bus.rst_n),
      .ctrl_pad_key_load_i (bus.key_load),
      .ctrl_pad_key_i      (bus.key),
      .ctrl_pad_zeroize_i  (bus.zeroize),
      .pad_ctrl_key_ready_o(bus.key_ready),
      .req_pad_valid_i     (req_pad_valid),
      .req_pad_req_i       (req_pad_req),
      .pad_req_ready_o     (pad_req_ready),
      .pad_rsp_valid_o     (bus.rsp_valid),
      .pad_rsp_o           (bus.rsp),
      .pad_ctrl_busy_o     (bus.busy)
  );

  initial begin
    pad_share_env env;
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
