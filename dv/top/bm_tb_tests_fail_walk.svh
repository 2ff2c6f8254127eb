// Fail state entered while requests wait for tree walks, members of bm_tb_tests

localparam int unsigned FAIL_WALK_ROUNDS = 8;
localparam int unsigned FAIL_WALK_PAGES = 64;

// Engine reads of counter blocks accepted downstream and not yet answered
function int unsigned counter_reads_out();
  int unsigned count = 0;
  longint unsigned node;
  foreach (env.mem.engine_reads[i]) begin
    bm_tb_mem_read r = env.mem.engine_reads[i];
    if (r.last < 0 && cfg.level_of(line_of(r.addr), node) == 0) count++;
  end
  return count;
endfunction

// Rounds of hot random traffic over 64 fresh pages with slow engine reads and writes, so that
// counter-block misses and dirty evictions queue for walks and walks meet outstanding nodes.
// fail_i rises at a drawn moment of each round, and a reset ends every round.
task fail_walk_wait();
  int next_page = 0;
  int unsigned rounds_with_reads = 0;
  line_t plain_lines[$];
  for (int j = 0; j < 4; j++) plain_lines.push_back(pass_line(40 + j));

  for (int round = 0; round < FAIL_WALK_ROUNDS; round++) begin
    string name = $sformatf("fail_walk_wait round %0d", round);
    int slots[4] = '{0, 2, 5, 7};
    line_t lines[$];
    line_t hot[$];
    line_t region_lines[$];
    int unsigned delay = $urandom_range(16000, 400);
    int unsigned settle = $urandom_range(40);
    int unsigned waited = 0;
    int unsigned counter_reads;
    int unsigned node_writes;
    int unsigned in_flight;
    int unsigned after;
    longint raise_cycle;
    bit sending;

    env.protect();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
    for (int p = 0; p < FAIL_WALK_PAGES; p++)
      foreach (slots[k]) lines.push_back(cfg.page_line(64'(next_page + p), 8 * slots[k] + p % 8));
    hot.push_back(cfg.page_line(64'(next_page), 1));
    hot.push_back(cfg.page_line(64'(next_page + 33), 9));
    next_page += FAIL_WALK_PAGES;
    env.master.w_early = 1;

    // Slow engine transfers
    env.mem.latency_min = $urandom_range(60, 4);
    env.mem.latency_max = env.mem.latency_min + $urandom_range(140);
    env.mem.ready_percent = $urandom_range(100, 60);
    env.mem.valid_percent = $urandom_range(100, 60);
    env.mem.engine_read_extra = $urandom_range(300, 40);
    env.mem.engine_write_extra = $urandom_range(2000, 200);
    env.master.ready_percent = 100;
    env.master.valid_percent = 100;
    set_tree_limit(name, env.mem.engine_read_extra, env.mem.engine_write_extra);
    env.sb.fail_possible = 1;
    $display(
        "%s: memory latency %0d to %0d, engine reads %0d and writes %0d more, fail_i after %0d cycles and %0d more",
        name, env.mem.latency_min, env.mem.latency_max, env.mem.engine_read_extra,
        env.mem.engine_write_extra, delay, settle);

    sending = 1;
    fork
      begin
        for (int i = 0; i < 3000 && !env.keys.vif.fail; i++) begin
          bit write = $urandom_range(1) != 0;
          line_t line = lines[$urandom_range(lines.size()-1)];
          bm_tb_txn t;
          if ($urandom_range(4) == 0) line = hot[$urandom_range(1)];
          t = shaped(write, line, $urandom_range(1) != 0 ? 100 : 70);
          t.gap = $urandom_range(3);
          send(t, 24);
        end
        sending = 0;
      end
    join_none

    // Raise fail_i at the drawn moment, once a counter-block read or a node write is out
    env.wait_cycles(int'(delay));
    while (counter_reads_out() == 0 && node_writes_out() == 0 && waited++ < 20_000)
      env.wait_cycles(1);
    env.wait_cycles(int'(settle));
    counter_reads = counter_reads_out();
    node_writes = node_writes_out();
    in_flight = env.sb.outstanding();
    raise_cycle = env.cycle;
    env.keys.vif.fail = 1;
    if (counter_reads > 0) rounds_with_reads++;
    $display(
        "%s: fail_i at cycle %0d, %0d counter-block reads and %0d node writes outstanding, %0d requests in flight",
        name, raise_cycle, counter_reads, node_writes, in_flight);

    watch_fail(200_000);
    while (sending) env.wait_cycles(1);
    env.wait_idle();
    env.check(in_flight > 0, {name, ", requests in flight at fail_i"}, $sformatf(
              "%0d requests in flight", in_flight));
    env.check(fail_irq_seen >= 0, {name, ", fail interrupt"}, $sformatf(
              "fail_i at %0d, interrupt at %0d", raise_cycle, fail_irq_seen));
    if (fail_irq_seen < 0) return;

    // The drain ends, then region requests are refused and pass-through is served
    foreach (lines[i]) if (i < 4) region_lines.push_back(lines[i]);
    check_fail_status(name);
    expect_fault_at(name, FAULT_FAIL_INPUT, '0, 1);
    check_no_accept_while_changing(name);
    env.wait_memory_quiet();
    check_fail_service(name, region_lines, plain_lines);
    env.wait_engine_quiet();
    check_fail_writes(name, after);
    env.keys.vif.fail = 0;
    env.mem.engine_read_extra = 0;
    env.mem.engine_write_extra = 0;
    default_latency();
    leave_fail(name);
  end
  $display("fail_walk_wait: %0d of %0d rounds with a counter-block read outstanding at fail_i",
           rounds_with_reads, FAIL_WALK_ROUNDS);
endtask
