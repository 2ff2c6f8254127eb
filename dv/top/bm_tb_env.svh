// Testbench environment: cycle loop, monitors, watchdog and control sequences

class bm_tb_env;
  virtual bm_tb_clock_if clock;
  virtual bm_tb_axi_if up;
  virtual bm_tb_axi_if dn;
  bm_tb_cfg cfg;
  bm_tb_master master;
  bm_tb_memory mem;
  bm_tb_scoreboard sb;
  bm_tb_apb apb;
  bm_tb_keys keys;

  longint cycle;
  longint max_cycles = 5_000_000;
  int unsigned watchdog_limit = 20_000;
  longint last_accept;
  int unsigned checks_failed;
  int unsigned checks_passed;
  bit fail_on_tamper;

  function new(virtual bm_tb_clock_if clock_bus, virtual bm_tb_axi_if upstream,
               virtual bm_tb_axi_if downstream, virtual bm_tb_apb_if apb_vif,
               virtual bm_tb_key_if key_vif);
    clock = clock_bus;
    up = upstream;
    dn = downstream;
    cfg = new();
    master = new(up);
    mem = new(dn);
    sb = new(cfg, mem);
    mem.sb = sb;
    mem.cfg = cfg;
    apb = new(apb_vif);
    keys = new(key_vif);
  endfunction

  function void reset_all();
    master.reset();
    mem.reset();
    sb.reset();
    apb.reset();
    keys.reset();
  endfunction

  task run();
    reset_all();
    fork
      forever begin
        @(negedge up.rst_n);
        reset_all();
      end
    join_none
    forever begin
      @(negedge up.clk);
      cycle++;
      if (cycle > max_cycles) begin
        check(0, "cycle limit", $sformatf("test ran past %0d cycles", max_cycles));
        summary();
      end
      if (!up.rst_n) continue;
      sb.cycle = cycle;
      sb.update_mode(cycle);
      mem.sample_responses(cycle);
      monitor();
      mem.sample_requests(cycle);
      master.sample(cycle);
      watchdog();
      @(posedge up.clk);
      #1;
      if (!up.rst_n) continue;
      mem.drive();
      master.drive();
    end
  endtask

  function bm_tb_req capture(bit write);
    bm_tb_req q = new();
    q.write = write;
    q.accept_cycle = cycle;
    if (write) begin
      q.id = up.awid[5:0];
      q.addr = up.awaddr;
      q.len = up.awlen;
      q.size = up.awsize;
      q.burst = up.awburst;
      q.lock = up.awlock;
      q.cache = up.awcache;
      q.prot = up.awprot;
      q.qos = up.awqos;
    end else begin
      q.id = up.arid[5:0];
      q.addr = up.araddr;
      q.len = up.arlen;
      q.size = up.arsize;
      q.burst = up.arburst;
      q.lock = up.arlock;
      q.cache = up.arcache;
      q.prot = up.arprot;
      q.qos = up.arqos;
    end
    return q;
  endfunction

  // A write and a read accepted in one cycle are ordered write first
  function void monitor();
    if (up.awvalid && up.awready) begin
      sb.accept(capture(1));
      last_accept = cycle;
    end
    if (up.arvalid && up.arready) begin
      sb.accept(capture(0));
      last_accept = cycle;
    end
    if (up.wvalid && up.wready) sb.up_w(up.wdata, up.wstrb, up.wlast);
    sb.sample_fail_input(keys.vif.fail);
    sb.sample_r_channel(up.rvalid, up.rready, up.rid[5:0]);
    if (up.rvalid && up.rready) sb.up_r(up.rid[5:0], up.rdata, up.rresp, up.rlast);
    sb.sample_b_channel(up.bvalid, up.bid[5:0]);
    if (up.bvalid && up.bready) sb.up_b(up.bid[5:0], up.bresp);
  endfunction

  // A test derives its limit from the specification's walk bounds and the memory holds it sets
  function void set_progress_limit(int unsigned cycles);
    watchdog_limit = cycles;
    bm_tb_limit_pkg::progress_limit = cycles;
  endfunction

  function void watchdog();
    longint since = cycle - (sb.last_progress > last_accept ? sb.last_progress : last_accept);
    if ((sb.outstanding() > 0 || !master.idle()) && since > longint'(watchdog_limit)) begin
      check(0, "watchdog", $sformatf(
            "no upstream progress for %0d cycles, %0d requests outstanding, %0d waiting in the master",
            since,
            sb.outstanding(),
            master.pending()
            ));
      dump_outstanding();
      summary();
    end
  endfunction

  function void dump_outstanding();
    int shown = 0;
    for (int id = 0; id < 64; id++) begin
      for (int i = 0; i < sb.rd_q[id].size(); i++)
      if (shown++ < 10) $display("  waiting: %s", sb.rd_q[id][i].describe());
      for (int i = 0; i < sb.wr_q[id].size(); i++)
      if (shown++ < 10) $display("  waiting: %s", sb.wr_q[id][i].describe());
    end
  endfunction

  // Result lines

  function void check(bit ok, string name, string detail = "");
    if (ok) begin
      checks_passed++;
      $display("PASS %s %s", name, detail);
    end else begin
      checks_failed++;
      $error("FAIL %s %s", name, detail);
    end
  endfunction

  function void summary();
    int unsigned total;
    sb.check_entries(mem.idle());
    total = sb.errors + mem.errors + apb.errors + checks_failed;
    $display(
        "summary: %0d reads, %0d writes, %0d error responses, %0d data beats, %0d seeds, %0d tags, %0d counter blocks, %0d tree entries checked",
        sb.reads_done, sb.writes_done, sb.error_responses, sb.data_checks, sb.seed_checks,
        sb.tag_checks, sb.ctr_checks, sb.entry_checks);
    $display("summary: %0d memory reads, %0d memory writes, %0d cycles", mem.reads_total,
             mem.writes_total, cycle);
    if (sb.fail_writes_kept + sb.fail_writes_refused > 0)
      $display(
          "summary: %0d protected writes in flight at fail_i kept their response, %0d refused",
          sb.fail_writes_kept,
          sb.fail_writes_refused
      );
    if (sb.errors == 0) $display("PASS scoreboard");
    else $error("FAIL scoreboard: %0d mismatches", sb.errors);
    if (mem.errors == 0) $display("PASS memory protocol");
    else $error("FAIL memory protocol: %0d errors", mem.errors);
    if (apb.errors != 0) $error("FAIL register port: %0d errors", apb.errors);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", total);
    $finish;
  endfunction

  // Waiting

  task wait_cycles(int n);
    repeat (n) @(posedge up.clk);
    #1;
  endtask

  task wait_idle(int unsigned limit = 100_000);
    int unsigned waited = 0;
    while (!(master.idle() && sb.idle())) begin
      @(posedge up.clk);
      if (++waited > limit) begin
        check(0, "drain", $sformatf("traffic did not drain within %0d cycles", limit));
        dump_outstanding();
        summary();
      end
    end
    #1;
  endtask

  task wait_memory_quiet(int unsigned limit = 100_000);
    int unsigned waited = 0;
    while (!mem.idle() && waited++ < limit) @(posedge up.clk);
    #1;
  endtask

  // Memory idle for a stretch, because the engine can pause between the writes of one walk
  task wait_engine_quiet(int unsigned stretch = 500, int unsigned limit = 200_000);
    int unsigned quiet = 0;
    int unsigned waited = 0;
    while (quiet < stretch && waited < limit) begin
      @(posedge up.clk);
      quiet = mem.idle() ? quiet + 1 : 0;
      waited++;
    end
    #1;
  endtask

  // Throttle so that queued work stays bounded
  task wait_room(int unsigned depth);
    while (master.pending() >= depth) @(posedge up.clk);
    #1;
  endtask

  // Control sequences

  task configure();
    apb.write_ok(REG_REGION_BASE_LO, cfg.region_base[31:0]);
    apb.write_ok(REG_REGION_BASE_HI, {24'b0, cfg.region_base[39:32]});
    apb.write_ok(REG_REGION_SIZE, cfg.region_log2);
    apb.write_ok(REG_META_BASE_LO, cfg.meta_base[31:0]);
    apb.write_ok(REG_META_BASE_HI, {24'b0, cfg.meta_base[39:32]});
  endtask

  // The keys are ready only once both engines have derived their round keys and hash powers,
  // and an enable before that is refused
  task load_keys();
    bit acked;
    bit [31:0] status;
    int unsigned polls = 0;
    keys.load(acked);
    check(acked, "key load", "acknowledged in bypass");
    do begin
      read_status(status);
      polls++;
    end while (!status[2] && polls < 1000);
    check(status[2], "keys ready", $sformatf("STATUS %h", status));
  endtask

  task read_status(output bit [31:0] status);
    apb.read_ok(REG_STATUS, status);
  endtask

  task wait_mode(bit [1:0] wanted, int unsigned limit = 50_000);
    bit [31:0] status;
    int unsigned polls = 0;
    do begin
      read_status(status);
      polls++;
    end while ((status[1:0] != wanted || status[3]) && polls * 4 < limit);
    check(status[1:0] == wanted && !status[3], "mode change", $sformatf(
          "STATUS %h, wanted mode %0d", status, wanted));
  endtask

  task enable_protection();
    sb.key_enc = keys.enc;
    sb.key_mac = keys.mac;
    sb.fail_on_tamper = fail_on_tamper;
    sb.engine_allowed = 1;
    apb.write_ok(REG_CTRL, {30'b0, fail_on_tamper, 1'b0});
    sb.request_mode(MODE_PROTECTED, cycle);
    wait_mode(2'd1);
    take_event(3, "MODE_DONE");
  endtask

  // EVENTS bit set, then cleared by writing one
  task take_event(int index, string name);
    bit [31:0] events;
    apb.read_ok(REG_EVENTS, events);
    check(events[index], name, $sformatf("EVENTS %h", events));
    apb.write_ok(REG_EVENTS, 32'(1) << index);
  endtask

  // An enable without keys is refused and leaves everything as it was
  task refused_enable();
    bit [31:0] value;
    apb.write_ok(REG_CTRL, 32'h0);
    wait_cycles(20);
    apb.read_ok(REG_CTRL, value);
    check(value[0], "refused enable", $sformatf("CTRL %h", value));
    apb.read_ok(REG_REFUSE_REASON, value);
    check(value[3:0] == 4'b1000, "refuse reason", $sformatf("REFUSE_REASON %h", value));
    take_event(0, "REFUSED");
  endtask

  task disable_protection();
    apb.write_ok(REG_CTRL, {30'b0, fail_on_tamper, 1'b1});
    sb.request_mode(MODE_BYPASS, cycle);
    wait_mode(2'd0);
    take_event(3, "MODE_DONE");
    check(!mem.engine_busy(), "engine drained",
          "no engine transaction outstanding once bypass is reported");
    sb.engine_allowed = 0;
  endtask

  task protect();
    configure();
    load_keys();
    enable_protection();
  endtask

  // verilator lint_off ZERODLY
  // Asynchronous assertion and release at odd points inside the cycle
  task apply_reset(int unsigned cycles_low = 5);
    #($urandom_range(8, 1));
    clock.rst_n = 0;
    repeat (cycles_low) @(posedge up.clk);
    #($urandom_range(8, 1));
    clock.rst_n = 1;
    sb.sync_from_memory();
  endtask
  // verilator lint_on ZERODLY
endclass
