// Age order of waiting walk requests

  // Response bound of this test from the specification's bounds and the holds below. A request
  // waits outside the slots for at most W walks and A launch attempts, and then runs its own walk.
  // We take every walk as if it ran alone: one read round trip, one node-write round trip and the
  // write-back's round trip at the memory model's 140-cycle worst case, plus 2D - 1 hashes of
  // 32 cycles (a node's four beats, the multiplier free one cycle in eight) and D - 1 inserts of
  // four rows. A launch attempt is two probes and a claim, which we count as 8 cycles. The held
  // walks add their holds once each, because a hold delays only the walk that reads or writes the
  // held line. At D = 5 this gives 768 * 724 + 38,048 * 8 = 860,416 cycles plus the holds.
  function int unsigned age_limit(int unsigned held);
    int unsigned d = cfg.depth();
    int unsigned slots = 4;
    int unsigned requesters = 16;
    int unsigned entries = 8;
    int unsigned inherited = (d - 1) * (d + 2 * slots - 2);
    int unsigned walks = requesters * (slots + inherited) - 1;
    int unsigned attempts = (walks + 1) + requesters * (3 * walks + slots + entries + requesters + 1);
    int unsigned walk_cycles = 3 * 140 + (2 * d - 1) * 32 + (d - 1) * 4;
    return (walks + 1) * walk_cycles + attempts * 8 + held;
  endfunction

  // First engine write of a line accepted from cycle first on, or null
  function bm_tb_mem_write first_write(line_t line, longint first);
    foreach (env.mem.engine_writes[i])
    if (line_of(
            env.mem.engine_writes[i].addr
        ) == line && env.mem.engine_writes[i].accepted >= first)
      return env.mem.engine_writes[i];
    return null;
  endfunction

  // The four low bits of a line address pick its set in the 4 KiB cache (16 sets of four ways)
  function bit same_set(line_t a, line_t b);
    return a % 16 == b % 16;
  endfunction

  // Whether the MAC line of line j of a page and the nodes of levels 1 to 4 above its counter
  // block all stay out of the set of line avoid, so that their misses and inserts never take its
  // way. Nodes above level 4 are few, and in a deep tree one of them falls in the set for half
  // of the region, so they are left out.
  function bit nodes_clear(line_t avoid, longint unsigned page, int unsigned j);
    if (same_set(cfg.mac_line(cfg.page_line(page, j)), avoid)) return 0;
    for (int level = 1; level < int'(cfg.depth()) && level <= 4; level++)
    if (same_set(cfg.path_line(level, page), avoid)) return 0;
    return 1;
  endfunction

  // Line j of the k-th page from first on, in steps of step pages, whose metadata stays out of
  // the set of line avoid and whose counter block is (with in_set) or is not in the set of line
  // target
  function line_t clear_line(line_t avoid, line_t target, bit in_set, longint unsigned first,
                             longint unsigned step, int unsigned j, int unsigned k = 0);
    int unsigned found = 0;
    for (
        longint unsigned page = first;
        page < first + 16384 * step && page < cfg.pages();
        page += step
    )
    if (nodes_clear(avoid, page, j) && same_set(cfg.path_line(0, page), target) == in_set)
      if (found++ == k) return cfg.page_line(page, j);
    return cfg.page_line(first, j);
  endfunction

  // The sequence that the protocol model finds when an ancestor's update walk does not inherit
  // the age of the request it blocks. P is the level-1 node over pages 0 to 7 and O a write to
  // page 0 whose counter block is off chip. Four verify walks with held block reads go first, so
  // O waits. Reads of six more pages follow O, so that newer walks compete for O's allowance.
  // P, dirty on chip, is then pushed out by misses in its set, so its update request is newer
  // than O and O's probe meets P outstanding. P's walk must start ahead of O, and O's walk only
  // after P's B. The ports do not show whether O was the oldest when P's walk started, so the
  // test reports how many newer walks read their counter blocks before P was written.
  //
  // The cache keeps a dirty line while its set has a clean way to spare, so P leaves only once
  // misses in flight own the other three ways. In the 4 KiB build P sits in set 0 together with
  // O's MAC line and those of the six reads (line 5 of even pages), and the full writes after
  // them add counter blocks of set 0.
  task tree_age_inherit();
    line_t node = cfg.path_line(1, 0);
    line_t block = cfg.path_line(0, 0);
    longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    longint unsigned quarter = cfg.pages() / 4;
    // At 16 GiB the level-5 node over pages / 2 + quarter / 2 falls into P's set, so the pages
    // that push P's children out start one level-5 node later
    longint unsigned push_first = cfg.pages() / 2 + quarter / 2 + cfg.pages() / 128;
    int unsigned hold = 2000;
    int unsigned node_hold = 600;
    line_t lines[$];
    line_t holders[$];
    line_t newer[$];
    line_t all[$];
    int unsigned patched = 0;
    int unsigned seen = 0;
    int unsigned in_order = 0;
    env.set_progress_limit(age_limit(4 * hold + node_hold));
    env.protect();
    for (int child = 0; child < 8; child++) lines.push_back(cfg.page_line(64'(child), 0));

    // Holders in the three quarters of the region that P is not in, two of them in one quarter
    // under different level-3 nodes, so that the four walks claim no common node below level 4.
    // Line 11 keeps the MAC line of an even page out of P's set.
    for (int k = 0; k < 4; k++)
      holders.push_back(clear_line(
                        node, node, 0, quarter * 64'(1 + k % 3) + quarter / 2 * 64'(k / 3), 8, 11));
    for (int k = 0; k < 6; k++) newer.push_back(cfg.page_line(quarter + 64'(64 * k + 8), 5));
    all = {lines, holders, newer};
    write_all(all);

    for (int round = 0; round < 4; round++) begin
      bit node_on_chip;
      bit node_dirty;
      bit block_on_chip;
      bit dirty;
      bit kept = 0;
      int unsigned held = 0;
      int unsigned ahead = 0;
      int unsigned children = 0;
      longint start;
      longint sent;
      longint left = -1;
      bm_tb_mem_read fill;
      bm_tb_mem_write node_write;

      // Clean cache, then P dirty on chip from the update walk of a child pushed out. A child's
      // walk that finds P off chip rebuilds it and keeps it clean, so children are pushed out
      // one after another until P is dirty.
      push_out(thrash + 64'(1200 * round));
      for (int child = 1; child < 8 && !(on_chip(node, dirty) && dirty); child++) begin
        line_t child_block = cfg.path_line(0, 64'(child));
        children++;
        send(write_line(lines[child], any_id()));
        env.wait_idle();
        for (int k = 0; k < 8; k++)
        send(write_line(clear_line(node, child_block, 1, push_first, 1, 13, 8 * round + k),
                        any_id()), 32);
        env.wait_idle();
        env.wait_engine_quiet(50);
      end
      node_on_chip  = on_chip(node, node_dirty);
      block_on_chip = on_chip(block, dirty);
      $display(
          "tree_age_inherit round %0d: P on chip %0d dirty %0d after %0d children, block 0 on chip %0d",
          round, node_on_chip, node_dirty, children, block_on_chip);
      if (!node_on_chip || !node_dirty || block_on_chip) continue;
      patched++;

      // Walk slots filled, then O, then P pushed out and newer walks behind it
      foreach (holders[k]) env.mem.line_read_extra[cfg.ctr_line(holders[k])] = hold;
      env.mem.line_write_extra[node] = node_hold;
      start = env.cycle;
      fork
        begin
          longint stop_cycle = env.cycle + 4000;
          while (env.cycle < stop_cycle && left < 0) begin
            env.wait_cycles(1);
            if (tree_view != null && tree_view.in_evict(node)) left = env.cycle;
          end
        end
        begin
          foreach (holders[k]) send(read_line(holders[k], any_id()));
          env.wait_cycles(60);
          kept = on_chip(node, dirty) && dirty;
          sent = env.cycle;
          send(write_line(lines[0], any_id()));
          env.wait_cycles(10);
          foreach (newer[k]) send(read_line(newer[k], any_id()));
          env.wait_cycles(10);
          for (int k = 0; k < 6; k++) set_write(node, cfg.pages() / 2 + 64'(4096), 6 * round + k);
        end
      join
      env.wait_idle();
      env.wait_engine_quiet(50);
      env.mem.line_read_extra.delete();
      env.mem.line_write_extra.delete();

      // P left after O was sent and before O's walk read block 0, and O read it after P's B
      fill = first_fill(block, sent);
      node_write = left >= 0 ? first_write(node, left) : null;
      foreach (holders[k]) begin
        bm_tb_mem_read r = first_fill(cfg.ctr_line(holders[k]), start);
        if (r != null && fill != null && r.accepted < fill.accepted) held++;
      end
      if (node_write != null)
        foreach (newer[k]) begin
          bm_tb_mem_read r = first_fill(cfg.ctr_line(newer[k]), sent);
          if (r != null && r.accepted < node_write.accepted) ahead++;
        end
      $display(
          "tree_age_inherit round %0d: holders sent at %0d, %0d of their 4 walks before O's, P dirty on chip %0d when O was sent at %0d, P in the eviction buffer from %0d, P written %0d to %0d after %0d newer fills, block 0 read at %0d",
          round, start, held, kept, sent, left, node_write == null ? -1 : node_write.accepted,
          node_write == null ? -1 : node_write.done, ahead, fill == null ? -1 : fill.accepted);
      if (kept && left > sent && fill != null && fill.accepted > left) begin
        seen++;
        if (node_write != null && node_write.done >= 0 && fill.accepted > node_write.done)
          in_order++;
      end
      read_all(lines);
      quiet_check($sformatf("round %0d", round));
    end

    $display(
        "tree_age_inherit: %0d rounds with P dirty on chip, P pushed out while O waited in %0d, O's walk after P's B in %0d",
        patched, seen, in_order);
    env.check(seen > 0, "sequence reached", $sformatf("%0d of %0d rounds", seen, patched));
    env.check(in_order == seen, "O after P's B", $sformatf("%0d of %0d rounds", in_order, seen));
    read_all(all);
    check_no_fault("tree_age_inherit");
  endtask
