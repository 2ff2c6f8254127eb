// Tree nodes kept on chip by the metadata cache

  // Tree helpers for nodes on chip

  bm_tb_tree_check tree_check;

  function bm_tb_tree_check consistency();
    if (tree_check == null) tree_check = new(env);
    return tree_check;
  endfunction

  task quiet_check(string name);
    consistency().quiet_check(name);
  endtask

  // Levels of a page's path that a fill reads, as a mask: those below the lowest ancestor on chip
  // whose parent entry is not zero, the entries taken from the newest version of each parent
  function int unsigned live_levels(longint unsigned page);
    int unsigned mask = 0;
    line_t parent;
    bit parent_evict;
    bit dirty;
    line_data_t data;
    if (tree_view == null) return 0;
    for (int level = 0; level < int'(cfg.depth()); level++) begin
      if (tree_view.get_line(cfg.path_line(level, page), dirty, data)) break;
      if (consistency().parent_entry(cfg.path_line(level, page), parent, parent_evict) != 0)
        mask |= 32'd1 << level;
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
    quiet_check("settled");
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
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("tree_cached_walk");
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
    int unsigned expected;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("tree_cached_tamper");
    env.protect();
    settle_pages(pages);
    foreach (pages[i]) settled &= off_chip(pages[i]);
    env.check(settled, "counter blocks off chip",
              "the five counter blocks written back and not read since");

    // Path on chip after one fill, then both nodes changed in memory
    expected = live_levels(first_page);
    read_alone(first_page, start);
    env.check(fetched_levels(first_page, start) == expected, "first fill", $sformatf(
              "levels read%s, expected%s",
              level_mask(
                  fetched_levels(first_page, start)
              ),
              level_mask(
                  expected
              )
              ));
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


  // Consistency after every quiet spell of a write-heavy mix over sixteen families of pages
  task tree_consistency();
    line_t lines[$];
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("tree_consistency");
    env.protect();
    for (int family = 0; family < 16; family++)
      for (int p = 0; p < 8; p++)
        for (int j = 0; j < 2; j++)
          lines.push_back(cfg.page_line(
                          64'(family) * (cfg.pages() / 16) + 64'(p), (8 * p + 17 * j) % 64));
    write_all(lines, 32);
    quiet_check("after the first writes");
    for (int round = 0; round < 3; round++) begin
      random_traffic(800, lines, 70, 32, 0);
      quiet_check($sformatf("round %0d", round));
    end
    flush_metadata(int'(cfg.pages() / 32));
    quiet_check("after the flush");
    lines.shuffle();
    read_all(lines);
    quiet_check("after the reads");
    check_no_fault("tree_consistency");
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
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency and its 70% backpressure
    set_tree_limit("tree_random");
    shape.weight_illegal = 3;
    for (int part = 0; part < 3; part++) begin
      random_traffic(1000, all, 50, 24, 4);
      quiet_check($sformatf("tree_random part %0d", part));
    end
    shape.weight_illegal = 0;
    read_all(all);
    quiet_check("tree_random");
    check_no_fault("tree_random");
  endtask

  // Consistency at the end of the tests that use the tree, unless the test left protected mode
  task end_check(string name);
    bit tree_test = name.substr(0, 4) == "tree_";
    if (!tree_test && name != "random" && name != "random_region" && name != "reenc_random") return;
    if (env.sb.mode != MODE_PROTECTED) begin
      $display("%s: ends outside protected mode, no final consistency check", name);
      return;
    end
    quiet_check({name, " end"});
  endtask

  // Write-back trees

  // Full writes to one line of each of count pages from first on, which push dirty counter
  // blocks, MAC lines and level-1 nodes out of the cache. With stride 0 the pages are spread
  // over the region, otherwise stride apart.
  task pressure(longint unsigned first, int count, int unsigned depth = 32,
                longint unsigned stride = 0);
    if (stride == 0) stride = cfg.pages() / 4096;
    for (int i = 0; i < count; i++)
      send(write_line(
           cfg.page_line(
               (first + 64'(i) * stride + 64'(i / 4096)) % cfg.pages(), (i * 13) % 64
           ),
           any_id()
           ), depth);
  endtask

  // Full writes of data lines whose MAC lines are count lines 64 apart from first on, all on the
  // same low six address bits as a node. The cache views place a line by the low bits of its
  // address, so up to 16 KiB every one of these MAC lines lands in the node's set.
  task set_pressure(line_t node, longint unsigned first, int count);
    longint unsigned mac_first = 64'(cfg.mac_line(cfg.region_line(0)));
    longint unsigned offset = (64'(node) - mac_first) % 64;
    for (int k = 0; k < count; k++) begin
      longint unsigned mac = (first + 64'(k)) * 64 + offset;
      if (mac * 8 >= cfg.region_bytes() / 64) break;
      send(write_line(cfg.region_line(int'(mac * 8 + 64'(k % 8))), any_id()), 16);
    end
  endtask

  // Full write to a page whose counter block shares the low six address bits of a metadata line,
  // the k-th such page from page floor on
  task set_write(line_t target, longint unsigned floor, int k);
    longint unsigned ctr_first = 64'(cfg.path_line(0, 0));
    longint unsigned offset = (64'(target) - ctr_first + 64'd1024 * 64 - floor % 64) % 64;
    longint unsigned page = floor + offset + 64 * 64'(k);
    send(write_line(cfg.page_line(page % cfg.pages(), (k * 13) % 64), any_id()), 32);
  endtask

  // Pages of one family: eight siblings under level-1 node n of the root subtree's spread
  function void family_lines(ref line_t lines[$], input longint unsigned first_page,
                             input int pages, input int per_page);
    for (int p = 0; p < pages; p++)
    for (int j = 0; j < per_page; j++)
    lines.push_back(cfg.page_line(first_page + 64'(p), (8 * p + 23 * j) % 64));
  endfunction

  // Smallest distance in cycles between engine writes of the counter blocks of two pages from
  // cycle first on, or -1 if one of them was not written
  function longint pair_gap(longint unsigned page_a, longint unsigned page_b, longint first);
    line_t  a = cfg.path_line(0, page_a);
    line_t  b = cfg.path_line(0, page_b);
    longint best = -1;
    foreach (env.mem.engine_writes[i]) begin
      if (env.mem.engine_writes[i].accepted < first || line_of(env.mem.engine_writes[i].addr) != a)
        continue;
      foreach (env.mem.engine_writes[k]) begin
        longint gap = env.mem.engine_writes[k].accepted - env.mem.engine_writes[i].accepted;
        if (gap < 0) gap = -gap;
        if (line_of(env.mem.engine_writes[k].addr) == b && (best < 0 || gap < best)) best = gap;
      end
    end
    return best;
  endfunction

  // Sibling counter blocks both in the eviction buffer, sampled every four cycles until stop, and
  // the samples in which the root entry above them was still zero
  int unsigned pair_meetings;
  int unsigned zero_root_meetings;

  task sample_pairs(longint unsigned pages[$], ref bit stop);
    int top = int'(cfg.depth()) - 1;
    while (!stop) begin
      env.wait_cycles(4);
      if (tree_view == null) continue;
      foreach (pages[i]) begin
        if (!tree_view.in_evict(cfg.path_line(0, pages[i])) ||
            !tree_view.in_evict(cfg.path_line(0, pages[i] + 1)))
          continue;
        pair_meetings++;
        if (tree_view.root_entry(int'(pages[i] >> (3 * top))) == 0) zero_root_meetings++;
      end
    end
  endtask

  // Sibling counter blocks of a fresh region leave the cache together, so that both update walks
  // start from a zero root entry. Each round is a new session, one pair in every root subtree
  // but the last, which takes the pressure traffic. Dirty counter blocks stay while their set has
  // a clean or MAC way to give, so we fill each sibling's set with dirty counter blocks of the
  // last subtree, one write a pass, until both have left. The write of the pair's level-1 node is
  // held, so the first walk keeps its claims and the root entry stays zero while the second
  // sibling leaves.
  localparam int unsigned SIBLING_NODE_HOLD = 2000;
  localparam int unsigned SIBLING_PASSES = 20;

  task tree_wb_siblings_fresh();
    int unsigned close = 0;
    int unsigned pairs = 0;
    int subtrees = int'(cfg.level_nodes(int'(cfg.depth()) - 1));
    longint unsigned subtree = cfg.pages() / 64'(subtrees);
    longint unsigned floor = 64'(subtrees - 1) * subtree;
    line_t all[$];
    string gaps = "";
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency and the node-write hold
    set_tree_limit("tree_wb_siblings_fresh", 0, SIBLING_NODE_HOLD);
    pair_meetings = 0;
    zero_root_meetings = 0;
    for (int round = 0; round < 3; round++) begin
      line_t lines[$];
      longint unsigned pages[$];
      longint first;
      bit stop = 0;
      int unsigned on_chip_left;
      int unsigned passes = 0;
      if (round == 0) env.protect();
      else begin
        env.disable_protection();
        env.load_keys();
        env.enable_protection();
      end
      first = env.cycle;
      for (int t = 0; t < subtrees - 1; t++) begin
        pages.push_back(64'(t) * subtree + 64'(8 * (5 * round + t)));
      end
      foreach (pages[i]) begin
        lines.push_back(cfg.page_line(pages[i], 3));
        lines.push_back(cfg.page_line(pages[i] + 1, 3));
      end
      write_all(lines, 32);
      foreach (pages[i]) env.mem.line_write_extra[cfg.path_line(1, pages[i])] = SIBLING_NODE_HOLD;

      fork
        sample_pairs(pages, stop);
        begin
          do begin
            on_chip_left = 0;
            foreach (pages[i]) begin
              for (int sibling = 0; sibling < 2; sibling++) begin
                line_t block = cfg.path_line(0, pages[i] + 64'(sibling));
                bit dirty;
                if (!on_chip(block, dirty)) continue;
                on_chip_left++;
                set_write(block, floor, 20 * round + passes);
              end
            end
            env.wait_cycles(100);
          end while (on_chip_left > 0 && ++passes < SIBLING_PASSES);
          env.wait_idle();
          stop = 1;
        end
      join
      env.mem.line_write_extra.delete();
      on_chip_left = 0;
      foreach (pages[i]) begin
        for (int sibling = 0; sibling < 2; sibling++) begin
          bit dirty;
          on_chip_left += on_chip(cfg.path_line(0, pages[i] + 64'(sibling)), dirty);
        end
      end
      $display("tree_wb_siblings_fresh round %0d: %0d pressure passes, %0d siblings still on chip",
               round, passes, on_chip_left);

      foreach (pages[i]) begin
        longint gap = pair_gap(pages[i], pages[i] + 1, first);
        pairs++;
        close += gap >= 0 && gap <= 1000;
        gaps = {gaps, $sformatf(" %0d", gap)};
      end
      read_all(lines);
      quiet_check($sformatf("round %0d", round));
      all = lines;
    end
    $display(
        "tree_wb_siblings_fresh: cycles between the write-backs of each pair%s, both in the eviction buffer in %0d samples, %0d of them under a zero root entry",
        gaps, pair_meetings, zero_root_meetings);
    env.check(pair_meetings > 0 || close > 0, "siblings leave together", $sformatf(
              "%0d samples with both in the eviction buffer, %0d of %0d pairs written within 1000 cycles",
              pair_meetings,
              close,
              pairs
              ));
    env.check(zero_root_meetings > 0, "both walks from a zero root entry", $sformatf(
              "%0d samples with both siblings in the eviction buffer under a zero root entry",
              zero_root_meetings));
    read_all(all);
    check_no_fault("tree_wb_siblings_fresh");
  endtask

  // Level-1 nodes of the families seen in the eviction buffer while a child counter block is
  // there too, sampled every four cycles until stop is set
  int unsigned evict_meetings;
  int unsigned node_evict_samples;

  task sample_evictions(longint unsigned family_pages[$], ref bit stop);
    while (!stop) begin
      env.wait_cycles(4);
      if (tree_view == null) continue;
      foreach (family_pages[f]) begin
        line_t node = cfg.path_line(1, family_pages[f]);
        if (!tree_view.in_evict(node)) continue;
        node_evict_samples++;
        for (int c = 0; c < 8; c++)
        if (tree_view.in_evict(cfg.child_line(1, family_pages[f] >> 3, c))) begin
          evict_meetings++;
          break;
        end
      end
    end
  endtask

  int unsigned evict_push_count;

  // Full writes to pages in the upper half of the region whose counter blocks fall in the set of a
  // line, one at a time, until the line has left the chip
  task push_from_set(line_t target, int unsigned tries, output bit left);
    int unsigned span = int'(cfg.pages() / 128) - 1;
    bit dirty;
    left = !on_chip(target, dirty);
    for (int k = 0; k < int'(tries) && !left; k++) begin
      int unsigned waited = 0;
      set_write(target, cfg.pages() / 2, int'(evict_push_count++ % span));
      while (waited++ < 600 && on_chip(target, dirty)) env.wait_cycles(1);
      left = !on_chip(target, dirty);
    end
  endtask

  // Children of a level-1 node whose counter blocks take sets of the 4 KiB build apart from the
  // node's, so that pushing one of them out leaves the node and its siblings in place. Eight
  // neighbouring counter blocks already take eight different sets.
  function void apart_children(ref int children[$], input longint unsigned family);
    line_t node = cfg.path_line(1, family);
    children.delete();
    for (int c = 0; c < 8; c++)
    if (cfg.path_line(0, family + 64'(c)) % 16 != node % 16) children.push_back(c);
  endfunction

  int unsigned parents_dirtied;
  int unsigned parents_left;
  int unsigned children_after;

  // One family. A first dirty child leaves, and its walk patches the level-1 node on chip, which
  // makes the node dirty. The node is then pushed out while that child's write-back is held, and a
  // second dirty child after it, whose walk needs the node while the node's own write-back is
  // held. A child whose walk finds the node off chip rebuilds it clean, so we try the next one.
  task parent_and_children(longint unsigned family, int first);
    line_t node = cfg.path_line(1, family);
    int children[$];
    int second = -1;
    bit dirty = 0;
    bit left;
    apart_children(children, family);
    for (int i = 0; i < 3 && second < 0; i++) begin
      longint unsigned page = family + 64'(children[(first + i) % children.size()]);
      int unsigned waited = 0;
      send(write_line(cfg.page_line(page, 5), any_id()), 32);
      env.wait_idle();
      push_from_set(cfg.path_line(0, page), 16, left);
      if (!left) continue;
      while (waited++ < 4000 && on_chip(node, dirty) && !dirty) env.wait_cycles(1);
      if (on_chip(node, dirty) && dirty) second = children[(first + i + 1) % children.size()];
    end
    if (second < 0) return;
    parents_dirtied++;

    // Second child dirty on chip, written while the node is still there
    send(write_line(cfg.page_line(family + 64'(second), 9), any_id()), 32);
    env.wait_idle();
    push_from_set(node, 16, left);
    if (!left) return;
    parents_left++;
    push_from_set(cfg.path_line(0, family + 64'(second)), 16, left);
    if (left) children_after++;
  endtask

  // A dirty level-1 node waits in the eviction buffer while the walk of its dirty child needs it.
  // Every engine write is held, and the write-backs of the families' nodes and counter blocks far
  // longer, so that the buffer fills with both.
  task tree_wb_dirty_parent_in_evict();
    int unsigned hold = 3000;
    longint unsigned spread = cfg.pages() / 24 - cfg.pages() / 24 % 8;
    line_t lines[$];
    longint unsigned families[$];
    bit stop = 0;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency plus the 500-cycle engine write hold and the longer
    // hold of the families' lines
    set_tree_limit("tree_wb_dirty_parent_in_evict", 0, 500 + hold);
    env.protect();
    for (int family = 0; family < 24; family++) begin
      families.push_back(64'(family) * spread + 64'(8 * family));
      family_lines(lines, families[family], 8, 1);
    end
    write_all(lines, 32);
    env.mem.engine_write_extra = 500;
    foreach (families[f]) begin
      env.mem.line_write_extra[cfg.path_line(1, families[f])] = hold;
      for (int c = 0; c < 8; c++)
        env.mem.line_write_extra[cfg.path_line(0, families[f] + 64'(c))] = hold;
    end
    parents_dirtied = 0;
    parents_left = 0;
    children_after = 0;
    fork
      sample_evictions(families, stop);
      begin
        for (int round = 0; round < 2; round++) begin
          random_traffic(400, lines, 80, 32, 0);
          pressure(cfg.pages() / 48 + 64'(round * 700), 300);
          env.wait_idle();

          // Node and children of each family pushed out through their own sets
          foreach (families[f]) parent_and_children(families[f], 2 * round);
        end
        env.wait_idle();
        stop = 1;
      end
    join
    env.mem.engine_write_extra = 0;
    env.mem.line_write_extra.delete();
    $display(
        "tree_wb_dirty_parent_in_evict: %0d level-1 nodes made dirty by a child's walk, %0d of them pushed out, %0d with a second child after them",
        parents_dirtied, parents_left, children_after);
    $display(
        "tree_wb_dirty_parent_in_evict: level-1 node in the eviction buffer in %0d samples, with a child there too in %0d, %0d node and child writes outstanding together",
        node_evict_samples, evict_meetings, env.mem.family_overlaps);
    env.check(evict_meetings > 0, "dirty parent waits under its child", $sformatf(
              "%0d samples", evict_meetings));
    quiet_check("after the held write-backs");
    lines.shuffle();
    read_all(lines);
    quiet_check("after the reads");
    check_no_fault("tree_wb_dirty_parent_in_evict");
  endtask

  // Level-1 nodes patched by the walks of their children while heavy pressure pushes them out.
  // A node must never be valid on chip and in the eviction buffer at once, and the memory model
  // checks that no walk reads a node whose newer copy is still on chip.
  task tree_wb_no_fallback();
    line_t lines[$];
    longint unsigned families[$];
    int unsigned two_versions = 0;
    int unsigned dirty_samples = 0;
    int unsigned node_writes = 0;
    bit stop = 0;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("tree_wb_no_fallback");
    env.protect();
    for (int family = 0; family < 4; family++) begin
      families.push_back(64'(family) * (cfg.pages() / 4) + 64'(8 * (family + 3)));
      family_lines(lines, families[family], 8, 2);
    end
    write_all(lines, 32);
    fork
      while (!stop) begin
        env.wait_cycles(1);
        if (tree_view == null) continue;
        foreach (families[f]) begin
          line_t node = cfg.path_line(1, families[f]);
          bit dirty;
          line_data_t data;
          bit on_chip = tree_view.get_line(node, dirty, data);
          if (on_chip && tree_view.in_evict(node)) two_versions++;
          if (on_chip && dirty) dirty_samples++;
        end
      end
      begin
        for (int round = 0; round < 6; round++) begin
          fork
            random_traffic(300, lines, 90, 16, 0);
            set_pressure(cfg.path_line(1, families[round%4]), 64'(round * 80), 80);
            pressure(64'(round * 500) + 17, 300, 16);
          join
        end
        env.wait_idle();
        stop = 1;
      end
    join
    foreach (families[f])
      if (env.mem.writebacks.exists(cfg.path_line(1, families[f])))
        node_writes += env.mem.writebacks[cfg.path_line(1, families[f])];
    $display(
        "tree_wb_no_fallback: target nodes dirty on chip in %0d samples, written back %0d times, on chip and in the eviction buffer at once in %0d samples, %0d stale node reads",
        dirty_samples, node_writes, two_versions, env.mem.stale_reads);
    env.check(dirty_samples > 0 && node_writes >= 2, "patched nodes pushed out", $sformatf(
              "%0d dirty samples, %0d write-backs", dirty_samples, node_writes));
    env.check(two_versions == 0, "one version of each node", $sformatf(
              "%0d samples with two", two_versions));
    quiet_check("after the pressure");
    lines.shuffle();
    read_all(lines);
    quiet_check("after the reads");
    check_no_fault("tree_wb_no_fallback");
  endtask

  // Walks write nodes side by side, and the memory returns the Bs of engine writes in reverse
  // order, four at a time
  task tree_wb_write_ids();
    line_t lines[$];
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency plus the Bs held up to 150 cycles for reversal
    set_tree_limit("tree_wb_write_ids", 0, 150);
    env.protect();
    for (int family = 0; family < 32; family++)
      family_lines(lines, 64'(family) * (cfg.pages() / 32) + 64'(8 * family), 2, 1);
    write_all(lines, 32);
    env.mem.reverse_b_group = 4;
    for (int round = 0; round < 4; round++) begin
      random_traffic(300, lines, 80, 32, 0);
      pressure(64'(round * 800) + 5, 500);
      quiet_check($sformatf("round %0d", round));
    end
    env.mem.reverse_b_group = 0;
    $display(
        "tree_wb_write_ids: up to %0d tree-engine writes outstanding, %0d groups of engine Bs reversed, %0d Bs moved",
        env.mem.tree_writes_out_max, env.mem.b_groups_reversed, env.mem.b_reordered);
    env.check(env.mem.tree_writes_out_max >= 4, "four node writes at once", $sformatf(
              "at most %0d outstanding", env.mem.tree_writes_out_max));
    env.check(env.mem.b_groups_reversed > 0, "Bs reversed", $sformatf(
              "%0d groups", env.mem.b_groups_reversed));
    lines.shuffle();
    read_all(lines);
    quiet_check("after the reads");
    check_no_fault("tree_wb_write_ids");
  endtask

  // Replay

  // Push everything but the target path out: writes over far pages, then clean reads of them
  task push_out(longint unsigned first_page);
    flush_metadata(int'(first_page), 700);
    for (int i = 0; i < 500; i++)
      send(read_line(cfg.region_line(64 * (int'(first_page) + i) + (i * 9) % 64), any_id()));
    env.wait_idle();
    env.wait_engine_quiet();
  endtask

  // An old version of a level-1 node that a walk wrote, replayed after the node has left the
  // cache. A verify walk that reads it reports type 5 and answers its reads SLVERR. Then an update
  // walk that reads it reports type 6 and enters the fail state.
  task tree_wb_replay_written_node();
    longint unsigned target = cfg.pages() / 2 + 64'(8 * 37);
    line_t node = cfg.path_line(1, target);
    longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    line_data_t saved;
    bit [31:0] status;
    bit [31:0] info;
    bit [39:0] addr;
    bit found;
    bit fetched = 0;
    longint start;
    int attempt;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("tree_wb_replay_written_node");
    env.protect();

    // Two versions of the node in memory
    send(write_line(cfg.page_line(target, 0), any_id()));
    env.wait_idle();
    push_out(thrash);
    send(write_line(cfg.page_line(target + 1, 0), any_id()));
    env.wait_idle();
    push_out(thrash + 1000);
    env.check(env.mem.writebacks.exists(node) && env.mem.writebacks[node] >= 2,
              "node written twice", $sformatf(
              "%0d write-backs of %h",
              env.mem.writebacks.exists(
                  node
              ) ? env.mem.writebacks[node] : 0,
              node
              ));
    quiet_check("before the replay");

    // Verify walk meets the old version
    saved = env.mem.peek(node);
    env.check(env.mem.replay_node(1, target), "replay", $sformatf("older version of %h", node));
    env.sb.fail_possible = 1;
    env.sb.keep_log = 1;
    env.sb.accepted_log.delete();
    env.sb.must_fail[cfg.page_line(target+2, 5)] = 1;
    start = env.cycle;
    send(read_line(cfg.page_line(target, 0), any_id()));
    send(read_line(cfg.page_line(target + 1, 0), any_id()));
    send(read_line(cfg.page_line(target + 2, 5), any_id()));
    env.wait_idle();
    env.sb.must_fail.delete();
    env.sb.keep_log = 0;
    fetched = fills_since(node, start) > 0;
    env.check(fetched, "verify walk read the node", $sformatf(
              "%0d reads of %h", fills_since(node, start), node));
    if (fetched) begin
      bit [1:0] resp = read_response(cfg.page_line(target, 0), found);
      env.check(found && resp == RESP_SLVERR, "waiting read", $sformatf("resp %0d", resp));
      resp = read_response(cfg.page_line(target + 1, 0), found);
      env.check(found && resp == RESP_SLVERR, "second waiting read", $sformatf("resp %0d", resp));
      check_changed_fault(node, 1);
    end
    env.mem.poke(node, saved);
    env.sb.fail_possible = 0;
    send(read_line(cfg.page_line(target, 0), any_id()));
    env.wait_idle();
    check_no_fault("repaired node");

    // Update walk meets the old version. A node still on chip when the counter block leaves is
    // patched and written back later, so we replay again and retry until the walk reads it.
    env.sb.fail_possible = 1;
    fetched = 0;
    for (attempt = 0; attempt < 6; attempt++) begin
      send(write_line(cfg.page_line(target, 1 + attempt), any_id()));
      env.wait_idle();
      env.wait_engine_quiet();
      if (!env.mem.replay_node(1, target)) env.mem.flip(node, 9'($urandom_range(511)));
      start = env.cycle;
      flush_metadata(int'(thrash) + 2000 + 700 * attempt);
      fetched = fills_since(node, start) > 0;
      env.read_status(status);
      if (fetched || status[1:0] == 2'd2) break;
    end
    env.check(fetched && status[1:0] == 2'd2 && !status[2], "update walk fail state", $sformatf(
              "node read %0d, STATUS %h after %0d attempts", fetched, status, attempt + 1));
    env.sb.enter_fail();
    take_fault(info, addr);
    env.check(
        info[0] && info[4:1] == 4'd6 && info[15:12] == 4'd1 && addr == {node, 6'b0},
        "update walk fault", $sformatf(
        "FAULT_INFO %h address %h, expected type 6 level 1 address %h", info, addr, {node, 6'b0}));
    env.take_event(2, "FAIL");
    send(read_line(cfg.page_line(target, 0), any_id()));
    env.wait_idle();
  endtask

  // An old memory version of a level-1 node whose newer copy is dirty on chip is never used
  task tree_wb_replay_dirty_on_chip();
    longint unsigned target = cfg.pages() / 4 + 64'(8 * 21);
    line_t node = cfg.path_line(1, target);
    longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    line_t lines[$];
    bit dirty = 0;
    bit replayed = 0;
    line_data_t data;
    line_data_t current;
    line_data_t old_copy;
    int attempt;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("tree_wb_replay_dirty_on_chip");
    env.protect();
    family_lines(lines, target, 8, 1);

    // Node written back twice, so that memory holds an older version
    for (int round = 0; round < 2; round++) begin
      write_all(lines);
      push_out(thrash + 64'(1000 * round));
    end

    // Children written and pushed out until the node is dirty on chip
    for (attempt = 0; attempt < 12 && !dirty; attempt++) begin
      write_all(lines);
      pressure(thrash + 64'(3000 + 200 * attempt), 120);
      env.wait_idle();
      env.wait_engine_quiet(50);
      dirty = 0;
      if (tree_view != null) void'(tree_view.get_line(node, dirty, data));
    end
    env.check(dirty, "node dirty on chip", $sformatf("after %0d attempts", attempt));
    current = env.mem.peek(node);
    if (dirty) replayed = env.mem.replay_node(1, target) || env.mem.replay_node(1, target, 2);
    old_copy = env.mem.peek(node);
    env.check(replayed, "replay", $sformatf("older version of %h put back", node));

    // Reads under the node work and raise nothing
    lines.shuffle();
    read_all(lines);
    pressure(thrash + 64'(6000), 200);
    env.wait_idle();
    lines.shuffle();
    read_all(lines);
    check_no_fault("replayed copy unused");

    // Once the node has been written back over the old copy, the tree is consistent. A node still
    // dirty on chip leaves the old copy in memory, which the check would take for the design's,
    // so we put the replaced copy back first.
    push_out(thrash + 64'(7000));
    dirty = 0;
    if (tree_view != null) void'(tree_view.get_line(node, dirty, data));
    if (dirty && env.mem.peek(node) == old_copy) begin
      $display("tree_wb_replay_dirty_on_chip: node %h still dirty on chip, old copy taken back",
               node);
      env.mem.poke(node, current);
    end
    quiet_check("after the node left");
    read_all(lines);
    check_no_fault("tree_wb_replay_dirty_on_chip");
  endtask

  // Full-line writes in address order over four times the data that a cache full of MAC lines
  // covers, then the write share of the port and the node writes per counter-block write-back
  task tree_write_stream();
    // 256 MAC lines of the default cache cover 128 KiB of data. The stream covers 2 MiB, so that
    // its 512 counter blocks cannot all stay on chip either.
    int unsigned lines_total = 32768;
    int unsigned node_before;
    int unsigned blocks_before;
    int unsigned w_before;
    int unsigned node_writes;
    int unsigned block_writes;
    longint first_w;
    real share;
    real per_block;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("tree_write_stream");
    env.protect();
    node_before = env.mem.node_writes();
    blocks_before = env.mem.counter_block_writes();
    w_before = env.sb.w_beats;
    env.sb.first_w = -1;
    for (int i = 0; i < int'(lines_total); i++) send(write_line(cfg.region_line(i), any_id()), 32);
    env.wait_idle();
    first_w = env.sb.first_w;
    share   = real'(env.sb.w_beats - w_before) / real'(env.sb.last_w - first_w + 1);
    quiet_check("after the stream");
    node_writes = env.mem.node_writes() - node_before;
    block_writes = env.mem.counter_block_writes() - blocks_before;
    per_block = block_writes == 0 ? -1.0 : real'(node_writes) / real'(block_writes);
    $display(
        "tree_write_stream: %0d lines (%0d KiB), W beats %0.3f of the port's peak, %0d node writes for %0d counter-block write-backs, %0.2f per block",
        lines_total, lines_total / 16, share, node_writes, block_writes, per_block);
    env.check(block_writes > 0 && per_block < real'(cfg.depth()) - 1.0, "node writes per block",
              $sformatf("%0.2f, below %0d", per_block, cfg.depth() - 1));
    check_no_fault("tree_write_stream");
  endtask
