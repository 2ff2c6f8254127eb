// Self-checking testbench of the RAM, clock gate and synchronizer wrappers
module tb_wrappers;

  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned NUM_RAMS = 11;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int failures = 0;

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: no summary after %0d cycles", WATCHDOG_CYCLES);
    $error("watchdog expired");
    $finish;
  end

  // RAMs
  logic [NUM_RAMS-1:0] ram_done;
  int ram_errors[NUM_RAMS];

  tb_ram_1rw_check #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_1rw_16x32 (
      .clk_i   (clk),
      .done_o  (ram_done[0]),
      .errors_o(ram_errors[0])
  );

  tb_ram_1rw_check #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_1rw_256x128 (
      .clk_i   (clk),
      .done_o  (ram_done[1]),
      .errors_o(ram_errors[1])
  );

  tb_ram_1rw_check #(
      .DEPTH(1024),
      .WIDTH(128)
  ) u_1rw_1024x128 (
      .clk_i   (clk),
      .done_o  (ram_done[2]),
      .errors_o(ram_errors[2])
  );

  tb_ram_1rw_check #(
      .DEPTH(64),
      .WIDTH(128)
  ) u_1rw_64x128 (
      .clk_i   (clk),
      .done_o  (ram_done[3]),
      .errors_o(ram_errors[3])
  );

  tb_ram_1rw_check #(
      .DEPTH(48),
      .WIDTH(200)
  ) u_1rw_48x200 (
      .clk_i   (clk),
      .done_o  (ram_done[4]),
      .errors_o(ram_errors[4])
  );

  tb_ram_1r1w_check #(
      .DEPTH(32),
      .WIDTH(512)
  ) u_1r1w_32x512 (
      .clk_i   (clk),
      .done_o  (ram_done[5]),
      .errors_o(ram_errors[5])
  );

  tb_ram_1r1w_check #(
      .DEPTH(128),
      .WIDTH(128)
  ) u_1r1w_128x128 (
      .clk_i   (clk),
      .done_o  (ram_done[6]),
      .errors_o(ram_errors[6])
  );

  tb_ram_1r1w_check #(
      .DEPTH(16),
      .WIDTH(512)
  ) u_1r1w_16x512 (
      .clk_i   (clk),
      .done_o  (ram_done[7]),
      .errors_o(ram_errors[7])
  );

  tb_ram_1r1w_check #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_1r1w_256x128 (
      .clk_i   (clk),
      .done_o  (ram_done[8]),
      .errors_o(ram_errors[8])
  );

  tb_ram_1r1w_check #(
      .DEPTH(16),
      .WIDTH(64)
  ) u_1r1w_16x64 (
      .clk_i   (clk),
      .done_o  (ram_done[9]),
      .errors_o(ram_errors[9])
  );

  tb_ram_1rw_check #(
      .DEPTH(384),
      .WIDTH(64)
  ) u_1rw_384x64 (
      .clk_i   (clk),
      .done_o  (ram_done[10]),
      .errors_o(ram_errors[10])
  );

  // Clock gate
  logic gate_enable = 1'b0;
  logic gate_test_enable = 1'b0;
  logic gated_clk;
  logic [15:0] source_q = '0;
  logic [15:0] captured_q;
  int gated_edges = 0;

  bm_clock_gate u_clock_gate (
      .clk_i        (clk),
      .enable_i     (gate_enable),
      .test_enable_i(gate_test_enable),
      .clk_o        (gated_clk)
  );

  always_ff @(posedge clk) source_q <= source_q + 16'd1;
  always_ff @(posedge gated_clk) captured_q <= source_q;
  always @(posedge gated_clk) gated_edges++;

  // Synchronizer
  localparam logic [2:0] SYNC_RESET_VALUE = 3'b101;

  logic sync_rst_n = 1'b1;
  logic [2:0] sync_in = '0;
  logic [2:0] sync_out;

  bm_sync #(
      .WIDTH      (3),
      .RESET_VALUE(SYNC_RESET_VALUE)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(sync_rst_n),
      .data_i(sync_in),
      .data_o(sync_out)
  );

  // Reset synchronizer
  logic reset_in_n = 1'b1;
  logic reset_out_n;

  bm_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(reset_in_n),
      .rst_no(reset_out_n)
  );

  task automatic report(input string group, input int errors);
    if (errors == 0) begin
      $display("PASS %s", group);
    end else begin
      $display("FAIL %s: %0d errors", group, errors);
      failures++;
    end
  endtask

  task automatic test_clock_gate();
    int errors = 0;
    int expected_edges = 0;
    bit enabled;
    gated_edges = 0;
    for (int cycle = 0; cycle < 400; cycle++) begin
      @(negedge clk);
      gate_enable = $urandom_range(0, 2) == 0;
      gate_test_enable = $urandom_range(0, 7) == 0;
      enabled = gate_enable || gate_test_enable;
      @(posedge clk);
      #1;
      // An enable that falls while the clock is high must not cut the pulse
      gate_enable = 1'b0;
      gate_test_enable = 1'b0;
      #1;
      if (enabled) begin
        expected_edges++;
        if (gated_clk !== 1'b1) errors++;
        if (captured_q !== source_q - 16'd1) errors++;
      end else if (gated_clk !== 1'b0) begin
        errors++;
      end
      // Nor may an enable that rises while the clock is high make one
      gate_enable = 1'b1;
      #1;
      if (!enabled && gated_clk !== 1'b0) errors++;
    end
    @(negedge clk);
    gate_enable = 1'b0;
    if (gated_edges != expected_edges) begin
      $display("clock gate: %0d gated edges, expected %0d", gated_edges, expected_edges);
      errors++;
    end
    report("clock_gate", errors);
  endtask

  task automatic test_sync();
    int errors = 0;
    logic [2:0] history[2];
    #2;
    sync_rst_n = 1'b0;
    #1;
    if (sync_out !== SYNC_RESET_VALUE) errors++;
    @(negedge clk);
    sync_rst_n = 1'b1;
    history[0] = SYNC_RESET_VALUE;
    history[1] = SYNC_RESET_VALUE;
    for (int cycle = 0; cycle < 200; cycle++) begin
      sync_in = 3'($urandom);
      @(posedge clk);
      history[1] = history[0];
      history[0] = sync_in;
      @(negedge clk);
      if (sync_out !== history[1]) errors++;
    end

    // Reset in mid-cycle takes effect at once
    @(posedge clk);
    #3;
    sync_rst_n = 1'b0;
    #1;
    if (sync_out !== SYNC_RESET_VALUE) errors++;
    @(negedge clk);
    sync_rst_n = 1'b1;
    report("sync", errors);
  endtask

  task automatic test_reset_sync();
    int errors = 0;
    #2;
    reset_in_n = 1'b0;
    #1;
    if (reset_out_n !== 1'b0) errors++;
    for (int round = 0; round < 20; round++) begin
      // Release on a falling edge, then count rising edges
      @(negedge clk);
      reset_in_n = 1'b1;
      #1;
      if (reset_out_n !== 1'b0) errors++;
      @(posedge clk);
      #1;
      if (reset_out_n !== 1'b0) errors++;
      @(posedge clk);
      #1;
      if (reset_out_n !== 1'b1) errors++;
      repeat ($urandom_range(0, 4)) @(posedge clk);

      // Assertion is asynchronous
      repeat ($urandom_range(1, 4)) #1;
      reset_in_n = 1'b0;
      #0.5;
      if (reset_out_n !== 1'b0) errors++;
    end
    report("reset_sync", errors);
  endtask

  initial begin
    test_clock_gate();
    test_sync();
    test_reset_sync();

    wait (&ram_done);
    for (int index = 0; index < NUM_RAMS; index++) begin
      report($sformatf("ram_%0d", index), ram_errors[index]);
    end

    if (failures == 0) begin
      $display("SUMMARY tb_wrappers: all groups passed");
    end else begin
      $display("SUMMARY tb_wrappers: %0d groups failed", failures);
      $error("tb_wrappers failed");
    end
    $finish;
  end

endmodule
