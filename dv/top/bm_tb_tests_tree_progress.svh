// Walk progress: the oldest request, inherited ages, inserts that wait and the pin of the oldest

  // Specification figures of the walk bounds
  localparam int unsigned SPEC_WALK_SLOTS = 4;
  localparam int unsigned SPEC_REQUESTERS = 16;
  localparam int unsigned SPEC_EVICT_ENTRIES = 8;

  // The specification counts the hashes, probes and row writes of a walk and leaves their cycles
  // to the design. We allow 20 cycles a node hash (GHASH of five blocks and one AES under Kmac),
  // 8 cycles a cache operation on the tree port, and 40 cycles a launch attempt (two probes and
  // the claim).
  localparam int unsigned HASH_CYCLES = 20;
  localparam int unsigned NODE_OP_CYCLES = 8;
  localparam int unsigned LAUNCH_CYCLES = 40;

  // Bounds of the specification for the configured depth
  function longint unsigned inherited_bound();
    longint unsigned d = cfg.depth();
    return (d - 1) * (d + 2 * SPEC_WALK_SLOTS - 2);
  endfunction

  function longint unsigned walks_bound();
    return SPEC_REQUESTERS * (SPEC_WALK_SLOTS + inherited_bound()) - 1;
  endfunction

  function longint unsigned attempts_bound();
    longint unsigned w = walks_bound();
    return (w + 1) + SPEC_REQUESTERS * (3 * w + SPEC_WALK_SLOTS + SPEC_EVICT_ENTRIES + SPEC_REQUESTERS + 1);
  endfunction

  // Round trips of the memory model at its worst latency, backpressure taken at its mean
  function longint unsigned read_trip(int unsigned hold);
    longint unsigned trip = longint'(env.mem.latency_max) + hold + 4;
    return trip * 100 / longint'(env.mem.valid_percent < env.mem.ready_percent ?
                                 env.mem.valid_percent : env.mem.ready_percent);
  endfunction

  function longint unsigned write_trip(int unsigned hold);
    longint unsigned trip = longint'(env.mem.latency_max) + hold + 5;
    if (env.mem.reverse_b_group > 0) trip += env.mem.reverse_b_wait;
    return trip * 100 / longint'(env.mem.valid_percent < env.mem.ready_percent ?
                                 env.mem.valid_percent : env.mem.ready_percent);
  endfunction

  // One walk in its slot at the largest counts of the specification's table: one read round
  // trip, one node-write round trip, the round trip of its own line's write-back, 2D - 1 hashes,
  // D - 1 inserts of four rows, two probes, a patch and an unpin
  function longint unsigned walk_cycles(int unsigned read_hold, int unsigned write_hold);
    longint unsigned d = cfg.depth();
    return read_trip(read_hold) + 2 * write_trip(write_hold) + (2 * d - 1) * HASH_CYCLES +
        (4 * (d - 1) + 4) * NODE_OP_CYCLES;
  endfunction

  // Response time of a request that needs a walk: the W walks that may start while it waits and
  // the S walks already in their slots, each taken as running alone, the A launch attempts, then
  // its own walk and its data access
  function longint unsigned progress_bound(int unsigned read_hold, int unsigned write_hold);
    return (walks_bound() + SPEC_WALK_SLOTS + 1) * walk_cycles(read_hold, write_hold) +
        attempts_bound() * LAUNCH_CYCLES + read_trip(0) + write_trip(0);
  endfunction

  // The limit of a tree test, from the largest engine read and write holds it sets
  task set_tree_limit(string name, int unsigned read_hold = 0, int unsigned write_hold = 0);
    longint unsigned limit = progress_bound(read_hold, write_hold);
    if (limit > 64'hFFFF_FFFF) limit = 64'hFFFF_FFFF;
    env.set_progress_limit(int'(limit));
    $display(
        "%s: progress limit %0d cycles, D %0d, %0d walks and %0d launch attempts ahead, %0d cycles a walk",
        name, limit, cfg.depth(), walks_bound(), attempts_bound(),
        walk_cycles(read_hold, write_hold));
  endtask

  // Geometry

  // Set of a metadata line in the 4 KiB build, which also tells apart sets of the larger builds
  function int unsigned small_set(line_t line);
    return int'(line[3:0]);
  endfunction

  function bit set_taken(line_t line, line_t taken[$]);
    foreach (taken[i]) if (small_set(taken[i]) == small_set(line)) return 1;
    return 0;
  endfunction

  // Pages whose MAC line of data line 8 * slot shares the six low address bits of a target line,
  // so that a write there misses into the target's set, with their counter blocks outside the
  // sets of the lines to keep where the search finds such pages
  function void mac_pages(ref longint unsigned pages[$], input line_t target, input int count,
                          input longint unsigned floor, input line_t keep[$]);
    longint unsigned offset = 64'(target - line_of(cfg.meta_base)) % 64;
    longint unsigned page = floor - floor % 8 + offset / 8;
    longint unsigned tries = 0;
    pages.delete();
    while (pages.size() < count) begin
      if (!set_taken(cfg.path_line(0, page), keep) || tries++ > 64) pages.push_back(page);
      page += 8;
    end
  endfunction

  function line_t mac_push_line(longint unsigned page, line_t target);
    longint unsigned offset = 64'(target - line_of(cfg.meta_base)) % 64;
    return cfg.page_line(page, int'(8 * (offset % 8)));
  endfunction

  // Another line of the same page, whose MAC line lies in the next set
  function line_t mac_warm_line(longint unsigned page, line_t target);
    longint unsigned offset = 64'(target - line_of(cfg.meta_base)) % 64;
    return cfg.page_line(page, int'(8 * ((offset + 1) % 8)));
  endfunction

  // Eviction buffer and waiting walk requests as the testbench sees them

  localparam int unsigned SPEC_MISS_REGISTERS = 8;

  longint evict_entered[line_t];
  bit evict_watch_on;
  bit wait_now[SPEC_REQUESTERS];
  longint wait_began[SPEC_REQUESTERS];
  line_t wait_line[SPEC_REQUESTERS];

  task watch_evict();
    evict_watch_on = 1;
    while (evict_watch_on) begin
      bit now[line_t];
      line_t gone[$];
      env.wait_cycles(1);
      if (tree_view == null) continue;
      for (int e = 0; e < SPEC_EVICT_ENTRIES; e++) begin
        line_t line;
        if (tree_view.evict_entry(e, line)) begin
          now[line] = 1;
          if (!evict_entered.exists(line)) evict_entered[line] = env.cycle;
        end
      end
      foreach (evict_entered[line]) if (!now.exists(line)) gone.push_back(line);
      foreach (gone[i]) evict_entered.delete(gone[i]);
      for (int r = 0; r < SPEC_REQUESTERS; r++) begin
        line_t line;
        bit waits = tree_view.waiting(r, line);
        if (waits && (!wait_now[r] || line != wait_line[r])) begin
          wait_began[r] = env.cycle;
          wait_line[r]  = line;
        end
        wait_now[r] = waits;
      end
    end
  endtask

  // Engine traffic on a line since a cycle: reads by their AR offer, writes by their AW
  function bit engine_read_since(line_t line, longint first);
    foreach (env.mem.engine_reads[i])
    if (line_of(env.mem.engine_reads[i].addr) == line && env.mem.engine_reads[i].offer >= first)
      return 1;
    return 0;
  endfunction

  function longint first_write_since(line_t line, longint first);
    foreach (env.mem.engine_writes[i])
    if (line_of(env.mem.engine_writes[i].addr) == line && env.mem.engine_writes[i].accepted >= first)
      return env.mem.engine_writes[i].accepted;
    return -1;
  endfunction

  function longint first_read_since(line_t line, longint first);
    foreach (env.mem.engine_reads[i])
    if (line_of(env.mem.engine_reads[i].addr) == line && env.mem.engine_reads[i].offer >= first)
      return env.mem.engine_reads[i].offer;
    return -1;
  endfunction

  // Requester that waits for the walk of a line, an update walk (eviction entry) or a verify walk
  // (miss register, shown with its counter block), or -1
  function int waiting_requester(line_t line, bit update);
    for (int r = 0; r < SPEC_REQUESTERS; r++)
    if (wait_now[r] && wait_line[r] == line && (r >= int'(SPEC_MISS_REGISTERS)) == update)
      return r;
    return -1;
  endfunction

  function bit update_waiting(line_t line);
    return waiting_requester(line, 1) >= 0;
  endfunction

  // Waiting requests older than requester r, in the specification's age order
  function int unsigned older_waiting(int r, output string first);
    int unsigned count = 0;
    first = "";
    if (r < 0) return 0;
    for (int k = 0; k < SPEC_REQUESTERS; k++) begin
      if (k == r || !wait_now[k]) continue;
      if (wait_began[k] < wait_began[r] || (wait_began[k] == wait_began[r] && k < r)) begin
        if (count++ == 0)
          first = $sformatf("requester %0d for line %h since %0d", k, wait_line[k], wait_began[k]);
      end
    end
    return count;
  endfunction

  function bit on_chip_dirty(line_t line);
    bit dirty;
    line_data_t data;
    return tree_view != null && tree_view.get_line(line, dirty, data) && dirty;
  endfunction

  function bit on_chip_any(line_t line);
    bit dirty;
    line_data_t data;
    return tree_view != null && tree_view.get_line(line, dirty, data);
  endfunction

  // Stimulus

  int unsigned push_count;

  // Full writes to far pages whose counter blocks fall in the set of a line, one at a time,
  // until the line has left the chip
  task push_by_blocks(line_t target, int unsigned tries, output bit left);
    left = 0;
    for (int k = 0; k < int'(tries) && !left; k++) begin
      int unsigned waited = 0;
      set_write(target, cfg.pages() / 2, int'(push_count++));
      while (waited++ < 400 && on_chip_any(target)) env.wait_cycles(1);
      left = !on_chip_any(target);
    end
  endtask

  // Counter blocks of the warm pages brought on chip through MAC lines outside the target set
  task warm_pages(longint unsigned pages[$], line_t target);
    foreach (pages[i]) send(write_line(mac_warm_line(pages[i], target), any_id()), 32);
    env.wait_idle();
  endtask

  // A page under the family's level-2 node but another level-1 node, with its counter block
  // outside the sets to keep
  function longint unsigned blocker_page(longint unsigned family, int index, line_t keep[$]);
    longint unsigned group = family - family % 64;
    int count = 0;
    for (int m = 0; m < 8; m++) begin
      longint unsigned first = group + 64'(8 * m);
      if ((first >> 3) == (family >> 3)) continue;
      if (count != index) begin
        count++;
        continue;
      end
      for (int p = 0; p < 8; p++) begin
        if (!set_taken(cfg.path_line(0, first + 64'(p)), keep)) return first + 64'(p);
      end
      return first;
    end
    return group + 64'(8 * index + 8);
  endfunction

  // Family of eight pages under one level-1 node, at or after a page, whose node and counter
  // blocks take nine different sets of the 4 KiB build, and whose higher ancestors lie outside the
  // node's set
  function longint unsigned family_at(longint unsigned first);
    longint unsigned family = first - first % 8;
    forever begin
      line_t taken[$];
      line_t node[$];
      bit clash;
      for (int p = 0; p < 8; p++) taken.push_back(cfg.path_line(0, family + 64'(p)));
      node.push_back(cfg.path_line(1, family));
      clash = set_taken(node[0], taken);
      for (int k = 2; k < int'(cfg.depth()); k++)
        if (set_taken(cfg.path_line(k, family), node)) clash = 1;
      if (!clash) return family;
      family += 8;
    end
  endfunction

  // Walks of blocker pages that hold their slots: each rebuilds its own level-1 node, whose B the
  // memory holds until the test releases it
  task start_blockers(longint unsigned blockers[$], output bit running);
    int unsigned waited = 0;
    int unsigned out;
    foreach (blockers[b]) env.mem.hold_b_line[cfg.path_line(1, blockers[b])] = 1;
    foreach (blockers[b]) begin
      bit left;
      push_by_blocks(cfg.path_line(0, blockers[b]), 12, left);
    end
    do begin
      env.wait_cycles(1);
      out = 0;
      foreach (blockers[b]) if (env.mem.write_out(cfg.path_line(1, blockers[b]))) out++;
    end while (out < blockers.size() && waited++ < 4000);
    running = out == blockers.size();
    $display("%0d of %0d blocker walks hold their level-1 node write at cycle %0d", out,
             blockers.size(), env.cycle);
  endtask

  // Pages in other level-3 nodes whose counter blocks fall in the set of a metadata line
  function void set_pages(ref longint unsigned pages[$], input line_t target, input int count,
                          input longint unsigned floor);
    longint unsigned offset = 64'(target - cfg.path_line(0, 0)) % 64;
    pages.delete();
    for (int k = 0; k < count; k++) pages.push_back(floor - floor % 64 + offset + 64'(512 * k));
  endfunction

  // A full write to a page whose counter block was written back, with the block's read held, so
  // that its verify walk holds a slot
  task held_fill(longint unsigned page);
    env.mem.hold_r_line[cfg.path_line(0, page)] = 1;
    send(write_line(cfg.page_line(page, 17), any_id()), 32);
  endtask

  // Sets of the configured build

  function int unsigned set_of(line_t line);
    int unsigned sets = tree_view != null && tree_view.sets() > 0 ? tree_view.sets() : 64;
    return int'(64'(line) % 64'(sets));
  endfunction

  function bit in_sets(line_t line, line_t taken[$]);
    foreach (taken[i]) if (set_of(taken[i]) == set_of(line)) return 1;
    return 0;
  endfunction

  // Ways of a line's set by what they hold: MAC lines, dirty counter blocks and dirty nodes
  function void set_ways(line_t line, output int unsigned macs, output int unsigned dirty_blocks,
                         output int unsigned dirty_nodes);
    macs = 0;
    dirty_blocks = 0;
    dirty_nodes = 0;
    if (tree_view == null || tree_view.sets() == 0) return;
    for (int w = 0; w < 4; w++) begin
      bit dirty;
      line_t held;
      if (!tree_view.way_line(set_of(line), w, dirty, held)) continue;
      if (cfg.is_mac_line(held)) macs++;
      else if (dirty && cfg.is_ctr_line(held)) dirty_blocks++;
      else if (dirty) dirty_nodes++;
    end
  endfunction

  // A miss into the set pushes no update request out. The victim choice passes over counter
  // blocks while the set holds a MAC line, so the set needs no dirty node, and a MAC line unless
  // it has no dirty counter block either.
  function bit fill_safe(line_t line);
    int unsigned macs;
    int unsigned dirty_blocks;
    int unsigned dirty_nodes;
    set_ways(line, macs, dirty_blocks, dirty_nodes);
    return tree_view != null && tree_view.sets() > 0 && dirty_nodes == 0 &&
        (dirty_blocks == 0 || macs > 0);
  endfunction

  // A line of a page from next_page on whose counter block or MAC line falls in the set of a
  // target while the other of the two stays out of the sets to avoid. With mac_only the MAC line
  // falls in the target's set and the counter block in a set where a miss is safe, so that the
  // read pushes out no line that needs a walk. Pages from last on are not taken, and the search
  // starts again at page 0. The other line always keeps out of the set of avoid[0], and out of
  // the other sets to avoid and unsafe sets where the search finds such a page.
  function line_t set_reader(line_t target, line_t avoid[$], longint unsigned last,
                             ref longint unsigned next_page, input bit mac_only = 0);
    bit spare = 0;
    line_t second = '0;
    for (int tries = 0; tries < 4096; tries++) begin
      longint unsigned page = next_page;
      line_t block = cfg.path_line(0, page);
      next_page = page + 1 < last ? page + 1 : 0;
      for (int j = 0; j < 64; j += 8) begin
        line_t line = cfg.page_line(page, j);
        line_t mac = cfg.mac_line(line);
        line_t other;
        if (set_of(block) == set_of(target) && !mac_only) other = mac;
        else if (set_of(mac) == set_of(target)) other = block;
        else continue;
        if (set_of(other) == set_of(avoid[0])) continue;
        if (!spare) second = line;
        if (mac_only && !fill_safe(other)) continue;
        if (!in_sets(other, avoid)) return line;
        if (!spare) begin
          spare  = 1;
          second = line;
        end
      end
    end
    return second;
  endfunction

  function int unsigned requests_waiting();
    int unsigned count = 0;
    foreach (wait_now[r]) if (wait_now[r]) count++;
    return count;
  endfunction

  // Until no walk request waits and the memory has no read and no write outstanding but the
  // held ones, for 100 cycles in a row
  task settle_walks(int unsigned limit = 20_000);
    int unsigned quiet = 0;
    int unsigned waited = 0;
    while (quiet < 100 && waited++ < limit) begin
      bit busy = requests_waiting() > 0 || env.mem.reads.size() > 0 || env.mem.aw_q.size() > 0;
      foreach (env.mem.meta_wr_out[line])
        if (env.mem.meta_wr_out[line] > 0 && !env.mem.hold_b_line.exists(line)) busy = 1;
      quiet = busy ? 0 : quiet + 1;
      env.wait_cycles(1);
    end
  endtask

  // Clean reads whose MAC lines fall in the sets of the fills to come, until a miss into any of
  // those sets is safe. The set of avoid[0] is left alone, and the reads keep their counter
  // blocks out of every set to avoid where they can.
  task prepare_sets(string name, line_t fills[$], line_t avoid[$], longint unsigned last,
                    ref longint unsigned next_page);
    int unsigned reads = 0;
    int unsigned safe = 0;
    line_t taken[$];
    taken = {avoid, fills};
    for (int round = 0; round < 8; round++) begin
      int unsigned unsafe = 0;
      foreach (fills[f]) begin
        if (set_of(fills[f]) == set_of(avoid[0]) || fill_safe(fills[f])) continue;
        unsafe++;
        for (int k = 0; k < 2; k++) begin
          send(read_line(set_reader(fills[f], taken, last, next_page, 1), any_id()), 32);
          reads++;
        end
      end
      if (unsafe == 0) break;
      env.wait_idle();
      settle_walks();
    end
    settle_walks();
    foreach (fills[f]) if (fill_safe(fills[f])) safe++;
    $display("%s: %0d clean reads, %0d of %0d fill sets safe, %0d requests waiting", name, reads,
             safe, fills.size(), requests_waiting());
  endtask

  // P1. The oldest waiting request is the update of dirty counter block c (verify = 0) or a read
  // whose counter block is off chip (verify = 1). Every slot is held while it waits: three
  // blocker update walks whose level-1 node Bs are held, and the verify walk of a fill whose
  // counter-block read is held. Its dirty parent N1 is then pushed out by newer fills and is
  // outstanding on its path, and two more siblings leave, whose walks want N1's claims and the
  // last slot. N1 inherits the age, so its update walk must go first once the holds end.
  task tree_progress_oldest(string name, bit verify);
    longint unsigned family = family_at(cfg.pages() / 8 + 64'(8 * 43));
    line_t node = cfg.path_line(1, family);
    line_t block = cfg.path_line(0, family + (verify ? 64'd3 : 64'd0));
    int chosen = verify ? 3 : 0;
    longint unsigned candidate_pages[4][$];
    line_t keep[$];
    line_t lines[$];
    longint unsigned blockers[$];
    longint unsigned holder_pages[$];
    longint unsigned block_pages[$];
    longint unsigned node_pages[$];
    bit running;
    bit left;
    int unsigned waited = 0;
    bit waiting = 0;
    bit reached = 0;
    bit oldest = 0;
    int unsigned older;
    string older_first;
    int request = -1;
    longint unsigned holder;
    longint began = -1;
    longint trigger = -1;
    longint released;
    longint node_write;
    longint block_done;
    longint bound;

    env.protect();
    set_tree_limit(name);
    for (int p = 0; p < 8; p++) keep.push_back(cfg.path_line(0, family + 64'(p)));
    keep.push_back(node);
    for (int b = 0; b < 6; b++) begin
      blockers.push_back(blocker_page(family, b, keep));
      keep.push_back(cfg.path_line(0, blockers[b]));
    end
    for (int k = 0; k < 4; k++)
      set_pages(candidate_pages[k], cfg.path_line(0, family + 64'(k == 0 ? 0 : k + 3)), 8,
                family + 64'(2048));
    set_pages(node_pages, node, 8, family + 64'(2048 + 8 * 512));
    set_pages(holder_pages, cfg.path_line(0, family + 6), 1, family - 64'(1024));

    // Pages of the held fills written and pushed out, so that their fills read their blocks
    foreach (candidate_pages[k])
      foreach (candidate_pages[k][i])
        send(write_line(cfg.page_line(candidate_pages[k][i], 3), any_id()), 32);
    foreach (node_pages[i]) send(write_line(cfg.page_line(node_pages[i], 3), any_id()), 32);
    send(write_line(cfg.page_line(holder_pages[0], 3), any_id()), 32);
    env.wait_idle();
    push_out(cfg.pages() - cfg.pages() / 4);

    fork
      watch_evict();
    join_none
    family_lines(lines, family, 8, 2);
    foreach (blockers[b]) lines.push_back(cfg.page_line(blockers[b], 5));
    write_all(lines, 32);
    foreach (blockers[b]) $display("%s: blocker page %0d", name, blockers[b]);

    // N1 rebuilt by the walk of sibling 1, then patched by sibling 2 (and 3), so that it is dirty
    for (int p = 1; p <= (verify ? 3 : 2); p++) begin
      push_by_blocks(cfg.path_line(0, family + 64'(p)), 12, left);
      env.wait_idle();
      env.wait_engine_quiet(300);
    end
    env.check(on_chip_dirty(node) && (!verify || !on_chip_any(block)), {name, ", N1 dirty on chip"
              }, $sformatf("N1 %h on chip %0d dirty %0d, block %h on chip %0d", node,
                           on_chip_any(node), on_chip_dirty(node), block, on_chip_any(block)));

    // Slots held by three blocker walks and the verify walk of a held fill outside c's set, then
    // the request that will be the oldest. For c, fills into c's set then wait, one at a time. One that leaves c in place takes over the fourth slot when the held fill
    // before it is let go. Once c is out, the fill before is let go only if the last fill is
    // older than c.
    // A blocker that waits on another's claims is replaced by a spare one
    start_blockers(blockers[0:2], running);
    for (int b = 3; b < blockers.size() && !running; b++) begin
      int unsigned holding = 0;
      start_blockers(blockers[b:b], running);
      for (int k = 0; k <= b; k++) if (env.mem.write_out(cfg.path_line(1, blockers[k]))) holding++;
      running = holding >= 3;
    end
    holder = holder_pages[0];

    // For the read, the sets that the held fill and the read will miss into are prepared while
    // the fourth slot is free, so that no miss there pushes out a dirty counter block or node. Its
    // update request would wait from before the read and be older than it.
    if (verify) begin
      line_t fills[$];
      line_t avoid[$];
      longint unsigned next_page = 0;
      fills.push_back(cfg.path_line(0, holder));
      fills.push_back(cfg.mac_line(cfg.page_line(holder, 17)));
      fills.push_back(block);
      fills.push_back(cfg.mac_line(cfg.page_line(family + 64'(chosen), 0)));
      avoid.push_back(node);
      for (int p = 0; p < 8; p++)
        if (on_chip_dirty(cfg.path_line(0, family + 64'(p))))
          avoid.push_back(cfg.path_line(0, family + 64'(p)));
      prepare_sets(name, fills, avoid, holder - holder % 64 - 64, next_page);
    end
    held_fill(holder);
    while (waited++ < 5000 && !read_out(cfg.path_line(0, holder))) env.wait_cycles(1);
    $display("%s: held fill of page %0d reads its block %0d after %0d cycles, block on chip %0d",
             name, holder, read_out(cfg.path_line(0, holder)), waited,
             on_chip_any(cfg.path_line(0, holder)));
    if (verify) begin
      $display(
          "%s: before the read %0d requests waiting, sets of its block and MAC line safe %0d %0d",
          name, requests_waiting(), fill_safe(block),
          fill_safe(cfg.mac_line(cfg.page_line(family + 64'(chosen), 0))));
      send(read_line(cfg.page_line(family + 64'(chosen), 0), any_id()), 32);
      waited = 0;
      while (waited++ < 2000 && waiting_requester(block, 0) < 0) env.wait_cycles(1);
    end else begin
      // c is the first of siblings 0, 4, 5 and 6 still dirty on chip
      for (int k = 0; k < 4; k++) begin
        chosen = k == 0 ? 0 : k + 3;
        block = cfg.path_line(0, family + 64'(chosen));
        block_pages = candidate_pages[k];
        if (on_chip_dirty(block)) break;
      end
      $display("%s: c is the counter block of sibling %0d, dirty on chip %0d", name, chosen,
               on_chip_dirty(block));
      foreach (block_pages[i]) begin
        held_fill(block_pages[i]);
        waited = 0;
        while (waited++ < 300 && on_chip_any(block)) env.wait_cycles(1);
        env.wait_cycles(20);
        $display("%s: fill of page %0d, c on chip %0d, in the buffer %0d, waiting %0d", name,
                 block_pages[i], on_chip_any(block), evict_entered.exists(block),
                 update_waiting(block));
        if (update_waiting(block)
            && older_waiting(waiting_requester(block, 1), older_first) == 0) break;
        env.mem.hold_r_line.delete(cfg.path_line(0, holder));
        holder = block_pages[i];
        waited = 0;
        while (waited++ < 5000 && !read_out(cfg.path_line(0, holder))) env.wait_cycles(1);
        if (!on_chip_any(block)) break;
      end
    end
    env.wait_cycles(300);
    request = waiting_requester(block, !verify);
    if (request >= 0) begin
      began = wait_began[request];
      older = older_waiting(request, older_first);
      oldest = older == 0;
    end

    // N1 out by newer held fills while the request waits, then two more siblings
    trigger = env.cycle;
    foreach (node_pages[i]) begin
      int unsigned waited = 0;
      held_fill(node_pages[i]);
      while (waited++ < 300 && on_chip_any(node)) env.wait_cycles(1);
      if (!on_chip_any(node)) break;
    end
    left = evict_entered.exists(node);
    waiting = request >= 0 && waiting_requester(block, !verify) == request &&
        wait_began[request] == began;
    oldest = oldest && waiting && older_waiting(request, older_first) == 0;
    for (int p = 4, pushed = 0; p < 8 && pushed < 2; p++) begin
      bit sibling_left;
      if (p == chosen) continue;
      push_by_blocks(cfg.path_line(0, family + 64'(p)), 12, sibling_left);
      pushed++;
    end
    env.wait_cycles(300);
    waiting = waiting && waiting_requester(block, !verify) == request &&
        wait_began[request] == began;
    reached = oldest && waiting && running && left;
    $display(
        "%s: requester %0d began to wait at %0d, %0d older%s, N1 in the eviction buffer %0d from %0d, request still waiting %0d at %0d",
        name, request, began, older, older_first == "" ? "" : {" (", older_first, ")"}, left,
        trigger, waiting, env.cycle);
    for (int r = 0; r < SPEC_REQUESTERS; r++)
      if (wait_now[r])
        $display("%s: requester %0d waits for line %h since %0d", name, r, wait_line[r],
                 wait_began[r]);

    // Holds released, then N1's walk must go first, and the request's walk follow within the
    // walks that may still start ahead of it: the S running ones, S - 1 allowed and the
    // inherited ones, each at the model's worst latency
    released = env.cycle;
    env.mem.hold_r_line.delete();
    env.mem.hold_b_line.delete();
    env.wait_idle();
    env.wait_engine_quiet();
    evict_watch_on = 0;
    node_write = first_write_since(node, trigger);
    block_done = verify ? first_read_since(block, trigger) : first_write_since(block, trigger);
    bound = longint'((2 * SPEC_WALK_SLOTS + inherited_bound()) * walk_cycles(0, 0));
    env.check(reached, {name, ", oldest request waits as N1 leaves"}, $sformatf(
              "blockers running %0d, request waiting %0d, oldest %0d, N1 in the eviction buffer %0d",
              running, waiting, oldest, left));
    env.check(node_write >= 0 && block_done > node_write, {name, ", N1's walk first"}, $sformatf(
              "N1 written at %0d, request's %s at %0d", node_write, verify ? "block read" :
              "write-back", block_done));
    env.check(block_done >= released && block_done - released <= bound, {
              name, ", request within bound"}, $sformatf(
              "%0d cycles after the release, bound %0d", block_done - released, bound));
    quiet_check({name, ", after the walks"});
    lines.shuffle();
    read_all(lines);
    quiet_check({name, ", after the reads"});
    check_no_fault(name);
  endtask

  // P2, P3 and P4 need inserts that must push out a dirty victim. The node's set is filled with
  // dirty MAC lines and with dirty counter blocks of far pages.
  task dirty_node_set(line_t node, longint unsigned floor, line_t keep[$],
                      longint unsigned block_floor);
    longint unsigned pages[$];
    mac_pages(pages, node, 8, floor, keep);
    foreach (pages[i]) send(write_line(mac_push_line(pages[i], node), any_id()), 32);
    for (int k = 0; k < 6; k++) set_write(node, block_floor, k);
    env.wait_idle();
  endtask

  // Ways of a line's set that hold a dirty line
  function int unsigned dirty_ways(line_t line);
    int unsigned count = 0;
    int unsigned set;
    if (tree_view == null || tree_view.sets() == 0) return 0;
    set = int'(line) % tree_view.sets();
    for (int w = 0; w < 4; w++) begin
      bit dirty;
      line_t held;
      if (tree_view.way_line(set, w, dirty, held) && dirty) count++;
    end
    return count;
  endfunction

  // Busy entries of the eviction buffer
  function int unsigned busy_entries();
    int unsigned count = 0;
    for (int e = 0; e < SPEC_EVICT_ENTRIES; e++) begin
      line_t line;
      if (tree_view.evict_entry(e, line)) count++;
    end
    return count;
  endfunction

  // P2. Sibling counter blocks c and c' leave together with N1 off chip and its set full of dirty
  // lines. Their write-backs are held long, so the N1 insert of the first walk waits for that B
  // while the other sibling waits for N1's claims in an older or newer entry.
  task tree_progress_insert_wait();
    string name = "tree_progress_insert_wait";
    int unsigned hold = 3000;
    longint unsigned family = family_at(cfg.pages() / 8 + 64'(8 * 71));
    line_t node = cfg.path_line(1, family);
    line_t keep[$];
    line_t lines[$];
    line_t macs[$];
    longint unsigned pages[$];
    int unsigned waits = 0;
    int unsigned moved = 0;
    int unsigned dirty_before;
    longint start;
    bit left;
    bit other_left;
    bit stop = 0;
    env.protect();
    set_tree_limit(name, 0, hold);
    for (int p = 0; p < 8; p++) keep.push_back(cfg.path_line(0, family + 64'(p)));
    family_lines(lines, family, 8, 1);
    write_all(lines, 32);
    for (int p = 0; p < 8; p++) env.mem.line_write_extra[cfg.path_line(0, family + 64'(p))] = hold;
    fork
      watch_evict();
    join_none
    for (int round = 0; round < 3; round++) begin
      mac_pages(pages, node, 8, family + 1024 + 64'(128 * round), keep);
      foreach (pages[i]) macs.push_back(cfg.mac_line(mac_push_line(pages[i], node)));
      dirty_node_set(node, family + 1024 + 64'(128 * round), keep,
                     cfg.pages() / 2 + cfg.pages() / 8);
      if (on_chip_any(node)) push_by_blocks(node, 12, left);
      env.wait_idle();
      dirty_before = dirty_ways(node);
      start = env.cycle;
      fork
        push_by_blocks(cfg.path_line(0, family + 64'(2 * round)), 12, left);
        push_by_blocks(cfg.path_line(0, family + 64'(2 * round + 1)), 12, other_left);
        begin
          // An insert that waits: N1's write is answered and N1 stays off chip while one
          // sibling's write-back is outstanding and the other sibling waits for its walk
          line_t first_block = cfg.path_line(0, family + 64'(2 * round));
          line_t second_block = cfg.path_line(0, family + 64'(2 * round + 1));
          bit node_done = 0;
          int unsigned waited = 0;
          while (waited++ < 20_000 && !stop) begin
            env.wait_cycles(1);
            if (env.mem.writebacks.exists(node) && env.mem.writeback_cycle[node] >= start)
              node_done = 1;
            if (!node_done || on_chip_any(node) || env.mem.write_out(node)) continue;
            if ((env.mem.write_out(first_block) && update_waiting(second_block))
                || (env.mem.write_out(second_block) && update_waiting(first_block))) begin
              waits++;
              break;
            end
          end
        end
      join
      env.wait_idle();
      env.wait_engine_quiet();
      foreach (macs[i]) if (env.mem.writebacks.exists(macs[i]) && env.mem.writeback_cycle[macs[i]] >= start)
        moved++;
      $display("%s round %0d: %0d dirty ways in N1's set, N1 on chip %0d, insert seen waiting in %0d rounds",
               name, round, dirty_before, on_chip_any(node), waits);
      quiet_check($sformatf("%s round %0d", name, round));
      push_out(cfg.pages() - cfg.pages() / 4 + 64'(800 * round));
    end
    stop = 1;
    evict_watch_on = 0;
    env.mem.line_write_extra.delete();
    env.check(waits > 0, {name, ", insert waited for the B"}, $sformatf(
              "%0d of 3 rounds, %0d dirty MAC lines of N1's set written back", waits, moved));
    read_all(lines);
    quiet_check({name, ", after the reads"});
    check_no_fault(name);
  endtask

  // Line of a page from a cursor on, outside the subtree of a top-level node, whose counter block
  // shares the six low address bits of a block. The page's tree path and the line's MAC line stay
  // out of the set of a node to keep where the region has such a page.
  longint unsigned sibling_cursor;

  function line_t sibling_push_line(line_t block, line_t node, line_t top);
    longint unsigned offset = 64'(block - cfg.path_line(0, 0)) % 64;
    line_t keep[$] = '{node};
    for (int strict = 1; strict >= 0; strict--) begin
      for (longint unsigned n = 0; n < cfg.pages() / 64; n++) begin
        longint unsigned page = (sibling_cursor - sibling_cursor % 64 + offset) % cfg.pages();
        bit clear = 1;
        sibling_cursor = (page + 64) % cfg.pages();
        if (cfg.path_line(int'(cfg.depth()) - 1, page) == top) continue;
        for (int k = 1; k < int'(cfg.depth()) && strict; k++)
          if (set_taken(cfg.path_line(k, page), keep)) clear = 0;
        if (!clear) continue;
        for (int m = 0; m < 8; m++) begin
          line_t line = cfg.page_line(page, 8 * m + m);
          if (!strict || !set_taken(cfg.mac_line(line), keep)) return line;
        end
      end
    end
    return cfg.page_line(cfg.pages() / 2 + offset, 0);
  endfunction

  // Full writes of such lines, one at a time, until the block has left the chip
  task push_sibling(line_t block, line_t node, line_t top, int unsigned tries, output bit left);
    left = 0;
    for (int k = 0; k < int'(tries) && !left; k++) begin
      int unsigned waited = 0;
      send(write_line(sibling_push_line(block, node, top), any_id()), 32);
      while (waited++ < 400 && on_chip_any(block)) env.wait_cycles(1);
      left = !on_chip_any(block);
    end
  endtask

  // P3. Eight dirty siblings under level-1 node N1 leave together, with N1 and N2 off chip and
  // their sets full of dirty lines. The first walk reads and writes the path up to the lowest
  // ancestor on chip and inserts N1, and the other seven patch N1. Node reads and node writes on the path must each stay at or below
  // D - 1 in total, (D - 1) / 8 per block, while N1 stays on chip between the walks. The writes
  // that push the siblings out go to another top-level subtree and keep out of N1's set.
  task tree_progress_siblings();
    string name = "tree_progress_siblings";
    line_t lines[$];
    line_t keep[$];
    line_t path[$];
    longint unsigned family;
    set_tree_limit(name);
    for (int round = 0; round < 2; round++) begin
      int unsigned node_reads = 0;
      int unsigned node_writes = 0;
      int unsigned blocks = 0;
      bit off = 1;
      bit stayed = 1;
      bit stop = 0;
      bit node_seen = 0;
      string per_level = "";
      longint start;
      longint last_done = -1;
      longint unsigned set_floor = cfg.pages() - cfg.pages() / 8 + 64'(round) * (cfg.pages() / 32);
      if (round == 0) env.protect();
      else begin
        env.disable_protection();
        env.load_keys();
        env.enable_protection();
      end
      family = family_at(cfg.pages() / 4 + 64'(8 * (97 + 301 * round)));
      lines.delete();
      path.delete();
      family_lines(lines, family, 8, 1);
      for (int k = 1; k < int'(cfg.depth()); k++) path.push_back(cfg.path_line(k, family));
      sibling_cursor = cfg.pages() / 2;

      // The sets of N1 and N2 full of dirty MAC lines, so that their inserts need dirty victims,
      // then one write to each sibling
      keep.delete();
      for (int p = 0; p < 8; p++) keep.push_back(cfg.path_line(0, family + 64'(p)));
      keep.push_back(path[0]);
      keep.push_back(path[1]);
      dirty_node_set(path[0], set_floor, keep, set_floor + cfg.pages() / 64);
      dirty_node_set(path[1], set_floor + 1024, keep, set_floor + cfg.pages() / 64 + 1024);
      write_all(lines, 32);
      env.wait_engine_quiet(300);

      // Fills of fresh pages can keep zero nodes on chip, so N1 and N2 are pushed out first
      for (int k = 0; k < 2 && k < path.size(); k++) begin
        bit left;
        if (on_chip_any(path[k])) push_by_blocks(path[k], 12, left);
      end
      env.wait_idle();
      env.wait_engine_quiet(300);
      for (int k = 0; k < 2 && k < path.size(); k++) if (on_chip_any(path[k])) off = 0;
      $display("%s round %0d: %0d and %0d dirty ways in the sets of N1 and N2", name, round,
               dirty_ways(path[0]), dirty_ways(path[1]));
      start = env.cycle;
      fork
        begin
          bit left;
          for (int p = 0; p < 8; p++)
            push_sibling(cfg.path_line(0, family + 64'(p)), path[0], path[$], 16, left);
          env.wait_idle();
          env.wait_engine_quiet();
          stop = 1;
        end
        // N1 on chip from the first walk's B until every sibling has been written back
        while (!stop) begin
          int unsigned done = 0;
          env.wait_cycles(1);
          for (int p = 0; p < 8; p++) begin
            line_t block = cfg.path_line(0, family + 64'(p));
            if (env.mem.writebacks.exists(block) && env.mem.writeback_cycle[block] >= start) done++;
          end
          if (done > 0 && on_chip_any(path[0])) node_seen = 1;
          if (node_seen && done < 8 && !on_chip_any(path[0]) && !env.mem.write_out(path[0]))
            stayed = 0;
        end
      join
      // Node traffic of the eight walks: from the first push to the last block's B
      for (int p = 0; p < 8; p++) begin
        line_t block = cfg.path_line(0, family + 64'(p));
        if (env.mem.writebacks.exists(block) && env.mem.writeback_cycle[block] >= start) begin
          blocks++;
          if (env.mem.writeback_cycle[block] > last_done) last_done = env.mem.writeback_cycle[block];
        end
      end
      foreach (path[k]) begin
        int unsigned level_reads = 0;
        int unsigned level_writes = 0;
        foreach (env.mem.engine_reads[i])
        if (line_of(env.mem.engine_reads[i].addr) == path[k]
            && env.mem.engine_reads[i].offer >= start && env.mem.engine_reads[i].offer <= last_done)
          level_reads++;
        foreach (env.mem.engine_writes[i])
        if (line_of(env.mem.engine_writes[i].addr) == path[k]
            && env.mem.engine_writes[i].accepted >= start
            && env.mem.engine_writes[i].accepted <= last_done)
          level_writes++;
        node_reads += level_reads;
        node_writes += level_writes;
        per_level = {per_level, $sformatf(" L%0d %0d/%0d", k + 1, level_reads, level_writes)};
      end
      $display(
          "%s round %0d: %0d of 8 blocks written back, %0d node reads and %0d node writes on the path, %0.3f and %0.3f per block, N1 and N2 off chip before %0d, N1 stayed %0d",
          name, round, blocks, node_reads, node_writes, real'(node_reads) / 8.0,
          real'(node_writes) / 8.0, off, stayed);
      $display("%s round %0d: node reads/writes by level%s", name, round, per_level);
      env.check(off && blocks == 8 && node_seen && stayed, $sformatf("%s round %0d, case", name,
                                                                     round),
                $sformatf("N1 and N2 off chip %0d, %0d blocks written back, N1 on chip %0d and stayed %0d",
                          off, blocks, node_seen, stayed));
      env.check(node_reads <= cfg.depth() - 1 && node_writes <= cfg.depth() - 1, $sformatf(
                "%s round %0d, node traffic per block", name, round), $sformatf(
                "%0d reads and %0d writes for 8 blocks, at most %0d each", node_reads, node_writes,
                cfg.depth() - 1));
      quiet_check($sformatf("%s round %0d", name, round));
      read_all(lines);
      check_no_fault($sformatf("%s round %0d", name, round));
    end
  endtask

  // P4. fail_i while the N1 insert of a walk waits for its own line's write. In round 0 the
  // memory holds that write's AW, so the fail state withdraws it; in round 1 it holds the B.
  // Every upstream request must be answered, and N1 is never inserted after the fail.
  task tree_progress_fail_insert();
    string name = "tree_progress_fail_insert";
    int unsigned hold = 3000;
    for (int round = 0; round < 2; round++) begin
      longint unsigned family = family_at(cfg.pages() / 8 + 64'(8 * (131 + 40 * round)));
      line_t node = cfg.path_line(1, family);
      line_t block = cfg.path_line(0, family);
      line_t keep[$];
      line_t lines[$];
      line_t plain_lines[$];
      line_t region_lines[$];
      bit left;
      bit waiting = 0;
      bit stop = 0;
      int unsigned waited = 0;
      int unsigned after;
      int unsigned inserted_after = 0;
      int unsigned answered_late = 0;
      longint start;
      longint raise_cycle;
      longint fail_bound;
      string round_name = $sformatf("%s round %0d", name, round);
      for (int j = 0; j < 2; j++) plain_lines.push_back(pass_line(80 + j));
      env.protect();
      set_tree_limit(name, 0, hold);
      env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
      for (int p = 0; p < 8; p++) keep.push_back(cfg.path_line(0, family + 64'(p)));
      family_lines(lines, family, 8, 1);
      write_all(lines, 32);
      dirty_node_set(node, family + 1024, keep, cfg.pages() / 2 + cfg.pages() / 8);
      if (on_chip_any(node)) push_by_blocks(node, 12, left);
      env.wait_idle();
      $display("%s: %0d dirty ways in N1's set, N1 on chip %0d", round_name, dirty_ways(node),
               on_chip_any(node));
      if (round == 0) env.mem.hold_aw_line[block] = 1;
      else env.mem.line_write_extra[block] = hold;
      start = env.cycle;
      fork
        push_by_blocks(block, 12, left);
      join_none

      // N1's write answered, N1 off chip, and c's write-back not answered
      while (waited++ < 20_000 && !waiting) begin
        env.wait_cycles(1);
        waiting = env.mem.writebacks.exists(node) && env.mem.writeback_cycle[node] >= start &&
            !on_chip_any(node) && !(env.mem.writebacks.exists(block) &&
                                    env.mem.writeback_cycle[block] >= start);
      end
      env.wait_cycles(20);
      waiting = waiting && !on_chip_any(node);

      // Upstream writes in flight at the fail
      env.sb.fail_possible = 1;
      for (int j = 2; j < 8; j++) env.master.send(write_line(lines[j], any_id()));
      env.wait_cycles(30);
      raise_cycle = env.cycle;
      $display("%s: insert waiting %0d at fail_i, cycle %0d, %0d requests in flight", round_name,
               waiting, raise_cycle, env.sb.outstanding());
      env.keys.vif.fail = 1;
      fork
        while (!stop) begin
          env.wait_cycles(1);
          if (fail_irq_seen >= 0 && env.cycle >= first_fail_cycle() && on_chip_any(node))
            inserted_after++;
        end
      join_none
      fork
        watch_fail(100_000);
        begin
          while (fail_irq_seen < 0 && env.cycle < raise_cycle + 2000) env.wait_cycles(1);
          env.wait_cycles(300);
          env.mem.hold_aw_line.delete();
          env.mem.line_write_extra.delete();
        end
      join
      env.wait_idle();
      stop = 1;

      // Requests in flight at the fail wait at most for the held write and one more round trip
      fail_bound = longint'(hold) + longint'(write_trip(0)) + longint'(read_trip(0)) + 300;
      answered_late = env.sb.outstanding();
      env.check(waiting, {round_name, ", insert waits at fail_i"}, $sformatf(
                "N1 %h written back and off chip while block %h owes its write", node, block));
      env.check(fail_irq_seen >= 0 && answered_late == 0 &&
                env.sb.last_progress - raise_cycle <= fail_bound, {round_name, ", answered"},
                $sformatf("last response %0d cycles after fail_i, bound %0d, %0d unanswered",
                          env.sb.last_progress - raise_cycle, fail_bound, answered_late));
      env.check(inserted_after == 0, {round_name, ", no insert after the fail"}, $sformatf(
                "N1 on chip in %0d samples from the first fail cycle", inserted_after));
      if (fail_irq_seen < 0) begin
        env.sb.fail_possible = 0;
        env.keys.vif.fail = 0;
        return;
      end
      check_fail_status(round_name);
      env.wait_memory_quiet();
      env.wait_engine_quiet();
      check_fail_writes(round_name, after);
      for (int j = 0; j < 2; j++) region_lines.push_back(lines[j]);
      check_fail_service(round_name, region_lines, plain_lines);
      env.keys.vif.fail = 0;
      leave_fail(round_name);
      env.sb.fail_possible = 0;
    end
  endtask

  // Pages whose MAC line of data line 8 * slot falls in N1's set, as mac_pages gives them, with
  // their counter blocks and their nodes up to level 4 outside the sets to keep. Updates of their
  // dirty counter blocks then leave no dirty line there for a round's read to push out ahead of
  // its own walk request. The few top nodes of a deep tree cannot all keep out, so they are not
  // checked, and pages that fail the check fill up the count where too few pass.
  function void pin_pages(ref longint unsigned pages[$], input line_t target, input int count,
                          input longint unsigned floor, input line_t keep[$]);
    longint unsigned offset = 64'(target - line_of(cfg.meta_base)) % 64;
    int levels = cfg.depth() < 5 ? int'(cfg.depth()) : 5;
    pages.delete();
    for (int strict = 1; strict >= 0; strict--) begin
      longint unsigned page = floor - floor % 8 + offset / 8;
      while (pages.size() < count && page < cfg.pages()) begin
        bit clear = 1;
        for (int k = 0; k < levels; k++) if (set_taken(cfg.path_line(k, page), keep)) clear = 0;
        if (clear == strict) pages.push_back(page);
        page += 8;
      end
    end
  endfunction

  // Clean ways in N1's set, so that a sibling's verify walk can insert N1 into a spare way. A
  // round leaves the set full of dirty MAC lines, and one read at a time only swaps the one clean
  // MAC line it brings in, which is then the most recent way. We therefore send three MAC-line
  // misses together and hold their fills until all three are out, so each owns its own way.
  task clean_node_set(line_t node, longint unsigned pages[$]);
    line_t held[$];
    int unsigned out;
    int unsigned waited = 0;
    if (on_chip_any(node)) return;
    foreach (pages[i]) begin
      line_t line = mac_push_line(pages[i], node);
      line_t mac = cfg.mac_line(line);
      if (held.size() == 3) break;
      if (on_chip_any(mac)) continue;
      env.mem.hold_r_line[mac] = 1;
      held.push_back(mac);
      send(read_line(line, any_id()), 32);
    end

    do begin
      env.wait_cycles(1);
      out = 0;
      foreach (held[i]) if (read_out(held[i])) out++;
    end while (out < held.size() && waited++ < 2000);
    foreach (held[i]) env.mem.hold_r_line.delete(held[i]);
    env.wait_idle();
    env.wait_engine_quiet(200);
  endtask

  // P5. In the 4 KiB build the oldest verify request has its lowest ancestor N1 clean on chip,
  // and MAC-line misses, which start no walk, pour into N1's set while it is probed. It must
  // start within the bound and its walk must happen. Eight rounds, a new sibling each.
  task tree_progress_pin();
    string name = "tree_progress_pin";
    longint unsigned family = family_at(cfg.pages() / 8 + 64'(8 * 211));
    line_t node = cfg.path_line(1, family);
    line_t keep[$];
    line_t lines[$];
    longint unsigned pages[$];
    int unsigned rounds_reached = 0;
    int unsigned late = 0;
    int unsigned no_walk = 0;
    longint bound;
    env.protect();
    set_tree_limit(name);
    fork
      watch_evict();
    join_none
    for (int p = 0; p < 8; p++) keep.push_back(cfg.path_line(0, family + 64'(p)));
    keep.push_back(node);
    for (int p = 0; p < 2; p++) keep.push_back(cfg.mac_line(cfg.page_line(family + 64'(p), 0)));
    family_lines(lines, family, 8, 1);
    write_all(lines, 32);
    pin_pages(pages, node, 24, family + 2048, keep);

    // Every sibling's counter block written back and off chip, N1 written back too
    push_out(cfg.pages() - cfg.pages() / 4);
    warm_pages(pages, node);
    bound = longint'(progress_bound(0, 0));
    for (int round = 0; round < 8; round++) begin
      longint unsigned page = family + 64'(round % 8);
      line_t block = cfg.path_line(0, page);
      longint unsigned sibling = family + 64'((round + 4) % 8);
      bm_tb_txn read;
      longint start;
      int unsigned misses = 0;
      bit clean_node;
      bit seen_oldest;
      bit sampling;
      bit node_at_start = on_chip_any(node);
      int unsigned dirty_left;

      // N1 back on chip, clean, through the verify walk of a sibling read
      clean_node_set(node, pages);
      dirty_left = dirty_ways(node);
      send(read_line(cfg.page_line(sibling, 9), any_id()));
      env.wait_idle();
      env.wait_engine_quiet(200);
      clean_node = on_chip_any(node) && !on_chip_dirty(node) && !on_chip_any(block);
      start = env.cycle;
      seen_oldest = 0;
      sampling = 1;
      fork
        begin
          read = read_line(cfg.page_line(page, 0), any_id());
          send(read, 32);
        end
        foreach (pages[i]) begin
          send(write_line(mac_push_line(pages[i], node), any_id()), 32);
          misses++;
        end
        while (sampling) begin
          int r;
          string first;
          env.wait_cycles(1);
          r = waiting_requester(block, 0);
          if (r >= 0 && older_waiting(r, first) == 0) seen_oldest = 1;
          if (first_read_since(block, start) >= 0) sampling = 0;
          if (env.cycle > start + 20_000) sampling = 0;
        end
      join
      env.wait_idle();
      env.wait_engine_quiet(200);
      if (clean_node && seen_oldest) rounds_reached++;
      if (first_read_since(block, start) < 0) no_walk++;
      else if (first_read_since(block, start) - start > bound) late++;
      $display(
          "%s round %0d: N1 on chip at the start %0d, %0d dirty ways in its set, N1 clean on chip %0d, read's verify request the oldest waiting %0d, block read %0d, %0d MAC writes into N1's set",
          name, round, node_at_start, dirty_left, clean_node, seen_oldest,
          first_read_since(block, start) >= 0, misses);
      if (round == 3) begin
        push_out(cfg.pages() - cfg.pages() / 4 + 64'(700 * (round / 4 + 1)));
        warm_pages(pages, node);
      end
    end
    env.check(rounds_reached >= 4, {name, ", case"}, $sformatf(
              "N1 clean on chip, the block off chip and the read's request the oldest waiting in %0d of 8 rounds",
              rounds_reached));
    evict_watch_on = 0;
    env.check(no_walk == 0, {name, ", walks happen"}, $sformatf(
              "%0d rounds without a read of the block", no_walk));
    env.check(late == 0, {name, ", walks within bound"}, $sformatf(
              "%0d rounds with the block read more than %0d cycles after the read was sent", late,
              bound));
    read_all(lines);
    quiet_check(name);
    check_no_fault(name);
  endtask

  // Three requests under one off-chip level-1 node N1 arrive in turn while a fourth walk holds
  // N1: the verify walk of a read of page 0, whose N1 read the memory holds. In round 0 the three
  // are reads of siblings whose counter blocks are off chip, in round 1 dirty sibling counter
  // blocks that leave the cache.
  task tree_progress_three_requests();
    string name = "tree_progress_three_requests";
    int unsigned hold = 6000;
    line_t lines[$];
    env.protect();
    set_tree_limit(name, hold, 0);
    for (int round = 0; round < 2; round++) begin
      longint unsigned family = family_at(cfg.pages() / 8 + 64'(8 * (257 + 50 * round)));
      line_t node = cfg.path_line(1, family);
      longint start;
      longint node_read;
      longint done[3];
      bit left;
      bit held = 0;
      bit ready = 1;
      int unsigned arrivals;
      lines.delete();
      family_lines(lines, family, 8, 1);
      write_all(lines, 32);
      push_out(cfg.pages() - cfg.pages() / 4 + 64'(900 * round));
      if (round == 1) begin
        for (int p = 1; p <= 3; p++) send(write_line(cfg.page_line(family + 64'(p), 2), any_id()));
        env.wait_idle();
        push_by_blocks(node, 12, left);
        env.wait_idle();
        env.wait_engine_quiet(300);
        for (int p = 1; p <= 3; p++) if (!on_chip_dirty(cfg.path_line(0, family + 64'(p)))) ready = 0;
      end
      ready = ready && !on_chip_any(node) && !on_chip_any(cfg.path_line(0, family));
      env.mem.line_read_extra[node] = hold;
      start = env.cycle;
      send(read_line(cfg.page_line(family, 1), any_id()), 32);
      arrivals = 0;
      for (int p = 1; p <= 3; p++) begin
        env.wait_cycles(150);
        if (round == 0) send(read_line(cfg.page_line(family + 64'(p), 2), any_id()), 32);
        else push_by_blocks(cfg.path_line(0, family + 64'(p)), 12, left);
        env.wait_cycles(5);
        if (read_out(node)) arrivals++;
      end
      node_read = first_read_since(node, start);
      held = node_read >= 0 && arrivals == 3;
      env.wait_idle();
      env.wait_engine_quiet();
      env.mem.line_read_extra.delete();
      for (int p = 1; p <= 3; p++)
        done[p-1] = round == 0 ? first_read_since(cfg.path_line(0, family + 64'(p)), start) :
            first_write_since(cfg.path_line(0, family + 64'(p)), start);
      $display(
          "%s round %0d: N1 read at %0d, held while the others arrived %0d, siblings at %0d %0d %0d",
          name, round, node_read, held, done[0], done[1], done[2]);
      env.check(ready && held, $sformatf("%s round %0d, fourth walk holds N1", name, round),
                $sformatf("set-up %0d, N1 read at %0d, outstanding at %0d of 3 arrivals", ready,
                          node_read, arrivals));
      env.check(done[0] > 0 && done[1] > 0 && done[2] > 0, $sformatf(
                "%s round %0d, all three walk", name, round), $sformatf(
                "%0d %0d %0d", done[0], done[1], done[2]));
      quiet_check($sformatf("%s round %0d", name, round));
    end
    check_no_fault(name);
  endtask

  // Pages from next_page on whose MAC line of data line 8k falls in the set of sibling k's counter
  // block for every k, with their own counter blocks outside the sets to keep
  function void mac_row_pages(ref longint unsigned pages[$], input longint unsigned family,
                              input int count, input line_t keep[$],
                              ref longint unsigned next_page);
    pages.delete();
    for (int tries = 0; tries < 100_000 && pages.size() < count; tries++) begin
      longint unsigned page = next_page++;
      bit fits = !in_sets(cfg.path_line(0, page), keep);
      for (int k = 0; k < 8 && fits; k++)
        if (set_of(cfg.mac_line(cfg.page_line(page, 8 * k)))
            != set_of(cfg.path_line(0, family + 64'(k))))
          fits = 0;
      if (fits) pages.push_back(page);
    end
  endfunction

  // Full writes of slot k of the row pages, one at a time, until sibling k's counter block has
  // left the chip. The row pages' counter blocks are on chip, so each write misses only on its
  // MAC line and needs no walk. The MAC-line reads are held until the sibling has left, so that
  // every fill keeps its way and the next one must take another.
  task push_by_macs(longint unsigned family, int k, longint unsigned rows[$], output bit left);
    line_t block = cfg.path_line(0, family + 64'(k));
    line_t held[$];
    left = !on_chip_any(block);
    foreach (rows[w]) begin
      line_t line = cfg.page_line(rows[w], 8 * k + 1 + w % 7);
      line_t mac = cfg.mac_line(line);
      int unsigned waited = 0;
      if (left) break;
      if (on_chip_any(mac)) continue;
      env.mem.hold_r_line[mac] = 1;
      held.push_back(mac);
      send(write_line(line, any_id()), 32);
      while (waited++ < 300 && on_chip_any(block) && !read_out(mac)) env.wait_cycles(1);
      env.wait_cycles(20);
      left = !on_chip_any(block);
    end
    foreach (held[i]) env.mem.hold_r_line.delete(held[i]);
  endtask

  // Eight dirty sibling counter blocks fill the eviction buffer while the B of the first walk's
  // level-1 node write is held, and more misses with dirty victims queue behind them. The buffer
  // must be seen full with seven siblings or more in it. The hold ends once all eight have been
  // seen there together, or after 20,000 cycles.
  //
  // The first sibling that leaves waits for no walk, but every later one does, and once one waits
  // the reservation lets only three more walks start. The counter-block misses of far writes then
  // stop, and their dirty blocks take the entries, before every sibling is out. We therefore push
  // the siblings with held MAC-line misses of row pages whose counter blocks stay on chip, which
  // need no walk, and take N1 off chip first, so that the first walk rebuilds it and writes it.
  task tree_progress_full_buffer();
    string name = "tree_progress_full_buffer";
    longint unsigned family = family_at(cfg.pages() / 8 + 64'(8 * 333));
    line_t node = cfg.path_line(1, family);
    line_t lines[$];
    line_t keep[$];
    longint unsigned rows[$];
    longint unsigned next_page = 0;
    int unsigned most = 0;
    int unsigned full = 0;
    int unsigned waited = 0;
    int unsigned siblings_dirty = 0;
    int unsigned rows_on_chip = 0;
    env.protect();
    set_tree_limit(name, 0, 20_000);
    family_lines(lines, family, 8, 2);
    keep.push_back(node);
    for (int p = 0; p < 8; p++) keep.push_back(cfg.path_line(0, family + 64'(p)));
    foreach (lines[i]) keep.push_back(cfg.mac_line(lines[i]));

    // Row pages' counter blocks on chip, each bringing one MAC line into one sibling's set
    mac_row_pages(rows, family, 8, keep, next_page);
    foreach (rows[w]) send(write_line(cfg.page_line(rows[w], 8 * (w % 8)), any_id()), 32);
    env.wait_idle();
    write_all(lines, 32);

    // N1 off chip by clean reads into its set
    for (int round = 0; round < 4 && on_chip_any(node); round++) begin
      line_t taken[$];
      taken = keep;
      foreach (rows[w]) taken.push_back(cfg.path_line(0, rows[w]));
      for (int k = 0; k < 4; k++) begin
        line_t line = set_reader(node, taken, family - family % 64 - 64, next_page);
        send(read_line(line, any_id()), 32);
      end
      env.wait_idle();
    end
    env.wait_engine_quiet();
    for (int p = 0; p < 8; p++)
      if (on_chip_dirty(cfg.path_line(0, family + 64'(p)))) siblings_dirty++;
    foreach (rows[w]) if (on_chip_any(cfg.path_line(0, rows[w]))) rows_on_chip++;
    $display(
        "%s: N1 on chip %0d, %0d of 8 siblings dirty on chip, %0d of %0d row pages' counter blocks on chip",
        name, on_chip_any(node), siblings_dirty, rows_on_chip, rows.size());

    env.mem.hold_b_line[node] = 1;
    fork
      begin
        for (int p = 0; p < 8; p++) begin
          bit left;
          push_by_macs(family, p, rows, left);
          if (!left) push_by_blocks(cfg.path_line(0, family + 64'(p)), 12, left);
        end
        pressure(cfg.pages() / 2 + 64'(37), 200);
      end
      begin
        while (most < 8 && waited++ < 20_000) begin
          int unsigned count = 0;
          env.wait_cycles(1);
          for (int p = 0; p < 8; p++) if (tree_view.in_evict(cfg.path_line(0, family + 64'(p))))
            count++;
          if (count > most) most = count;
          if (count >= 7 && busy_entries() == SPEC_EVICT_ENTRIES) full++;
        end
        env.mem.hold_b_line.delete();
      end
    join
    env.wait_idle();
    $display(
        "%s: up to %0d sibling counter blocks in the eviction buffer at once, full with seven or more in %0d cycles",
        name, most, full);
    env.check(full > 0, {name, ", buffer full of siblings"}, $sformatf(
              "at most %0d of 8 siblings at once, %0d cycles full with seven or more", most, full));
    quiet_check({name, ", after the walks"});
    lines.shuffle();
    read_all(lines);
    quiet_check({name, ", after the reads"});
    check_no_fault(name);
  endtask
