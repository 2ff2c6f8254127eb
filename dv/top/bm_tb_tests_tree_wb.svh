// Update walks under held write responses, tamper, fail_i and reset

  // Families of lines under level-1 nodes spread over the region
  function void spread_families(ref line_t lines[$], ref longint unsigned families[$],
                                input int count, input int per_page);
    for (int family = 0; family < count; family++) begin
      families.push_back(64'(family) * (cfg.pages() / 64'(count)) + 64'(8 * (family + 1)));
      family_lines(lines, families[family], 8, per_page);
    end
  endfunction

  // Metadata lines seen valid on chip while a downstream write of the same line is outstanding,
  // and samples of a level-1 node whose write is outstanding while one of its counter blocks
  // is in the eviction buffer. A line must stay off chip for two samples in a row before it
  // counts, because the model drops the write when its B is taken and the cache may insert the
  // node in that same cycle.
  int unsigned on_chip_while_written;
  int unsigned sibling_leaves_in_window;
  line_t first_on_chip;

  task watch_node_writes(longint unsigned families[$], ref bit stop);
    bit seen_last[line_t];
    while (!stop) begin
      bit seen_now[line_t];
      seen_now.delete();
      env.wait_cycles(1);
      if (tree_view == null) continue;
      foreach (env.mem.meta_wr_out[line]) begin
        bit dirty;
        line_data_t data;
        if (env.mem.meta_wr_out[line] == 0) continue;
        if (!tree_view.get_line(line, dirty, data)) continue;
        seen_now[line] = 1;
        if (seen_last.exists(line)) begin
          if (on_chip_while_written++ == 0) first_on_chip = line;
        end
      end
      seen_last = seen_now;
      foreach (families[f]) begin
        if (!env.mem.write_out(cfg.path_line(1, families[f]))) continue;
        for (int c = 0; c < 8; c++)
        if (tree_view.in_evict(cfg.child_line(1, families[f] >> 3, c))) begin
          sibling_leaves_in_window++;
          break;
        end
      end
    end
  endtask

  // Update walks rebuild level-1 nodes whose writes wait long for their Bs, while sibling
  // counter blocks leave the cache. Round 0 delays every engine B, round 1 reverses them in
  // groups of four and round 2 holds only the writes of the level-1 nodes.
  task tree_wb_insert_before_b();
    line_t lines[$];
    longint unsigned families[$];
    bit stop = 0;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency plus the largest write hold of its rounds, 800
    // cycles on the level-1 nodes
    set_tree_limit("tree_wb_insert_before_b", 0, 800);
    env.protect();
    spread_families(lines, families, 24, 1);
    write_all(lines, 32);
    on_chip_while_written = 0;
    sibling_leaves_in_window = 0;
    fork
      watch_node_writes(families, stop);
      begin
        for (int round = 0; round < 3; round++) begin
          if (round == 0) env.mem.engine_write_extra = 400;
          if (round == 1) begin
            env.mem.engine_write_extra = 0;
            env.mem.reverse_b_group = 4;
          end
          if (round == 2) begin
            env.mem.reverse_b_group = 0;
            foreach (families[f]) env.mem.line_write_extra[cfg.path_line(1, families[f])] = 800;
          end
          for (int pass = 0; pass < 2; pass++) begin
            random_traffic(300, lines, 85, 32, 0);
            pressure(cfg.pages() / 48 + 64'(round * 1400 + pass * 700), 250);
            for (int k = 0; k < 4; k++)
            foreach (families[f]) begin
              set_write(cfg.path_line(1, families[f]), cfg.pages() / 2, 8 * round + 4 * pass + k);
              set_write(cfg.path_line(0, families[f] + 64'(k)), cfg.pages() / 2,
                        8 * round + 4 * pass + k);
            end
          end
          env.wait_idle();
          quiet_check($sformatf("round %0d", round));
        end
        stop = 1;
      end
    join
    env.mem.engine_write_extra = 0;
    env.mem.reverse_b_group = 0;
    env.mem.line_write_extra.delete();
    $display(
        "tree_wb_insert_before_b: level-1 node write outstanding with a child in the eviction buffer in %0d samples, %0d node and child writes outstanding together, up to %0d tree writes outstanding",
        sibling_leaves_in_window, env.mem.family_overlaps, env.mem.tree_writes_out_max);
    env.check(sibling_leaves_in_window > 0, "sibling leaves while a node write is held",
              $sformatf("%0d samples", sibling_leaves_in_window));
    env.check(on_chip_while_written == 0, "no node on chip while its write is owed", $sformatf(
              "%0d samples, first line %h", on_chip_while_written, first_on_chip));
    lines.shuffle();
    read_all(lines);
    quiet_check("after the reads");
    check_no_fault("tree_wb_insert_before_b");
  endtask

  // Level-1 node of a page written twice, so that memory holds an older version of it
  task two_node_versions(longint unsigned target, longint unsigned thrash);
    line_t node = cfg.path_line(1, target);
    send(write_line(cfg.page_line(target, 0), any_id()));
    env.wait_idle();
    push_out(thrash);
    send(write_line(cfg.page_line(target + 1, 0), any_id()));
    env.wait_idle();
    push_out(thrash + 1000);
    env.check(env.mem.writebacks.exists(node) && env.mem.writebacks[node] >= 2,
              "node written twice", $sformatf("%0d write-backs of %h",
                                              env.mem.writebacks.exists(node) ?
                                                  env.mem.writebacks[node] : 0, node));
  endtask

  // A written level-1 node changed in memory, flipped in round 0 and replayed in round 1, and
  // found by the update walk of its dirty counter block. FAIL_ON_TAMPER stays clear, and the fail state
  // must still begin. Nothing else reads the node, because the pressure pages lie in the last
  // root subtree.
  task tree_wb_update_tamper();
    line_t plain_lines[$];
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("tree_wb_update_tamper");
    for (int j = 0; j < 2; j++) plain_lines.push_back(pass_line(40 + j));
    for (int round = 0; round < 2; round++) begin
      string name = $sformatf("tree_wb_update_tamper round %0d", round);
      longint unsigned target = cfg.pages() / 2 + 64'(8 * (11 + 5 * round));
      line_t node = cfg.path_line(1, target);
      longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
      line_t region_lines[$];
      bit [31:0] status;
      bit [31:0] info;
      bit [39:0] addr;
      bit fetched = 0;
      bit tampered = 0;
      longint start;
      int attempt;
      int unsigned after;
      int unsigned waited;
      env.fail_on_tamper = 0;
      env.protect();
      env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
      two_node_versions(target, thrash);
      quiet_check({name, ", before the tamper"});
      env.sb.fail_possible = 1;
      fork
        wait_fail_irq(3_000_000);
      join_none
      env.wait_cycles(1);
      for (attempt = 0; attempt < 6; attempt++) begin
        send(write_line(cfg.page_line(target, 2 + attempt), any_id()));
        env.wait_idle();
        env.wait_engine_quiet();
        if (round == 1 && env.mem.replay_node(1, target)) tampered = 1;
        else begin
          env.mem.flip(node, 9'($urandom_range(511)));
          tampered = round == 0;
        end
        start = env.cycle;
        flush_metadata(int'(thrash) + 2000 + 700 * attempt);
        fetched = fills_since(node, start) > 0;
        if (fetched || fail_irq_seen >= 0) break;
      end
      waited = 0;
      while (fetched && fail_irq_seen < 0 && waited++ < 2000) env.wait_cycles(1);
      env.check(tampered, {name, ", tamper applied"}, round == 0 ? "flip" : "replay");
      env.check(fetched && fail_irq_seen >= 0, {name, ", fail state"}, $sformatf(
                "node read %0d, fail interrupt at %0d after %0d attempts",
                fetched,
                fail_irq_seen,
                attempt + 1
                ));
      if (fail_irq_seen < 0) begin
        env.sb.fail_possible = 0;
        return;
      end
      wait_fail_drain(200_000);
      check_fail_status(name);
      take_fault(info, addr);
      env.check(
          info[0] && info[4:1] == 4'd6 && info[15:12] == 4'd1 && addr == {node, 6'b0}, {
          name, ", fault record"}, $sformatf(
          "FAULT_INFO %h address %h, expected type 6 level 1 address %h", info, addr, {node, 6'b0}
          ));
      env.wait_engine_quiet();
      check_fail_writes(name, after);
      for (int j = 0; j < 4; j++) region_lines.push_back(cfg.page_line(target, j));
      check_fail_service(name, region_lines, plain_lines);
      leave_fail(name);
      env.sb.fail_possible = 0;
    end
  endtask

  // Progress limit of a test in cycles, from the bounds of the specification's Progress of walks
  // (S = 4 slots, N = 16 requesters, E = 8 eviction entries), the memory's longest latency and the
  // holds that the test puts on reads and writes. While a request waits outside the slots at most
  // W walks start and A launch attempts are made, and then its own walk runs. We let every walk take a read round trip, a node-write round trip and its own
  // write-back, all held, one walk after another, and give each walk and each launch attempt 64
  // cycles for its probes, hashes and inserts, which the specification counts but does not time.
  // The request's own data read and write come on top.
  function int unsigned walk_progress_limit(int unsigned read_hold, int unsigned write_hold);
    longint unsigned depth = 64'(cfg.depth());
    longint unsigned slots = 4;
    longint unsigned requesters = 16;
    longint unsigned entries = 8;
    longint unsigned inherited = (depth - 1) * (depth + 2 * slots - 2);
    longint unsigned walks = requesters * (slots + inherited) - 1;
    longint unsigned attempts = (walks + 1) + requesters * (3 * walks + slots + entries + requesters + 1);
    longint unsigned round_trip = longint'(env.mem.latency_max) + 4;
    longint unsigned walk_time = 3 * round_trip + 64'(read_hold) + 2 * 64'(write_hold) + 64;
    longint unsigned limit = (walks + 1) * walk_time + attempts * 64 + 2 * round_trip;
    $display("progress limit %0d cycles: W %0d, A %0d, %0d cycles a walk", limit, walks, attempts,
             walk_time);
    return limit > 64'hffff_ffff ? '1 : int'(limit);
  endfunction

  // Longest time from acceptance to response of the requests logged and answered so far
  function longint longest_wait();
    longint longest = 0;
    foreach (env.sb.accepted_log[i]) begin
      bm_tb_req q = env.sb.accepted_log[i];
      if (q.done_cycle >= q.accept_cycle && q.done_cycle - q.accept_cycle > longest)
        longest = q.done_cycle - q.accept_cycle;
    end
    return longest;
  endfunction

  // Engine writes of tree nodes outstanding, from any engine source
  function int unsigned node_writes_out();
    int unsigned count = 0;
    longint unsigned node;
    foreach (env.mem.meta_wr_out[line])
    if (env.mem.meta_wr_out[line] > 0 && cfg.level_of(line, node) >= 1) count++;
    return count;
  endfunction

  // Engine reads of tree nodes so far
  function int unsigned node_reads_total();
    int unsigned total = 0;
    foreach (env.mem.level_reads[level]) if (level >= 1) total += env.mem.level_reads[level];
    return total;
  endfunction

  // Update walks keep eight or more node writes waiting for their Bs when fail_i rises. Engine
  // writes with an AW or W transfer after the first fail cycle are counted against the limit,
  // and every upstream write in flight must have its B within the fail-state bound.
  task tree_wb_fail_mid_update();
    localparam int unsigned NODE_HOLD = 6000;
    localparam int unsigned ENGINE_HOLD = 300;
    localparam int unsigned FAIL_ANSWER_LIMIT = 64;
    line_t lines[$];
    longint unsigned families[$];
    line_t plain_lines[$];
    line_t region_lines[$];
    int unsigned tree_peak = 0;
    int unsigned waited = 0;
    int unsigned after;
    int unsigned moved = 0;
    int unsigned late_w = 0;
    int unsigned in_flight = 0;
    int unsigned late_b = 0;
    int unsigned own_writes = 0;
    longint slowest_b = 0;
    longint answer_bound;
    bit sending = 1;
    longint raise_cycle;
    string late_first = "";
    string name = "tree_wb_fail_mid_update";

    // Any walk may wait on a level-1 node write, held for both holds, so every walk is given
    // them: 11.7 million cycles at depth 5 and 24.8 million at depth 8
    env.set_progress_limit(walk_progress_limit(0, NODE_HOLD + ENGINE_HOLD));
    env.sb.keep_log = 1;
    for (int j = 0; j < 2; j++) plain_lines.push_back(pass_line(50 + j));
    env.protect();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
    spread_families(lines, families, 24, 1);
    write_all(lines, 32);
    foreach (families[f]) env.mem.line_write_extra[cfg.path_line(1, families[f])] = NODE_HOLD;
    env.mem.engine_write_extra = ENGINE_HOLD;
    env.sb.fail_possible = 1;
    fork
      begin
        for (int round = 0; round < 8 && !env.keys.vif.fail; round++) begin
          random_traffic(100, lines, 85, 32, 0);
          pressure(cfg.pages() / 48 + 64'(round * 300), 150);
        end
        sending = 0;
      end
    join_none
    while (env.mem.tree_writes_out < 8 && waited < 200_000 && sending) begin
      env.wait_cycles(1);
      waited++;
      if (env.mem.tree_writes_out > tree_peak) tree_peak = env.mem.tree_writes_out;
    end
    if (env.mem.tree_writes_out > tree_peak) tree_peak = env.mem.tree_writes_out;
    raise_cycle = env.cycle;
    $display("%s: %0d tree writes outstanding at fail_i, %0d requests in flight", name,
             env.mem.tree_writes_out, env.sb.outstanding());
    env.keys.vif.fail = 1;
    fork
      watch_fail(300_000);
      begin
        while (fail_irq_seen < 0 && env.cycle < raise_cycle + 2000) env.wait_cycles(1);
        env.wait_cycles(200);
        env.mem.line_write_extra.delete();
        env.mem.engine_write_extra = 0;
      end
    join
    while (sending) env.wait_cycles(1);
    env.wait_idle();
    env.check(tree_peak >= 2, {name, ", node writes held"}, $sformatf(
              "up to %0d tree writes outstanding before fail_i", tree_peak));
    if (fail_irq_seen < 0) return;
    check_fail_status(name);
    expect_fault_at(name, FAULT_FAIL_INPUT, '0, 1);
    env.wait_memory_quiet();
    env.wait_engine_quiet();
    check_fail_writes(name, after);

    // Writes whose AW left before the fail and whose W beats left after it
    foreach (env.mem.engine_writes[i]) begin
      bm_tb_mem_write w = env.mem.engine_writes[i];
      if (w.accepted >= first_fail_cycle() || w.last_w < first_fail_cycle()) continue;
      moved++;
      if (fail_drained < 0 || w.last_w > fail_drained) late_w++;
    end
    env.check(after + moved <= FAIL_WRITE_LIMIT, {name, ", AW or W after fail"}, $sformatf(
              "%0d engine writes with an AW and %0d more with a W transfer from the first fail cycle, at most %0d",
              after,
              moved,
              FAIL_WRITE_LIMIT
              ));
    env.check(late_w == 0, {name, ", no W after drain"}, $sformatf(
              "%0d engine W transfers after STATUS.CHANGING read 0", late_w));

    // A write in flight waits only for its own downstream write, if it has one, whose W beats can
    // queue behind those of every engine and data write ahead of it (32 writes of four beats),
    // and then gets its B within the specification's 64 cycles. A write without one gets its B
    // within 64 cycles of the first fail cycle. Either bound starts no earlier than the write's last
    // W beat, the response to its own merge read if that was offered by the fail, and the B of the
    // write before it with the same ID, since B order per ID holds. Held engine writes must not
    // delay either.
    answer_bound = longint'(env.mem.latency_max) + 32 * 4 + longint'(FAIL_ANSWER_LIMIT);
    foreach (env.sb.accepted_log[i]) begin
      bm_tb_req q = env.sb.accepted_log[i];
      longint   answered;
      longint   bound;
      longint   base;
      if (!q.write || q.accept_cycle > first_fail_cycle()) continue;
      if (q.done_cycle >= q.accept_cycle && q.done_cycle < first_fail_cycle()) continue;
      in_flight++;
      own_writes += q.dn_b_seen;
      bound = q.dn_b_seen ? answer_bound : longint'(FAIL_ANSWER_LIMIT);
      base = port_b_base(q, first_fail_cycle());
      answered = q.done_cycle >= q.accept_cycle ? q.done_cycle - base : -1;
      if (answered > slowest_b) slowest_b = answered;
      if (answered < 0 || answered > bound) begin
        if (late_b++ == 0) late_first = $sformatf(", first %s B after %0d", q.describe(), answered);
      end
    end
    env.check(in_flight > 0 && late_b == 0, {name, ", writes answered after fail"}, $sformatf(
              "%0d of %0d writes in flight (%0d with a downstream write) late or unanswered, slowest B %0d cycles after the first fail cycle or the later start of its bound, bound %0d or %0d%s",
              late_b,
              in_flight,
              own_writes,
              slowest_b,
              FAIL_ANSWER_LIMIT,
              answer_bound,
              late_first
              ));
    $display("%s: longest response %0d cycles against a progress limit of %0d", name,
             longest_wait(), env.watchdog_limit);
    for (int j = 0; j < 4; j++) region_lines.push_back(lines[j]);
    check_fail_service(name, region_lines, plain_lines);
    env.keys.vif.fail = 0;
    leave_fail(name);
    env.sb.fail_possible = 0;
  endtask

  // Reset with the master and the memory while writes of tree nodes are held, in every round,
  // then an access in the first cycle after it. The writes that the reset cuts off land whole, in
  // part or not at all. The new session runs under a key pair never used before. It reads the
  // lines of half of the families as never written and merges partial writes into some of them,
  // writes the other half again, pushes its metadata out and reads everything back, so that its
  // walks read the nodes it wrote over whatever the cut-off writes left in memory.
  task tree_wb_reset_mid_update();
    localparam int unsigned NODE_HOLD = 1500;
    localparam int unsigned RESET_WAIT = 100_000;
    line_t lines[$];
    line_t fresh[$];
    line_t old_only[$];
    longint unsigned families[$];
    line_t plain_lines[$];
    bit [255:0] pairs[$];
    bm_tb_tree_check tree;
    longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);

    // Any walk may wait on a held node write, so every walk is given the hold: 4.3 million
    // cycles at depth 5 and 9.2 million at depth 8
    env.set_progress_limit(walk_progress_limit(0, NODE_HOLD));
    env.sb.keep_log = 1;
    for (int j = 0; j < 2; j++) plain_lines.push_back(pass_line(70 + j));
    spread_families(lines, families, 16, 1);
    foreach (lines[i])
      if ((i / 8) % 2 == 0) fresh.push_back(lines[i]);
      else old_only.push_back(lines[i]);
    for (int round = 0; round < 2; round++) begin
      string name = $sformatf("tree_wb_reset_mid_update round %0d", round);
      int unsigned waited = 0;
      int unsigned extra = 0;
      int unsigned held;
      int unsigned node_reads;
      int unsigned stale;
      bit [255:0] pair;
      bit reused = 0;
      env.protect();
      pairs.push_back({env.keys.enc, env.keys.mac});
      write_all(lines, 32);

      // This session's counter blocks and nodes reach memory, then are dirtied again
      push_out(thrash + 64'(round * 2000 + 1000));
      for (int level = 1; level < int'(cfg.depth()); level++)
      foreach (families[f]) env.mem.line_write_extra[cfg.path_line(level, families[f])] = NODE_HOLD;
      random_traffic(200, lines, 85, 32, 0);

      // Dirty counter blocks pushed out until two node writes are held
      while (node_writes_out() < 2 && waited < RESET_WAIT) begin
        if (env.master.pending() < 8) begin
          pressure(cfg.pages() / 48 + 64'(round * 50_000 + extra), 16);
          extra += 16;
        end
        env.wait_cycles(1);
        waited++;
      end
      held = node_writes_out();
      $display("%s: %0d node writes and %0d requests outstanding at reset, cycle %0d", name, held,
               env.sb.outstanding(), env.cycle);
      env.mem.cut_off_landing = 1;
      env.apply_reset($urandom_range(8, 1));
      env.mem.cut_off_landing = 0;
      env.mem.line_write_extra.delete();
      $display(
          "%s: the reset cut off %0d node writes, %0d of them landed, and of all writes %0d landed whole, %0d in part, %0d not",
          name, env.mem.cut_off_nodes, env.mem.cut_off_nodes_landed, env.mem.cut_off_whole,
          env.mem.cut_off_part, env.mem.cut_off_dropped);
      env.check(
          env.mem.cut_off_nodes > 0, {name, ", node writes cut off by the reset"}, $sformatf(
          "%0d node writes outstanding at the reset after %0d cycles", env.mem.cut_off_nodes, waited
          ));

      // An access in the first cycle after reset
      env.master.send(read_line(plain_lines[0], 1));
      env.master.send(write_line(plain_lines[1], 2));
      env.wait_idle();
      check_no_fault({name, ", after reset"});

      // New session
      env.protect();
      pair = {env.keys.enc, env.keys.mac};
      foreach (pairs[k]) reused |= pairs[k] == pair;
      env.check(!reused, {name, ", key pair never used before"}, $sformatf(
                "%0d pairs loaded before", pairs.size()));
      pairs.push_back(pair);
      read_all(old_only);

      // Partial writes to a quarter of them merge into zeros
      foreach (old_only[i]) if (i % 4 == 0) send(shaped(1, old_only[i], 70));
      env.wait_idle();
      write_all(fresh, 32);
      read_all(fresh);
      push_out(thrash + 64'(round * 2000));
      node_reads = node_reads_total();
      fresh.shuffle();
      read_all(fresh);
      old_only.shuffle();
      read_all(old_only);
      node_reads = node_reads_total() - node_reads;
      env.check(node_reads > 0, {name, ", nodes of the new session read back"}, $sformatf(
                "%0d node reads", node_reads));

      // The paths of the other half of the families join the check, which must find copies from
      // the earlier session in memory and take none of them
      tree  = consistency();
      stale = tree.stale_seen;
      tree.extra.delete();
      foreach (old_only[i])
      for (int level = 0; level < int'(cfg.depth()); level++)
      tree.extra[cfg.path_line(level, cfg.page_of(old_only[i]))] = 1;
      quiet_check({name, ", new session"});
      stale = tree.stale_seen - stale;
      env.check(stale > 0, {name, ", copies from before the reset in memory"}, $sformatf(
                "%0d counter blocks and nodes", stale));
      check_no_fault({name, ", new session"});
      if (round == 0) env.disable_protection();
    end
    $display(
        "tree_wb_reset_mid_update: longest response %0d cycles against a progress limit of %0d",
        longest_wait(), env.watchdog_limit);
  endtask

  // Protocol-model counterexamples. P is the level-1 node over pages 0 to 7 and P2 the node
  // above it. The cache is small and the memory holds chosen reads and writes long, so that the
  // sequences of the model can happen. Each test checks that its sequence took place and that
  // the rule against it held.

  function bit on_chip(line_t line, output bit dirty);
    line_data_t data;
    dirty = 0;
    if (tree_view == null) return 0;
    return tree_view.get_line(line, dirty, data);
  endfunction

  function bit read_out(line_t line);
    foreach (env.mem.reads[i]) if (line_of(env.mem.reads[i].addr) == line) return 1;
    return 0;
  endfunction

  // A line valid on chip and in the eviction buffer at once, sampled every cycle until stop
  int unsigned two_owners;
  int unsigned sequence_seen;

  task watch_owner(line_t watched[$], ref bit stop);
    while (!stop) begin
      env.wait_cycles(1);
      if (tree_view == null) continue;
      foreach (watched[i]) begin
        bit dirty;
        if (on_chip(watched[i], dirty) && tree_view.in_evict(watched[i])) two_owners++;
      end
    end
  endtask

  // Two metadata lines can share a set when their low four address bits match, because the set is
  // given by the low four bits at 4 KiB and by the low six at 16 KiB
  function bit model_same_set(line_t a, line_t b);
    return a[3:0] == b[3:0];
  endfunction

  function bit model_near(line_t line, line_t keep[$]);
    foreach (keep[i]) if (model_same_set(line, keep[i])) return 1;
    return 0;
  endfunction

  int unsigned model_push_next;

  // Full writes to count pages outside the first root subtree whose counter blocks share the low
  // six address bits of target, so they land in its set up to 16 KiB. Pages with a level-1 or
  // level-2 node in the set of a line of keep are skipped, and each data line is chosen so that
  // its MAC line misses those sets too.
  task model_push(line_t target, line_t keep[$], int count);
    longint unsigned first = cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    longint unsigned span = (cfg.pages() - first) / 64;
    longint unsigned residue = 64'(target - cfg.path_line(0, 0)) % 64;
    int sent = 0;
    for (int tries = 0; sent < count && tries < 64 * count; tries++) begin
      longint unsigned page = first + residue + 64 * (64'(model_push_next++) % span);
      int unsigned j = (model_push_next * 13) % 64;
      if (model_near(cfg.path_line(1, page), keep) || model_near(cfg.path_line(2, page), keep))
        continue;
      for (int step = 0; step < 8 && model_near(cfg.mac_line(cfg.page_line(page, j)), keep); step++)
        j = (j + 8) % 64;
      send(write_line(cfg.page_line(page, j), any_id()), 32);
      sent++;
    end
  endtask

  function int unsigned writes_since(line_t line, longint first);
    int unsigned count = 0;
    foreach (env.mem.engine_writes[i])
    if (line_of(env.mem.engine_writes[i].addr) == line && env.mem.engine_writes[i].accepted >= first)
      count++;
    return count;
  endfunction

  // An upstream write of a line not yet answered
  function bit write_pending(line_t line);
    for (int id = 0; id < 64; id++)
    foreach (env.sb.wr_q[id][i]) if (env.sb.wr_q[id][i].line == line) return 1;
    return 0;
  endfunction

  // Engine reads of a line outstanding now
  function int unsigned reads_out(line_t line);
    int unsigned count = 0;
    foreach (env.mem.reads[i]) if (line_of(env.mem.reads[i].addr) == line) count++;
    return count;
  endfunction

  // Full writes to pages 0 and 1 with P and P2 off chip and their reads held, so that the walk
  // of page 0 holds them while the counter block of page 1 is pushed out by fills of its set. The
  // block's update walk needs P and P2 too. The sequence counts while page 1's block is in the
  // eviction buffer, page 0's write still waits for its counter block and a read of P or P2 is
  // outstanding: both walks need the same nodes at once and one of them reads them. Without claims
  // the two walks would read P2 side by side and one would trust a stale copy. The rule is checked
  // directly as well: never two reads of P or of P2 outstanding at once.
  //
  // Page 1's block is brought back by a write, because a clean block is the first choice of a fill
  // into its set and would be dropped by the traffic that pushes P and P2 out. The push of the
  // block waits for page 1's write to be answered, so that the write cannot meet the block in the
  // eviction buffer and take it back.
  localparam int unsigned CLAIMS_READ_HOLD = 1500;

  task tree_wb_model_claims();
    line_t node = cfg.path_line(1, 0);
    line_t upper = cfg.path_line(2, 0);
    line_t block = cfg.path_line(0, 1);
    line_t block_zero = cfg.path_line(0, 0);
    longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    line_t lines[$];
    line_t watched[$];
    bit stop = 0;
    bit dirty;
    int unsigned rounds = 0;
    int unsigned double_reads = 0;
    env.protect();

    env.set_progress_limit(walk_progress_limit(CLAIMS_READ_HOLD, 0));
    lines.push_back(cfg.page_line(0, 0));
    lines.push_back(cfg.page_line(1, 0));
    watched = '{node, upper};
    two_owners = 0;
    sequence_seen = 0;
    fork
      watch_owner(watched, stop);
      for (int round = 0; round < 4; round++) begin
        bit block_dirty;
        bit block_zero_on_chip;
        bit node_on_chip;
        bit upper_on_chip;
        int unsigned round_samples = 0;
        write_all(lines);
        push_out(thrash + 64'(1200 * round));

        // Page 1's counter block back on chip, then P and P2 pushed out of their sets
        write_all(lines[1:1]);
        for (int k = 0; k < 8; k++) begin
          set_write(node, cfg.pages() / 2, 8 * round + k);
          set_write(upper, cfg.pages() / 2 + 64'(4096), 8 * round + k);
        end
        env.wait_idle();
        env.wait_engine_quiet(50);
        block_dirty = on_chip(block, dirty) && dirty;
        block_zero_on_chip = on_chip(block_zero, dirty);
        node_on_chip = on_chip(node, dirty);
        upper_on_chip = on_chip(upper, dirty);
        $display("tree_wb_model_claims round %0d: block 1 dirty on chip %0d, block 0 %0d, P %0d, P2 %0d",
                 round, block_dirty, block_zero_on_chip, node_on_chip, upper_on_chip);
        if (!block_dirty || block_zero_on_chip || node_on_chip || upper_on_chip) continue;
        rounds++;
        env.mem.line_read_extra[node] = CLAIMS_READ_HOLD;
        env.mem.line_read_extra[upper] = CLAIMS_READ_HOLD;
        send(write_line(lines[0], any_id()));
        env.wait_cycles(20);
        send(write_line(lines[1], any_id()));
        fork
          begin
            for (int waited = 0; waited < 1000 && write_pending(lines[1]); waited++)
              env.wait_cycles(1);
            model_push(block, '{node, upper}, 12);
          end
          begin
            longint stop_cycle = env.cycle + 2 * CLAIMS_READ_HOLD;
            while (env.cycle < stop_cycle) begin
              env.wait_cycles(1);
              if (reads_out(node) > 1 || reads_out(upper) > 1) double_reads++;
              if (tree_view == null || !tree_view.in_evict(block) || !write_pending(lines[0]))
                continue;
              if (reads_out(node) > 0 || reads_out(upper) > 0) round_samples++;
            end
          end
        join
        $display("tree_wb_model_claims round %0d: sequence in %0d samples", round, round_samples);
        sequence_seen += round_samples;
        env.wait_idle();
        env.mem.line_read_extra.delete();
        read_all(lines);
        quiet_check($sformatf("round %0d", round));
      end
      stop = 1;
    join
    $display(
        "tree_wb_model_claims: %0d rounds with page 1's block dirty and block 0, P and P2 off chip, page 1's block in the eviction buffer and page 0's write waiting while P or P2 was read in %0d samples",
        rounds, sequence_seen);
    env.check(rounds > 0 && sequence_seen > 0, "sequence reached", $sformatf(
              "%0d rounds, %0d samples", rounds, sequence_seen));
    env.check(double_reads == 0, "one walk reads a node", $sformatf(
              "%0d samples with two reads of P or P2 outstanding", double_reads));
    env.check(two_owners == 0, "one owner", $sformatf("%0d samples with two", two_owners));
    read_all(lines);
    check_no_fault("tree_wb_model_claims");
  endtask

  // P made dirty on chip by the counter blocks of pages 2 and 3: the first update walk rebuilds P
  // and keeps it on chip, the second patches it. P is then pushed out with its write held 1,500
  // cycles, and while P is outstanding, reads of page 2 need the counter block again. Its verify
  // walk must wait for P's write instead of reading P's old memory copy. The memory model fails
  // any engine read of a line that waits in the eviction buffer or whose write is outstanding, and
  // the test checks that the walk read P only after P's B.
  task tree_wb_model_outstanding();
    line_t node = cfg.path_line(1, 2);
    line_t block = cfg.path_line(0, 2);
    line_t other = cfg.path_line(0, 3);
    longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    line_t lines[$];
    line_t watched[$];
    bit stop = 0;
    int unsigned patched = 0;
    int unsigned waited = 0;
    int unsigned early = 0;
    if (tree_view == null) begin
      env.check(0, "cache view", "the sequence is found through the cache view");
      return;
    end
    env.protect();

    // P's write is held 1,500 cycles
    env.set_progress_limit(walk_progress_limit(0, 1500));
    lines.push_back(cfg.page_line(2, 0));
    lines.push_back(cfg.page_line(2, 1));
    lines.push_back(cfg.page_line(3, 8));
    watched = '{node, block, other};
    two_owners = 0;
    sequence_seen = 0;
    write_all(lines);
    fork
      watch_owner(watched, stop);
      for (int round = 0; round < 4; round++) begin
        bit node_on_chip;
        bit node_dirty;
        bit dirty;
        longint sent_at = -1;
        longint start;

        // Both counter blocks dirty on chip, then pushed out one after the other
        push_out(thrash + 64'(1200 * round));
        write_all(lines);
        start = env.cycle;
        for (int b = 0; b < 2; b++) begin
          line_t leaving = b == 0 ? block : other;
          model_push(leaving, '{node}, 10);
          env.wait_idle();
          env.wait_engine_quiet(50);
          node_on_chip = on_chip(node, node_dirty);
          $display(
              "tree_wb_model_outstanding round %0d: block %h pushed out, on chip %0d; P on chip %0d dirty %0d, read %0d and written %0d times",
              round, leaving, on_chip(leaving, dirty), node_on_chip, node_dirty,
              fills_since(node, start), writes_since(node, start));
        end
        if (!node_on_chip || !node_dirty || on_chip(block, dirty) || tree_view.in_evict(block))
          continue;
        patched++;

        // P out with its write held, and page 2 read while P is outstanding
        env.mem.line_write_extra[node] = 1500;
        fork
          model_push(node, '{block}, 12);
          begin
            longint stop_cycle = env.cycle + 6000;
            while (env.cycle < stop_cycle && sent_at < 0) begin
              env.wait_cycles(1);
              if (!tree_view.in_evict(node) && !env.mem.write_out(node)) continue;
              if (on_chip(block, dirty) || tree_view.in_evict(block)) break;
              sent_at = env.cycle;
              send(read_line(lines[0], any_id()));
              send(read_line(lines[1], any_id()));
            end
          end
        join
        env.wait_idle();
        env.wait_engine_quiet(50);
        env.mem.line_write_extra.delete();
        if (sent_at >= 0) begin
          bm_tb_mem_read first = first_fill(node, sent_at);
          longint done = env.mem.write_done_cycle.exists(node) ? env.mem.write_done_cycle[node] : -1;
          $display(
              "tree_wb_model_outstanding round %0d: page 2 read at %0d with P outstanding, P's B at %0d, P read at %0d",
              round, sent_at, done, first == null ? -1 : first.offer);
          sequence_seen++;
          if (first != null && done >= sent_at && first.offer > done) waited++;
          if (first != null && first.offer <= done) early++;
        end
        read_all(lines);
        quiet_check($sformatf("round %0d", round));
      end
      stop = 1;
    join
    $display(
        "tree_wb_model_outstanding: %0d rounds with P dirty on chip, %0d with page 2 read while P was outstanding, %0d of them with P read after its B",
        patched, sequence_seen, waited);
    env.check(waited > 0, "sequence reached", $sformatf(
              "%0d rounds with P patched, %0d reads while P was outstanding, %0d walks read P after its B",
              patched, sequence_seen, waited));
    env.check(early == 0, "P not read before its B", $sformatf("%0d rounds", early));
    env.check(two_owners == 0, "one owner", $sformatf("%0d samples with two", two_owners));
    read_all(lines);
    check_no_fault("tree_wb_model_outstanding");
  endtask

  // Writes to lines 0 and 1 of one page. The counter block leaves dirty and its update walk
  // waits on a held read of P, while a write to line 1 looks the block up.
  task tree_wb_model_locked_entry();
    longint unsigned page = 64'(8 * 9);
    line_t node = cfg.path_line(1, page);
    line_t block = cfg.path_line(0, page);
    longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    line_t lines[$];
    line_t watched[$];
    bit stop = 0;
    env.protect();
    lines.push_back(cfg.page_line(page, 0));
    lines.push_back(cfg.page_line(page, 1));
    watched = '{block};
    two_owners = 0;
    sequence_seen = 0;

    // P's read and the block's write are held 800 cycles
    env.set_progress_limit(walk_progress_limit(800, 800));
    write_all(lines);
    push_out(thrash);
    fork
      watch_owner(watched, stop);
      for (int round = 0; round < 6; round++) begin
        bit sent = 0;
        longint stop_cycle;
        send(write_line(lines[0], any_id()));
        env.wait_idle();
        env.mem.line_read_extra[node] = 800;
        env.mem.line_write_extra[block] = 800;
        fork
          for (int k = 0; k < 8; k++) set_write(block, cfg.pages() / 2, 8 * round + k);
          begin
            stop_cycle = env.cycle + 4000;
            while (env.cycle < stop_cycle && !sent) begin
              env.wait_cycles(1);
              if (tree_view != null && tree_view.in_evict(block)) begin
                send(write_line(lines[1], any_id()));
                sent = 1;
                sequence_seen++;
              end
            end
          end
        join
        if (!sent) send(write_line(lines[1], any_id()));
        env.wait_idle();
        env.mem.line_read_extra.delete();
        env.mem.line_write_extra.delete();
        read_all(lines);
        quiet_check($sformatf("round %0d", round));
      end
      stop = 1;
    join
    $display(
        "tree_wb_model_locked_entry: write to line 1 sent while the block was in the eviction buffer in %0d of 6 rounds",
        sequence_seen);
    env.check(sequence_seen > 0, "sequence reached", $sformatf("%0d rounds", sequence_seen));
    env.check(two_owners == 0, "one owner", $sformatf("%0d samples with two", two_owners));
    read_all(lines);
    check_no_fault("tree_wb_model_locked_entry");
  endtask

  // Counts of the tree pin checker for some lines, less the counts at a start
  function int unsigned model_pin_count(bit misses, line_t lines[$], int unsigned start[line_t]);
    int unsigned total = 0;
    foreach (lines[i]) begin
      int unsigned now = misses ? bm_tb_pin_pkg::count(bm_tb_pin_pkg::pin_misses, lines[i]) :
          bm_tb_pin_pkg::count(bm_tb_pin_pkg::pinned_set_fills, lines[i]);
      total += now - (start.exists(lines[i]) ? start[lines[i]] : 0);
    end
    return total;
  endfunction

  function void model_pin_mark(bit misses, line_t lines[$], ref int unsigned start[line_t]);
    foreach (lines[i])
      start[lines[i]] = misses ? bm_tb_pin_pkg::count(bm_tb_pin_pkg::pin_misses, lines[i]) :
          bm_tb_pin_pkg::count(bm_tb_pin_pkg::pinned_set_fills, lines[i]);
  endfunction

  // Counter blocks of pages 1 to 4 dirty on chip under P, pushed out together while fills land
  // in the set that holds P, P2 and page 0's block at 4 and 16 KiB (and at 4 KiB the nodes above
  // them too). Reads of P and P2 are held, so a walk whose lowest ancestor on chip is higher keeps
  // its pin through the read. The sequence of the model is a lookup that drops the ancestor
  // between an update walk's second probe and its patch: the test needs a fill or insert into the
  // set of a pinned node of the path, which the tree pin checker (dv/checkers/
  // bm_tree_pin_checker.sv) counts. The checker also asserts that a pinned node answers every
  // probe until its patch. The test runs four rounds, and up to twelve until the sequence is seen.
  task tree_wb_model_pin();
    string name = "tree_wb_model_pin";
    line_t node = cfg.path_line(1, 0);
    line_t upper = cfg.path_line(2, 0);
    longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    line_t lines[$];
    line_t blocks[$];
    line_t watched[$];
    line_t path[$];
    int unsigned start[line_t];
    bit stop = 0;
    int unsigned seen = 0;
    int unsigned pinned_cycles = 0;
    env.protect();

    // Reads of P and P2 are held up to 1,400 cycles
    env.set_progress_limit(walk_progress_limit(1400, 0));
    for (int p = 1; p <= 4; p++) begin
      lines.push_back(cfg.page_line(64'(p), 8 * p));
      blocks.push_back(cfg.path_line(0, 64'(p)));
    end
    for (int level = 1; level < cfg.depth(); level++) path.push_back(cfg.path_line(level, 1));
    watched = '{node, upper};
    two_owners = 0;
    write_all(lines);
    model_pin_mark(0, path, start);
    fork
      watch_owner(watched, stop);
      for (int round = 0; round < 12 && (round < 4 || model_pin_count(0, path, start) == 0);
           round++) begin
        bit dirty;
        int unsigned on_path = 0;
        int unsigned offset = 1000 * (round % 4);
        push_out(thrash + 64'(offset));
        write_all(lines);
        for (int level = 1; level < cfg.depth(); level++)
          on_path += on_chip(cfg.path_line(level, 1), dirty);
        env.mem.line_read_extra[node] = 400 + 200 * (round % 6);
        env.mem.line_read_extra[upper] = 400 + 200 * (round % 6);
        fork
          foreach (blocks[b]) model_push(blocks[b], '{node}, 6);
          for (int k = 0; k < 4; k++) begin
            model_push(node, blocks, 6);
            env.wait_cycles(30 + 15 * (round % 4));
          end
        join
        env.wait_idle();
        env.wait_engine_quiet(50);
        env.mem.line_read_extra.delete();
        $display("%s round %0d: %0d path nodes on chip before, %0d events so far", name, round,
                 on_path, model_pin_count(0, path, start));
        read_all(lines);
        quiet_check($sformatf("round %0d", round));
      end
      stop = 1;
    join
    seen = model_pin_count(0, path, start);
    for (int level = 1; level < cfg.depth(); level++)
      pinned_cycles += bm_tb_pin_pkg::count(bm_tb_pin_pkg::pinned_cycles, cfg.path_line(level, 1));
    $display(
        "%s: %0d fills into the set of a pinned node of the path of pages 1 to 4, %0d cycles with a node of the path pinned",
        name, seen, pinned_cycles);
    env.check(seen > 0, "sequence reached", $sformatf("%0d events", seen));
    env.check(two_owners == 0, "one owner", $sformatf("%0d samples with two", two_owners));
    read_all(lines);
    quiet_check("after the reads");
    check_no_fault(name);
  endtask

  // Writes over the children of 16 level-1 nodes that share P's set at 4 and 16 KiB (node 64 m
  // covers pages 512 m to 512 m + 7). Their counter blocks crowd seven other sets, so update walks keep
  // launching against nodes on chip while other walks insert nodes into the same few sets. The
  // sequence of the model is an ancestor dropped between a launch's first probe and its second.
  // The tree pin checker sees it as a pinning probe that misses a node which a probe of the same
  // launch attempt hit, and counts it for a node of any level, because the rule is the same on
  // every level. The attempt must then hand its request back rather than patch a node that is
  // gone, and the tree consistency check shows that no update was lost. The oldest waiting
  // request pins its ancestor at the first probe, so its attempts cannot meet this, and the
  // checker's assertion that a pinned node answers every probe would fire if they did. The test
  // runs three rounds of traffic, and up to twelve until the sequence is seen.
  task tree_wb_model_reprobe();
    line_t lines[$];
    int unsigned first_drops = bm_tb_pin_pkg::pin_drops;
    int unsigned first_probes = bm_tb_pin_pkg::pin_probes;
    int unsigned seen = 0;
    env.protect();

    // No memory holds
    env.set_progress_limit(walk_progress_limit(0, 0));
    for (int m = 0; m < 16; m++)
    for (int j = 1; j < 8; j++) lines.push_back(cfg.page_line(64'(512 * m + j), 8 * j + m % 8));
    write_all(lines, 32);
    for (int round = 0; round < 12 && (round < 3 || seen == 0); round++) begin
      random_traffic(400, lines, 85, 32, 0);
      env.wait_idle();
      seen = bm_tb_pin_pkg::pin_drops - first_drops;
      $display(
          "tree_wb_model_reprobe round %0d: %0d of %0d pinning probes missed a node that their launch attempt had hit",
          round, seen, bm_tb_pin_pkg::pin_probes - first_probes);
    end
    env.wait_engine_quiet();
    quiet_check("after the writes");
    env.check(seen > 0, "sequence reached", $sformatf(
              "%0d of %0d pinning probes missed a node that their attempt had hit", seen,
              bm_tb_pin_pkg::pin_probes - first_probes));
    lines.shuffle();
    read_all(lines, 32);
    quiet_check("after the reads");
    check_no_fault("tree_wb_model_reprobe");
  endtask
