// Random protected traffic with random memory timing, members of bm_tb_tests

// Memory latency and backpressure drawn afresh, and the progress limit set from them
task random_memory_timing(string name);
  env.mem.latency_min = $urandom_range(100, 4);
  env.mem.latency_max = env.mem.latency_min + $urandom_range(140);
  env.mem.ready_percent = $urandom_range(100, 50);
  env.mem.valid_percent = $urandom_range(100, 50);
  env.mem.engine_read_extra = $urandom_range(1) != 0 ? 0 : $urandom_range(300);
  env.mem.engine_write_extra = $urandom_range(1) != 0 ? 0 : $urandom_range(600);
  env.master.ready_percent = $urandom_range(100, 60);
  env.master.valid_percent = $urandom_range(100, 60);
  $display(
      "%s: memory latency %0d to %0d, engine reads %0d and writes %0d more, ready %0d%%, valid %0d%%",
      name, env.mem.latency_min, env.mem.latency_max, env.mem.engine_read_extra,
      env.mem.engine_write_extra, env.mem.ready_percent, env.mem.valid_percent);
  set_tree_limit(name, env.mem.engine_read_extra, env.mem.engine_write_extra);
endtask

// 1,800 reads and writes of random shapes over four lines on each of 64 consecutive pages, a
// fifth of them on two hot lines, with the memory's timing and the gaps between requests drawn
// again every 300 requests. Each page's lines sit on four MAC lines, so a small cache misses and
// evicts often, and eight pages share each level-1 node.
task random_hot();
  line_t lines[$];
  line_t hot[$];
  int slots[4] = '{0, 2, 5, 7};
  env.protect();
  for (int p = 0; p < 64; p++)
    foreach (slots[k]) lines.push_back(cfg.page_line(64'(p), 8 * slots[k] + p % 8));
  hot.push_back(cfg.page_line(0, 1));
  hot.push_back(cfg.page_line(33, 9));
  env.master.w_early = 1;

  for (int part = 0; part < 6; part++) begin
    int unsigned max_gap = $urandom_range(1) != 0 ? 3 : 40;
    random_memory_timing($sformatf("random_hot part %0d", part));
    for (int i = 0; i < 300; i++) begin
      bit write = $urandom_range(1) != 0;
      line_t line = lines[$urandom_range(lines.size()-1)];
      bm_tb_txn t;
      if ($urandom_range(4) == 0) line = hot[$urandom_range(1)];
      t = shaped(write, line, $urandom_range(1) != 0 ? 100 : 70);
      t.gap = $urandom_range(max_gap);
      send(t, 24);
    end
  end
  env.wait_idle();

  // Read back and tree consistency with the memory at its default timing
  env.mem.ready_percent = 100;
  env.mem.valid_percent = 100;
  env.master.ready_percent = 100;
  env.master.valid_percent = 100;
  default_latency();
  env.mem.engine_write_extra = 0;
  set_tree_limit("random_hot read-back");
  read_all({lines, hot});
  quiet_check("random_hot");
  check_no_fault("random_hot");
endtask
