// MAC share unit testbench, with the MAC engine behind the share
module tb_mac_share;
  import bm_pkg::*;
  import mac_share_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mac_share_if bus (.clk(clk));

  initial bus.cycle = 0;
  always @(posedge clk) bus.cycle <= bus.cycle + 1;

  // Cycles in which the engine's clock gate is closed right after a check result, sampled at
  // the falling edge
  logic result_valid_q;

  initial bus.gate_closed_after_result = 0;
  always @(negedge clk) begin
    result_valid_q <= bus.result_valid;
    if (result_valid_q && !u_engine.clock_enable) bus.gate_closed_after_result++;
  end

  // Engine side of the share
  logic chk_mac_open_valid;
  chk_slot_t chk_mac_open_slot;
  logic chk_mac_mask_valid;
  mac_chk_req_t chk_mac_mask;
  logic mac_chk_mask_ready;
  logic chk_mac_tag_valid;
  chk_slot_t chk_mac_tag_slot;
  tag_t chk_mac_tag;
  logic gen_mac_beat_valid;
  mac_gen_beat_t gen_mac_beat;
  logic mac_gen_beat_ready;
  logic mac_gen_valid;
  mac_gen_rsp_t mac_gen_rsp;

  bm_mac_share u_share (
      .clk_i               (clk),
      .rst_ni              (bus.rst_n),
      .mac_ctrl_key_ready_i(bus.key_ready),
      .trk_mac_gen_valid_i (bus.gen_valid[0]),
      .trk_mac_gen_beat_i  (bus.gen_beat[0]),
      .mac_trk_gen_ready_o (bus.gen_ready[0]),
      .mac_trk_gen_valid_o (bus.rsp_valid[0]),
      .mac_trk_gen_rsp_o   (bus.rsp[0]),
      .tree_mac_gen_valid_i(bus.gen_valid[1]),
      .tree_mac_gen_beat_i (bus.gen_beat[1]),
      .mac_tree_gen_ready_o(bus.gen_ready[1]),
      .mac_tree_gen_valid_o(bus.rsp_valid[1]),
      .mac_tree_gen_rsp_o  (bus.rsp[1]),
      .seq_mac_gen_valid_i (bus.gen_valid[2]),
      .seq_mac_gen_beat_i  (bus.gen_beat[2]),
      .mac_seq_gen_ready_o (bus.gen_ready[2]),
      .mac_seq_gen_valid_o (bus.rsp_valid[2]),
      .mac_seq_gen_rsp_o   (bus.rsp[2]),
      .gen_mac_beat_valid_o(gen_mac_beat_valid),
      .gen_mac_beat_o      (gen_mac_beat),
      .mac_gen_beat_ready_i(mac_gen_beat_ready),
      .mac_gen_valid_i     (mac_gen_valid),
      .mac_gen_rsp_i       (mac_gen_rsp),
      .trk_mac_open_valid_i(bus.trk_open_valid),
      .trk_mac_open_slot_i (bus.trk_open_slot),
      .trk_mac_mask_valid_i(bus.trk_mask_valid),
      .trk_mac_mask_i      (bus.trk_mask),
      .mac_trk_mask_ready_o(bus.trk_mask_ready),
      .trk_mac_tag_valid_i (bus.trk_tag_valid),
      .trk_mac_tag_slot_i  (bus.trk_tag_slot),
      .trk_mac_tag_i       (bus.trk_tag),
      .seq_mac_open_valid_i(bus.seq_open_valid),
      .seq_mac_open_slot_i (bus.seq_open_slot),
      .mac_seq_open_ready_o(bus.seq_open_ready),
      .seq_mac_mask_valid_i(bus.seq_mask_valid),
      .seq_mac_mask_i      (bus.seq_mask),
      .mac_seq_mask_ready_o(bus.seq_mask_ready),
      .seq_mac_tag_valid_i (bus.seq_tag_valid),
      .seq_mac_tag_slot_i  (bus.seq_tag_slot),
      .seq_mac_tag_i       (bus.seq_tag),
      .mac_seq_tag_ready_o (bus.seq_tag_ready),
      .chk_mac_open_valid_o(chk_mac_open_valid),
      .chk_mac_open_slot_o (chk_mac_open_slot),
      .chk_mac_mask_valid_o(chk_mac_mask_valid),
      .chk_mac_mask_o      (chk_mac_mask),
      .mac_chk_mask_ready_i(mac_chk_mask_ready),
      .chk_mac_tag_valid_o (chk_mac_tag_valid),
      .chk_mac_tag_slot_o  (chk_mac_tag_slot),
      .chk_mac_tag_o       (chk_mac_tag)
  );

  bm_mac_engine u_engine (
      .clk_i                 (clk),
      .rst_ni                (bus.rst_n),
      .ctrl_mac_key_load_i   (bus.key_load),
      .ctrl_mac_key_i        (bus.key),
      .ctrl_mac_zeroize_i    (bus.zeroize),
      .mac_ctrl_key_ready_o  (bus.key_ready),
      .chk_mac_open_valid_i  (chk_mac_open_valid),
      .chk_mac_open_slot_i   (chk_mac_open_slot),
      .chk_mac_mask_valid_i  (chk_mac_mask_valid),
      .chk_mac_mask_i        (chk_mac_mask),
      .mac_chk_mask_ready_o  (mac_chk_mask_ready),
      .chk_mac_tag_valid_i   (chk_mac_tag_valid),
      .chk_mac_tag_slot_i    (chk_mac_tag_slot),
      .chk_mac_tag_i         (chk_mac_tag),
      .mem_mac_rbeat_valid_i (bus.rbeat_valid),
      .mem_mac_rbeat_slot_i  (bus.rbeat_slot),
      .mem_mac_rbeat_index_i (bus.rbeat_index),
      .mem_mac_rbeat_data_i  (bus.rbeat_data),
      .mac_chk_result_valid_o(bus.result_valid),
      .mac_chk_result_slot_o (bus.result_slot),
      .mac_chk_result_match_o(bus.result_match),
      .gen_mac_beat_valid_i  (gen_mac_beat_valid),
      .gen_mac_beat_i        (gen_mac_beat),
      .mac_gen_beat_ready_o  (mac_gen_beat_ready),
      .mac_gen_valid_o       (mac_gen_valid),
      .mac_gen_rsp_o         (mac_gen_rsp),
      .mac_mem_rready_hold_o (bus.hold),
      .mac_ctrl_busy_o       (bus.busy)
  );

  // Deepest line queue seen in the share
  int unsigned lines_max_seen = 0;

  always @(posedge clk) begin
    if (int'(u_share.line_count_q) > lines_max_seen) lines_max_seen = int'(u_share.line_count_q);
  end

  final $display("share line queue reached %0d lines", lines_max_seen);

  initial begin
    share_env env;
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
