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

  // Update walks keep eight or more node writes waiting for their Bs when fail_i rises. Engine
  // writes with an AW or W transfer after the first fail cycle are counted against the limit.
  task tree_wb_fail_mid_update();
    line_t lines[$];
    longint unsigned families[$];
    line_t plain_lines[$];
    line_t region_lines[$];
    int unsigned tree_peak = 0;
    int unsigned waited = 0;
    int unsigned after;
    int unsigned moved = 0;
    int unsigned late_w = 0;
    bit sending = 1;
    longint raise_cycle;
    string name = "tree_wb_fail_mid_update";
    for (int j = 0; j < 2; j++) plain_lines.push_back(pass_line(50 + j));
    env.protect();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
    spread_families(lines, families, 24, 1);
    write_all(lines, 32);
    foreach (families[f]) env.mem.line_write_extra[cfg.path_line(1, families[f])] = 6000;
    env.mem.engine_write_extra = 300;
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
    for (int j = 0; j < 4; j++) region_lines.push_back(lines[j]);
    check_fail_service(name, region_lines, plain_lines);
    env.keys.vif.fail = 0;
    leave_fail(name);
    env.sb.fail_possible = 0;
  endtask

  // Reset with the master and the memory while update walks write nodes, an access in the first
  // cycle after it, then a new session under fresh keys in which the region reads as zero
  task tree_wb_reset_mid_update();
    line_t lines[$];
    longint unsigned families[$];
    line_t plain_lines[$];
    for (int j = 0; j < 2; j++) plain_lines.push_back(pass_line(70 + j));
    spread_families(lines, families, 16, 1);
    for (int round = 0; round < 2; round++) begin
      int unsigned waited = 0;
      int unsigned tree_at_reset;
      env.protect();
      write_all(lines, 32);
      foreach (families[f]) env.mem.line_write_extra[cfg.path_line(1, families[f])] = 1500;
      random_traffic(200, lines, 85, 32, 0);
      pressure(cfg.pages() / 48 + 64'(round * 500), 300);
      while (env.mem.tree_writes_out < 4 && waited < 20_000 && env.sb.outstanding() > 0) begin
        env.wait_cycles(1);
        waited++;
      end
      tree_at_reset = env.mem.tree_writes_out;
      $display(
          "tree_wb_reset_mid_update round %0d: %0d tree writes and %0d requests outstanding at reset, cycle %0d, time %0t",
          round, tree_at_reset, env.sb.outstanding(), env.cycle, $time);
      env.check(tree_at_reset >= 1, "node writes outstanding at reset", $sformatf(
                "%0d after %0d cycles", tree_at_reset, waited));
      env.apply_reset($urandom_range(8, 1));
      env.mem.line_write_extra.delete();

      // An access in the first cycle after reset
      env.master.send(read_line(plain_lines[0], 1));
      env.master.send(write_line(plain_lines[1], 2));
      env.wait_idle();
      check_no_fault("tree_wb_reset_mid_update after reset");

      // New session reads zeros
      env.protect();
      lines.shuffle();
      read_all(lines);
      check_no_fault("tree_wb_reset_mid_update new session");
      env.disable_protection();
    end
    env.protect();
    write_all(lines, 32);
    read_all(lines);
  endtask

  // Protocol-model counterexamples. P is the level-1 node over pages 0 and 1 and P2 the node
  // above it. The cache is small and the memory holds chosen reads and writes long, so that the
  // sequences of the model can happen. Each test prints how often its sequence was seen.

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

  // A line valid on chip and in the eviction buffer at once, sampled every cycle stop_cycle stop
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

  // Full writes to pages 0 and 1 with P and P2 off chip and their reads held, so that the fill
  // of page 0 waits on them, while the counter block of page 1 is pushed out by MAC fills
  task tree_wb_model_claims();
    line_t node = cfg.path_line(1, 0);
    line_t upper = cfg.path_line(2, 0);
    line_t block = cfg.path_line(0, 1);
    longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    line_t lines[$];
    line_t watched[$];
    bit stop = 0;
    bit dirty;
    int unsigned rounds = 0;
    env.protect();
    lines.push_back(cfg.page_line(0, 0));
    lines.push_back(cfg.page_line(1, 0));
    watched = '{node, upper};
    two_owners = 0;
    sequence_seen = 0;
    fork
      watch_owner(watched, stop);
      for (int round = 0; round < 4; round++) begin
        bit block_on_chip;
        bit node_on_chip;
        bit upper_on_chip;
        write_all(lines);
        push_out(thrash + 64'(1200 * round));

        // Page 1's counter block back on chip, then P and P2 pushed out of their sets
        read_all(lines[1:1]);
        for (int k = 0; k < 8; k++) begin
          set_write(node, cfg.pages() / 2, 8 * round + k);
          set_write(upper, cfg.pages() / 2 + 64'(4096), 8 * round + k);
        end
        env.wait_idle();
        env.wait_engine_quiet(50);
        block_on_chip = on_chip(block, dirty);
        node_on_chip  = on_chip(node, dirty);
        upper_on_chip = on_chip(upper, dirty);
        $display("tree_wb_model_claims round %0d: block 1 on chip %0d, P %0d, P2 %0d", round,
                 block_on_chip, node_on_chip, upper_on_chip);
        if (node_on_chip || upper_on_chip) continue;
        rounds++;
        env.mem.line_read_extra[node] = 1500;
        env.mem.line_read_extra[upper] = 1500;
        send(write_line(lines[0], any_id()));
        env.wait_cycles(20);
        send(write_line(lines[1], any_id()));
        fork
          set_pressure(block, 64'(200 + 100 * round), 60);
          begin
            longint stop_cycle = env.cycle + 3000;
            while (env.cycle < stop_cycle) begin
              env.wait_cycles(1);
              if ((read_out(node) || read_out(upper)) &&
                  (env.mem.write_out(block) || tree_view != null && tree_view.in_evict(block)))
                sequence_seen++;
            end
          end
        join
        env.wait_idle();
        env.mem.line_read_extra.delete();
        read_all(lines);
        quiet_check($sformatf("round %0d", round));
      end
      stop = 1;
    join
    $display(
        "tree_wb_model_claims: %0d rounds with P and P2 off chip, page 1's block leaving while P or P2 was being read in %0d samples",
        rounds, sequence_seen);
    env.check(rounds > 0 && sequence_seen > 0, "sequence reached", $sformatf(
              "%0d rounds, %0d samples", rounds, sequence_seen));
    env.check(two_owners == 0, "one owner", $sformatf("%0d samples with two", two_owners));
    read_all(lines);
    check_no_fault("tree_wb_model_claims");
  endtask

  // A write to line 0 patched into P on chip, then P pushed out dirty with its write held while
  // reads of page 0 fill the counter block again
  task tree_wb_model_outstanding();
    line_t node = cfg.path_line(1, 0);
    line_t block = cfg.path_line(0, 0);
    line_t lines[$];
    line_t watched[$];
    longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    bit stop = 0;
    bit dirty;
    int unsigned patched = 0;
    env.protect();
    lines.push_back(cfg.page_line(0, 0));
    lines.push_back(cfg.page_line(0, 1));
    watched = '{node, block};
    two_owners = 0;
    sequence_seen = 0;
    fork
      watch_owner(watched, stop);
      for (int round = 0; round < 3; round++) begin
        bit node_on_chip;
        bit node_dirty;
        bit block_on_chip;
        // A cache of clean lines, so that the fill of page 0 can keep P
        write_all(lines);
        push_out(thrash + 64'(1200 * round));
        write_all(lines);

        // Counter block out, its entry patched into P
        for (int k = 0; k < 8; k++) set_write(block, cfg.pages() / 2, 8 * round + k);
        env.wait_idle();
        env.wait_engine_quiet(50);
        node_on_chip  = on_chip(node, node_dirty);
        block_on_chip = on_chip(block, dirty);
        $display("tree_wb_model_outstanding round %0d: P on chip %0d dirty %0d, block on chip %0d",
                 round, node_on_chip, node_dirty, block_on_chip);
        if (!node_on_chip || !node_dirty || block_on_chip) continue;
        patched++;

        // P out dirty, its write held, while page 0 is read
        env.mem.line_write_extra[node] = 1200;
        fork
          for (int k = 0; k < 8; k++) set_write(node, cfg.pages() / 2 + 64'(4096), 8 * round + k);
          for (int k = 0; k < 12; k++) begin
            send(read_line(lines[k % 2], any_id()));
            env.wait_cycles(40);
          end
          begin
            longint stop_cycle = env.cycle + 2500;
            while (env.cycle < stop_cycle) begin
              env.wait_cycles(1);
              if ((env.mem.write_out(node) || tree_view != null && tree_view.in_evict(node)) &&
                  read_out(block))
                sequence_seen++;
            end
          end
        join
        env.wait_idle();
        env.mem.line_write_extra.delete();
        read_all(lines);
        quiet_check($sformatf("round %0d", round));
      end
      stop = 1;
    join
    $display(
        "tree_wb_model_outstanding: %0d rounds with P dirty on chip, a fill of page 0 outstanding while P was leaving in %0d samples",
        patched, sequence_seen);
    env.check(patched > 0, "P patched on chip", $sformatf("%0d rounds", patched));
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

  // A write to page 1 whose counter fill keeps P on chip, then the counter block pushed out by
  // MAC fills while other fills land in P's set. With lookup set, reads of pages whose counter
  // blocks fall in P's set are sent once the block is in the eviction buffer, between its walk's
  // probes and its patch.
  task model_reprobe(string name, bit lookup);
    line_t node = cfg.path_line(1, 0);
    line_t block = cfg.path_line(0, 1);
    longint unsigned thrash = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    line_t lines[$];
    line_t watched[$];
    bit stop = 0;
    int unsigned clean_parent = 0;
    int unsigned dropped = 0;
    env.protect();
    lines.push_back(cfg.page_line(1, 0));
    lines.push_back(cfg.page_line(0, 5));
    watched = '{node, block};
    two_owners = 0;
    write_all(lines);
    push_out(thrash);
    fork
      watch_owner(watched, stop);
      for (int round = 0; round < 6; round++) begin
        bit seen_clean = 0;
        bit sent = 0;
        longint stop_cycle;
        send(write_line(lines[0], any_id()));
        env.wait_idle();
        env.mem.line_write_extra[block] = 600;
        fork
          set_pressure(block, 64'(300 + 80 * round), 60);
          if (!lookup) for (int k = 0; k < 6; k++) set_write(node, cfg.pages() / 2, 6 * round + k);
          begin
            stop_cycle = env.cycle + 4000;
            while (env.cycle < stop_cycle) begin
              bit dirty;
              bit parent_on_chip;
              env.wait_cycles(1);
              if (tree_view == null || !tree_view.in_evict(block)) continue;
              parent_on_chip = on_chip(node, dirty);
              if (parent_on_chip && !dirty) seen_clean = 1;
              if (seen_clean && !parent_on_chip) dropped++;
              if (lookup && !sent) begin
                sent = 1;
                for (int k = 0; k < 6; k++) set_write(node, cfg.pages() / 2, 6 * round + k);
              end
            end
          end
        join
        clean_parent += seen_clean;
        env.wait_idle();
        env.mem.line_write_extra.delete();
        read_all(lines);
        quiet_check($sformatf("round %0d", round));
      end
      stop = 1;
    join
    $display(
        "%s: P clean on chip while the block waited in the eviction buffer in %0d of 6 rounds, P gone before the block left in %0d samples",
        name, clean_parent, dropped);
    env.check(clean_parent > 0, "sequence reached", $sformatf(
              "%0d rounds, %0d samples with P dropped", clean_parent, dropped));
    env.check(two_owners == 0, "one owner", $sformatf("%0d samples with two", two_owners));
    push_out(thrash + 2000);
    read_all(lines);
    quiet_check("after the reads");
    check_no_fault(name);
  endtask

  task tree_wb_model_reprobe();
    model_reprobe("tree_wb_model_reprobe", 0);
  endtask

  task tree_wb_model_pin();
    model_reprobe("tree_wb_model_pin", 1);
  endtask
