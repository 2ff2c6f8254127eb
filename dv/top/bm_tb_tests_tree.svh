// Tree nodes kept on chip by the metadata cache

  // Tree helpers for nodes on chip

  // Entry of a page's path held by its node on this level, the child being one level down
  function bit [63:0] path_entry(int level, longint unsigned page);
    line_data_t node = env.mem.peek(cfg.path_line(level, page));
    int slot = int'((page >> (3 * (level - 1))) % 8);
    return node[64*slot+:64];
  endfunction

  // Levels of a page's path whose parent entry in memory is not zero, as a mask. The root entry
  // of the top node counts as written once that node has been written back. A walk that finds
  // nothing of the path on chip reads exactly these levels.
  function int unsigned live_levels(longint unsigned page);
    int unsigned mask = 0;
    bit live = env.mem.writebacks.exists(cfg.path_line(int'(cfg.depth()) - 1, page));
    for (int level = int'(cfg.depth()) - 1; level >= 0 && live; level--) begin
      mask |= 32'd1 << level;
      if (level > 0) live = path_entry(level, page) != 0;
    end
    return mask;
  endfunction

  // Levels of a page's path read from memory since cycle first, as a mask
  function int unsigned fetched_levels(longint unsigned page, longint first);
    int unsigned mask = 0;
    for (int level = 0; level < int'(cfg.depth()); level++)
    if (fills_since(cfg.path_line(level, page), first) > 0) mask |= 32'd1 << level;
    return mask;
  endfunction

  // Fill counts of the counter blocks of the settled pages, taken while they were dirty on chip
  int unsigned settled_fills[line_t];
  longint settled_cycle;
  longint unsigned thrash_base;

  // A counter block is off chip if it has been written back since it was settled and has not
  // been read since then
  function bit off_chip(longint unsigned page);
    line_t line = cfg.path_line(0, page);
    int unsigned fills = env.mem.fills.exists(line) ? env.mem.fills[line] : 0;
    bit written = 0;
    if (!settled_fills.exists(line)) return 0;
    if (env.mem.writeback_cycle.exists(line))
      written = env.mem.writeback_cycle[line] > settled_cycle;
    return written && fills == settled_fills[line];
  endfunction

  // One line of each page, written once, then their metadata pushed out by full writes to 700
  // pages of the last root subtree and the cache refilled with clean lines by reading 500 of
  // them. The specification leaves the replacement policy open. We take it that a set which has
  // received that many fills since a line was last used no longer holds it, and that every set
  // then has a clean way.
  task settle_pages(longint unsigned pages[$]);
    thrash_base = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    foreach (pages[i]) send(write_line(cfg.page_line(pages[i], 0), any_id()));
    env.wait_idle();
    settled_cycle = env.cycle;
    settled_fills.delete();
    foreach (pages[i]) begin
      line_t line = cfg.path_line(0, pages[i]);
      settled_fills[line] = env.mem.fills.exists(line) ? env.mem.fills[line] : 0;
    end
    flush_metadata(int'(thrash_base), 700);
    thrash_reads(0, 500);
  endtask

  // Reads of lines that flush_metadata wrote from thrash_base on
  task thrash_reads(int first, int count);
    for (int i = first; i < first + count; i++)
      send(read_line(cfg.region_line(64 * (int'(thrash_base) + i) + (i * 9) % 64), any_id()));
    env.wait_idle();
    env.wait_engine_quiet();
  endtask

  // One read of line 0 of a page, on its own, until the engine is quiet again
  task read_alone(longint unsigned page, output longint start);
    env.wait_engine_quiet();
    start = env.cycle;
    send(read_line(cfg.page_line(page, 0), any_id()));
    env.wait_idle();
    env.wait_engine_quiet();
  endtask

  function string level_mask(int unsigned mask);
    string text = "";
    for (int level = 0; level < int'(cfg.depth()); level++)
    if (mask[level]) text = {text, $sformatf(" %0d", level)};
    return text == "" ? " none" : text;
  endfunction

  // Every entry of every tree node in memory matches the memory copy of its child, or is zero
  // for a child that was never written back
  task check_tree_memory(string name);
    int unsigned compared = 0;
    int unsigned wrong = 0;
    int unsigned nodes = 0;
    foreach (env.mem.writebacks[line]) begin
      longint unsigned node;
      int level = cfg.level_of(line, node);
      line_data_t data;
      if (level < 1) continue;
      data = env.mem.peek(line);
      nodes++;
      for (int c = 0; c < 8; c++) begin
        line_t child = cfg.child_line(level, node, c);
        bit [63:0] expected = '0;
        if (env.mem.writebacks.exists(child))
          expected = bm_crypto_pkg::node_tag_of(
              env.sb.key_mac, child, 4'(level - 1), env.mem.peek(child)
          ) | 64'h8000_0000_0000_0000;
        compared++;
        if (data[64*c+:64] != expected) begin
          wrong++;
          if (wrong <= 10)
            $display(
                "%s: level %0d node %h entry %0d is %h, child %h gives %h",
                name,
                level,
                line,
                c,
                data[64*c+:64],
                child,
                expected
            );
        end
      end
    end
    env.check(wrong == 0 && nodes > 0, {name, ", nodes in memory current"}, $sformatf(
              "%0d of %0d entries of %0d nodes differ from their child", wrong, compared, nodes));
  endtask

  // Response of the last logged read of a line
  function bit [1:0] read_response(line_t line, output bit found);
    found = 0;
    read_response = RESP_OKAY;
    foreach (env.sb.accepted_log[i])
    if (!env.sb.accepted_log[i].write && env.sb.accepted_log[i].line == line) begin
      found = 1;
      read_response = env.sb.accepted_log[i].resp;
    end
  endfunction

  // Tests

  // Node reads of three fills in a session whose cache has room
  task tree_cached_walk();
    longint unsigned first_page = 296;
    longint unsigned sibling_page = first_page + 1;
    longint unsigned cousin_page = first_page + 8;
    longint start;
    int unsigned expected;
    int unsigned seen;
    env.protect();
    settle_pages({first_page, sibling_page, cousin_page});
    for (int level = 0; level < int'(cfg.depth()); level++)
      env.check(env.mem.writebacks.exists(cfg.path_line(level, first_page)), "path in memory",
                $sformatf("level %0d node %h written back", level, cfg.path_line(level, first_page)
                ));
    env.check(off_chip(first_page) && off_chip(sibling_page) && off_chip(cousin_page),
              "counter blocks off chip",
              "the three counter blocks written back and not read since");

    // First fill reads every level with a written parent entry
    expected = live_levels(first_page);
    read_alone(first_page, start);
    seen = fetched_levels(first_page, start);
    env.check(seen == expected && expected[1], "first fill", $sformatf(
              "levels read%s, expected%s", level_mask(seen), level_mask(expected)));

    // Under the same level-1 node only the counter block is read
    read_alone(sibling_page, start);
    seen = fetched_levels(sibling_page, start);
    env.check(seen == 1, "fill under the same level-1 node", $sformatf(
              "levels read%s, expected 0", level_mask(seen)));

    // Under the same level-2 node the other level-1 node is read too
    read_alone(cousin_page, start);
    seen = fetched_levels(cousin_page, start);
    env.check(seen == 3, "fill under the same level-2 node", $sformatf(
              "levels read%s, expected 0 1", level_mask(seen)));
    check_no_fault("tree_cached_walk");
  endtask

  // A node on chip hides a change to its memory copy until it has left the cache. Bits are
  // flipped in the entry of a child that was never written, so that only the flipped node fails
  // its own check and the fault names its level.
  task tree_cached_tamper();
    longint unsigned first_page = 296;
    longint unsigned sibling_page = first_page + 1;
    longint unsigned cousin_page = first_page + 8;
    longint unsigned late_page = first_page + 2;
    longint unsigned late_cousin_page = cousin_page + 1;
    line_t level1 = cfg.path_line(1, first_page);
    line_t level2 = cfg.path_line(2, first_page);
    line_data_t saved1;
    line_data_t saved2;
    longint start;
    longint unsigned pages[$] = {
      first_page, sibling_page, cousin_page, late_page, late_cousin_page
    };
    bit settled = 1;
    env.protect();
    settle_pages(pages);
    foreach (pages[i]) settled &= off_chip(pages[i]);
    env.check(settled, "counter blocks off chip",
              "the five counter blocks written back and not read since");

    // Path on chip after one fill, then both nodes changed in memory
    read_alone(first_page, start);
    env.check(fetched_levels(first_page, start) == live_levels(first_page), "first fill", $sformatf(
              "levels read%s", level_mask(fetched_levels(first_page, start))));
    saved1 = env.mem.peek(level1);
    saved2 = env.mem.peek(level2);
    env.mem.flip(level1, 9'(448 + $urandom_range(63)));
    env.mem.flip(level2, 9'($urandom_range(63)));

    // Reads that depend on them still succeed
    read_alone(sibling_page, start);
    env.check(fills_since(level1, start) == 0, "level 1 trusted on chip", $sformatf(
              "%0d reads of %h", fills_since(level1, start), level1));
    read_alone(cousin_page, start);
    env.check(fills_since(level2, start) == 0, "level 2 trusted on chip", $sformatf(
              "%0d reads of %h", fills_since(level2, start), level2));
    check_no_fault("changed nodes on chip");

    // Once pushed out, a fill that needs them fails
    thrash_reads(0, 500);
    thrash_reads(200, 500);
    refetch_changed(late_cousin_page, level2, 2);
    env.mem.poke(level2, saved2);
    refetch_changed(late_page, level1, 1);
    env.mem.poke(level1, saved1);

    // Repaired in memory, the lines read again
    read_alone(late_page, start);
    read_alone(late_cousin_page, start);
    check_no_fault("tree_cached_tamper repaired");
  endtask

  // Read of a page whose path holds a changed node. If the node was read from memory, the read
  // must fail with a fault on its level, and so must a second read, because a node that failed
  // its check is not kept. If it stayed on chip, the read must succeed, and the test has missed
  // its aim.
  task refetch_changed(longint unsigned page, line_t node, int level);
    longint start;
    bit fetched;
    read_changed(page, node, level, start, fetched);
    env.check(fetched, $sformatf("level %0d node left the cache", level), $sformatf(
              "%0d reads of %h after the thrash", fills_since(node, start), node));
    if (!fetched) return;

    // Not kept after failing, so read again
    read_changed(page, node, level, start, fetched);
    env.check(fetched, $sformatf("level %0d node not kept", level), $sformatf(
              "%0d reads of %h by a second read", fills_since(node, start), node));
  endtask

  task read_changed(longint unsigned page, line_t node, int level, output longint start,
                    output bit fetched);
    line_t line = cfg.page_line(page, 0);
    bit found;
    bit [1:0] resp;
    env.sb.fail_possible = 1;
    env.sb.keep_log = 1;
    env.sb.accepted_log.delete();
    read_alone(page, start);
    env.sb.fail_possible = 0;
    env.sb.keep_log = 0;
    resp = read_response(line, found);
    fetched = fills_since(node, start) > 0;
    env.check(found, "read logged", $sformatf("line %h", line));
    if (fetched) begin
      env.check(resp == RESP_SLVERR, $sformatf("level %0d change found", level), $sformatf(
                "resp %0d", resp));
      check_changed_fault(node, level);
    end else begin
      env.check(resp == RESP_OKAY, $sformatf("level %0d on chip", level), $sformatf(
                "resp %0d, expected OKAY", resp));
      check_no_fault($sformatf("level %0d on chip", level));
    end
  endtask

  task check_changed_fault(line_t node, int level);
    bit [31:0] info;
    bit [39:0] addr;
    bit [39:0] node_addr = {node, 6'b0};
    take_fault(info, addr);
    env.check(info[0] && info[4:1] == 4'd5 && info[15:12] == 4'(level) && addr == node_addr,
              $sformatf("level %0d fault", level), $sformatf(
              "FAULT_INFO %h address %h, expected type 5 level %0d address %h",
              info,
              addr,
              level,
              node_addr
              ));
  endtask

  // Every counter-block write-back comes with one update walk, which writes each level once
  task check_level_writes(string name);
    bit even = env.mem.level_writes.exists(0);
    for (int level = 1; level < int'(cfg.depth()) && even; level++)
      even = env.mem.level_writes.exists(level) &&
          env.mem.level_writes[level] == env.mem.level_writes[0];
    env.check(even, {name, ", writes on every level"}, $sformatf(
              "engine writes per level%s", level_counts(env.mem.level_writes)));
  endtask

  // Update walks keep memory current: after every quiet spell each node entry in memory matches
  // the memory copy of its child
  task tree_write_through();
    line_t lines[$];
    env.protect();
    for (int family = 0; family < 16; family++)
      for (int p = 0; p < 8; p++)
        for (int j = 0; j < 2; j++)
          lines.push_back(cfg.page_line(
                          64'(family) * (cfg.pages() / 16) + 64'(p), (8 * p + 17 * j) % 64));
    write_all(lines, 32);
    for (int round = 0; round < 3; round++) begin
      random_traffic(800, lines, 70, 32, 0);
      env.wait_idle();
      env.wait_engine_quiet();
      check_tree_memory($sformatf("round %0d", round));
      check_level_writes($sformatf("round %0d", round));
    end
    lines.shuffle();
    read_all(lines);
    env.wait_engine_quiet();
    check_tree_memory("after the reads");
    check_no_fault("tree_write_through");
  endtask

  // Random mix over pages spread across the region, with backpressure on every channel
  task tree_random();
    line_t prot_lines[$];
    line_t plain_lines[$];
    line_t all[$];
    env.protect();
    for (int family = 0; family < 24; family++)
      for (int p = 0; p < 4; p++)
        for (int j = 0; j < 2; j++)
          prot_lines.push_back(cfg.page_line(
                               64'(family) * (cfg.pages() / 24) + 64'(3 * p), 4 * p + 33 * j));
    for (int i = 0; i < 16; i++) plain_lines.push_back(pass_line(i * 5));
    all = {prot_lines, plain_lines};
    env.mem.ready_percent = 70;
    env.mem.valid_percent = 70;
    env.master.ready_percent = 70;
    env.master.valid_percent = 80;
    env.master.w_early = 1;
    shape.weight_illegal = 3;
    random_traffic(3000, all, 50, 24, 4);
    shape.weight_illegal = 0;
    read_all(all);
    env.wait_engine_quiet();
    check_tree_memory("tree_random");
    check_level_writes("tree_random");
    check_no_fault("tree_random");
  endtask
