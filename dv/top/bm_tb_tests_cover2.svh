// Tests of rare memory-port and engine-sharing states, members of bm_tb_tests

// Reads accepted while a metadata fill sits on m_axi with ARREADY low wait behind that fill.
// fail_i then comes before ARREADY returns, so the reads were never offered downstream and must
// be answered SLVERR without a memory access. The fill keeps its AR until the handshake.
task fail_read_behind_fill();
  int unsigned delays[$] = '{0, 4, 16, 64};
  int unsigned reached = 0;
  line_t lines[$];
  footprint(lines, 1, 8, 1, 350);

  foreach (delays[round]) begin
    string name = $sformatf("fail_read_behind_fill round %0d", round);
    line_t fresh = page_line(360 + round, 0);
    bm_tb_txn writer;
    bm_tb_txn readers[$];
    longint raise_cycle;
    longint fail_cycle;
    bit fill_shown = 0;
    bit fill_at_fail = 0;
    int unsigned data_offers = 0;
    int unsigned reads_refused = 0;
    int unsigned reads_late = 0;
    int unsigned accepted = 0;
    longint base;
    longint waited = -1;
    bit write_refused = 0;
    bm_tb_req write_req = null;

    env.protect();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
    write_all(lines);
    env.wait_memory_quiet();
    env.sb.fail_possible = 1;
    env.sb.keep_log = 1;
    env.sb.accepted_log.delete();
    port_clear();
    fork
      port_watch();
    join_none

    // A full write to a line never written reads its MAC line from memory, and with ARREADY low
    // that engine read stays on m_axi
    env.mem.ready_percent = 0;
    writer = write_line(fresh, 6'd1);
    env.master.send(writer);
    for (int k = 0; k < 2000 && !fill_shown; k++) begin
      env.wait_cycles(1);
      fill_shown = env.dn.arvalid && env.dn.arid[7];
    end
    env.check(fill_shown, {name, ", fill on m_axi"}, "engine read offered with ARREADY low");

    // Warm reads behind it, each with an ID of its own
    foreach (lines[i]) begin
      readers.push_back(read_line(lines[i], 6'(8 + i)));
      env.master.send(readers[i]);
    end
    for (int k = 0; k < 2000 && accepted < readers.size(); k++) begin
      env.wait_cycles(1);
      accepted = 0;
      foreach (readers[i]) if (readers[i].ar_done) accepted++;
    end
    env.wait_cycles(delays[round]);

    raise_cycle = env.cycle;
    env.keys.vif.fail = 1;
    fail_cycle = raise_cycle + 1 + longint'(FAIL_INPUT_DELAY);
    while (env.cycle < fail_cycle) env.wait_cycles(1);
    fill_at_fail = env.dn.arvalid && env.dn.arid[7];
    fork
      begin
        env.wait_cycles(8);
        env.mem.ready_percent = 100;
      end
    join_none
    watch_fail(20_000);
    env.wait_idle();
    env.wait_memory_quiet();
    port_watching   = 0;
    env.sb.keep_log = 0;
    $display(
        "%s: %0d reads accepted, fail_i raised %0d cycles later at cycle %0d, fill on m_axi at the first fail cycle %0d",
        name, accepted, delays[round], raise_cycle, fill_at_fail);
    env.check(fail_irq_seen >= 0 && fail_irq_seen - raise_cycle <= 8, {name, ", fail interrupt"},
              $sformatf(
              "fail_i raised at cycle %0d, interrupt seen at %0d", raise_cycle, fail_irq_seen));

    // Nothing of the round's data traffic reached m_axi
    foreach (port_offer_cycle[k]) if (port_data_offer(k)) data_offers++;
    env.check(data_offers == 0, {name, ", no data offered"}, $sformatf(
              "%0d region data reads and writes offered downstream", data_offers));

    // Every read refused, the write too, its B within the bound
    foreach (env.sb.accepted_log[i]) begin
      bm_tb_req q = env.sb.accepted_log[i];
      if (q.write) begin
        write_req = q;
        continue;
      end
      if (q.resp == RESP_SLVERR && q.done_cycle > 0) reads_refused++;
      if (q.accept_cycle > fail_cycle) reads_late++;
    end
    env.check(reads_refused == readers.size() && reads_late == 0, {name, ", reads refused"},
              $sformatf(
              "%0d of %0d reads answered SLVERR, %0d accepted after the first fail cycle",
              reads_refused,
              readers.size(),
              reads_late
              ));
    if (write_req != null && write_req.done_cycle > 0) begin
      base = port_b_base(write_req, fail_cycle);
      waited = port_bready_between(base, write_req.done_cycle);
      write_refused = write_req.resp == RESP_SLVERR && waited >= 0
          && waited <= longint'(FAIL_B_LIMIT);
    end
    env.check(write_refused, {name, ", write refused"}, $sformatf(
              "write %s, B %0d BREADY-high cycles after the bound's start",
              write_req == null ? "not logged" : write_req.describe(),
              waited
              ));

    if (fill_at_fail && accepted == readers.size() && delays[round] > 0) reached++;
    check_fail_status(name);
    expect_fault_at(name, FAULT_FAIL_INPUT, '0, 1);
    env.keys.vif.fail = 0;
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
    leave_fail(name);
  end
  env.check(reached == delays.size() - 1, "fail_read_behind_fill, case reached", $sformatf(
            "%0d of %0d rounds with a delay had every read accepted and the fill on m_axi at the first fail cycle",
            reached,
            delays.size() - 1
            ));
endtask

// Engine address handshakes on m_axi, sampled in the middle of every cycle: the cycles of the
// tree engine's and, by page, the first and last of the sequencer's
bit share_watching;
longint share_tree_cycles[$];
longint share_seq_first[longint];
longint share_seq_last[longint];

task share_watch();
  share_watching = 1;
  share_tree_cycles.delete();
  share_seq_first.delete();
  share_seq_last.delete();
  while (share_watching) begin
    bit [ 7:0] ids  [$];
    bit [39:0] addrs[$];
    @(negedge env.up.clk);
    #1;
    if (env.dn.arvalid && env.dn.arready) begin
      ids.push_back(env.dn.arid);
      addrs.push_back(env.dn.araddr);
    end
    if (env.dn.awvalid && env.dn.awready) begin
      ids.push_back(env.dn.awid);
      addrs.push_back(env.dn.awaddr);
    end
    foreach (ids[k]) begin
      longint page = longint'(line_of(addrs[k]) / 64);
      if (!ids[k][7]) continue;
      if (ids[k][6:4] == 3'd1) share_tree_cycles.push_back(env.cycle);
      if (ids[k][6:4] == 3'd2) begin
        if (!share_seq_first.exists(page)) share_seq_first[page] = env.cycle;
        share_seq_last[page] = env.cycle;
      end
    end
  end
endtask

task overflow_write(line_t line);
  send(write_line(line, any_id()), 64);
endtask

// Re-encryptions of six pages under two kinds of traffic. For the first four, full-line reads
// and writes at random over the whole region keep the tree engine walking, so that the
// sequencer's new tags, the tracker's write tags and the tree engine's node tags compete for the
// MAC engine's generation port. For the other two, reads of lines whose metadata is on chip
// stream in beside the sequencer's line checks.
task share_contention();
  string name = "share_contention";
  int pages[$] = '{90, 91, 92, 93, 94, 95};
  int unsigned region_pages = 4;
  int none[$];
  int unsigned count = 1000;
  line_t written[$];
  line_t warm[$];
  line_t hot[$];
  line_t blocks[$];
  int unsigned overlapped = 0;
  string detail = "";
  bit gone;
  int quarter;
  set_tree_limit(name);
  reenc_protect();

  // Every line of the pages, so that the sequencer checks 64 tags a page, and line 4 at
  // minor 127
  foreach (pages[p]) begin
    for (int j = 0; j < 64; j++) written.push_back(page_line(pages[p], j));
    hot.push_back(page_line(pages[p], 4));
    blocks.push_back(cfg.ctr_line(hot[p]));
  end
  footprint(warm, 8, 8, 1, 100);
  quick_memory();
  write_all(written);
  write_all(warm);
  raise_minors(hot, 126);
  foreach (hot[p])
    env.check(counter_of(hot[p]) == {48'd0, 7'd127}, {name, ", minor 127"}, {
              $sformatf("page %0d line 4 under ", pages[p]), counter_text(hot[p])});
  default_latency();

  // The counter blocks go out and come back clean, and an overflow leaves its block unchanged.
  // The scoreboard checks a written-back block against the newest counters of its lines, which a
  // dirty block pushed out during its page's re-encryption does not hold yet.
  refill_flush(blocks, 64'd4096, gone);
  env.check(gone, {name, ", counter blocks flushed"}, "the pages' counter blocks off chip");
  read_all(hot);
  read_all(warm);
  env.wait_memory_quiet();
  foreach (pages[p]) note_page(pages[p]);
  fork
    share_watch();
  join_none

  // Region traffic, three writes to a read, with an overflow early in every quarter
  quarter = int'(count / region_pages);
  for (int i = 0; i < int'(count); i++) begin
    line_t line = cfg.region_line($urandom_range(32'(cfg.region_bytes() / 64) - 1));
    if (i % quarter == quarter / 8) overflow_write(hot[i/quarter]);
    send($urandom_range(3) != 0 ? write_line(line, any_id()) : read_line(line, any_id()), 64);
  end
  env.wait_idle(400_000);

  // Reads of the warm lines, back to back, behind each of the other two overflows. A page
  // takes thousands of cycles to re-encrypt, so the reads fall inside its window.
  env.sb.keep_log = 1;
  env.sb.accepted_log.delete();
  for (int p = int'(region_pages); p < pages.size(); p++) begin
    overflow_write(hot[p]);
    for (int i = 0; i < 400; i++) send(read_line(warm[$urandom_range(warm.size()-1)], any_id()));
    env.wait_idle(400_000);
  end
  env.wait_memory_quiet();
  env.sb.keep_log = 0;

  // Every page re-encrypted once, the first four with tree-engine transfers and the other two
  // with warm reads accepted inside the window of their sequencer's transfers
  share_watching  = 0;
  foreach (pages[p]) begin
    longint page = longint'(page_line(pages[p], 0) / 64);
    int unsigned beside = 0;
    check_rewrites(name, pages[p], 1, none);
    if (!share_seq_first.exists(page)) begin
      detail = {detail, $sformatf(" page %0d: no sequencer transfer;", pages[p])};
      continue;
    end
    if (p < int'(region_pages)) begin
      foreach (share_tree_cycles[i])
      if (share_tree_cycles[i] >= share_seq_first[page] && share_tree_cycles[i] <= share_seq_last[page])
        beside++;
    end else begin
      foreach (env.sb.accepted_log[i])
      if (!env.sb.accepted_log[i].write && env.sb.accepted_log[i].accept_cycle >= share_seq_first[page]
          && env.sb.accepted_log[i].accept_cycle <= share_seq_last[page])
        beside++;
    end
    detail = {
      detail,
      $sformatf(
          " page %0d: %0d %s in cycles %0d to %0d;",
          pages[p],
          beside,
          p < int'(region_pages) ? "tree-engine transfers" : "warm reads",
          share_seq_first[page],
          share_seq_last[page]
      )
    };
    if (beside > 0) overlapped++;
  end
  $display("%s:%s", name, detail);
  env.check(
      overlapped == pages.size(), {name, ", traffic beside re-encryption"}, $sformatf(
      "%0d of %0d re-encryptions had their traffic inside their window", overlapped, pages.size()));

  read_all(written);
  read_all(warm);
  check_no_fault(name);
  quiet_check({name, " end"});
endtask

// Set of a metadata line in this build, from the low bits of its address as the cache view places it
function longint unsigned meta_set(line_t line);
  return 64'(line) % 64'(tree_view.sets());
endfunction

// A fresh data line whose MAC line falls in the given set, with its counter block outside it,
// searched upward from a MAC line index
function line_t mac_set_line(longint unsigned set, ref longint unsigned group);
  line_t base = cfg.mac_line(cfg.region_line(0));
  forever begin
    line_t mac = base + 34'(group);
    line_t data = cfg.data_line_of_mac(mac, 0);
    group++;
    if (meta_set(mac) == set && meta_set(cfg.ctr_line(data)) != set) return data;
  end
endfunction

// A full write's counter block is on chip and clean while the other ways of its set wait for
// held MAC-line fills. A second write then misses on a MAC line of that set, so its only victim
// is the counter block. Landing between the increment's read and its write, that eviction makes
// the write refetch the block, and the memory answers the refetch SLVERR. The second write is
// sent from 8 cycles before the first to 23 after it, one offset an attempt. Whichever way it
// lands, a write whose block read failed must get SLVERR and a type 3 fault and leave its line
// alone, and a write whose block was not read again must get OKAY.
task ctr_write_refill_error();
  string name = "ctr_write_refill_error";
  int unsigned attempts = 32;
  longint unsigned group = 64'd65536;
  line_t targets[$];
  line_t lines[$];
  line_t flushed[$];
  int unsigned refused = 0;
  int unsigned written = 0;
  int unsigned skipped = 0;
  int unsigned others_wrong = 0;
  bit gone;
  env.protect();

  // Line 2 of every page keeps its minor in word 0, so the increment reads the block once
  for (int k = 0; k < int'(attempts); k++) begin
    line_t target = cfg.page_line(64'(200 + 3 * k), 2);
    targets.push_back(target);
    lines.push_back(target);
    lines.push_back(target ^ 34'd1);
    flushed.push_back(cfg.ctr_line(target));
    flushed.push_back(cfg.mac_line(target));
  end
  write_all(lines);
  refill_flush(flushed, 64'd4096, gone);
  env.check(gone, {name, ", metadata flushed"}, $sformatf(
            "counter blocks and MAC lines of %0d pages off chip", attempts));

  foreach (targets[k]) begin
    string round = $sformatf("%s attempt %0d", name, k);
    int offset = k - 8;
    line_t target = targets[k];
    line_t block = cfg.ctr_line(target);
    line_t mac = cfg.mac_line(target);
    longint unsigned set = meta_set(block);
    line_t fillers[$];
    line_t fill_macs[$];
    bm_tb_req first;
    bit dirty;
    bit held = 1;
    bit block_read;
    bit block_clean;
    bit mac_on_chip;
    line_data_t data;
    longint start;

    if (meta_set(mac) == set) begin
      skipped++;
      continue;
    end

    // Three ways of the set taken by held MAC-line fills
    for (int i = 0; i < 4; i++) begin
      fillers.push_back(mac_set_line(set, group));
      fill_macs.push_back(cfg.mac_line(fillers[i]));
      env.mem.hold_r_line[fill_macs[i]] = 1;
    end
    env.sb.keep_log = 1;
    env.sb.accepted_log.delete();
    start = env.cycle;
    for (int i = 0; i < 3; i++) env.master.send(write_line(fillers[i], 6'(8 + i)));
    for (int waited = 0; waited < 3000; waited++) begin
      held = 1;
      for (int i = 0; i < 3; i++) if (first_fill(fill_macs[i], start) == null) held = 0;
      if (held) break;
      env.wait_cycles(1);
    end

    // Block and MAC line on chip, clean, from a read of the neighbour. The block comes in after
    // the held fills because a clean block that is not the most recently used way would be
    // their victim, and then it sits in the only way of the set that a miss may take.
    send(read_line(target ^ 34'd1, 6'd1));
    refill_settle(3, 3000);
    block_clean = tree_view.get_line(block, dirty, data) && !dirty;
    mac_on_chip = tree_view.get_line(mac, dirty, data);
    if (!held || !block_clean || !mac_on_chip) begin
      $display("%s skipped: fills held %0d, block clean on chip %0d, MAC line on chip %0d", round,
               held, block_clean, mac_on_chip);
      skipped++;
      env.mem.hold_r_line.delete();
      env.wait_idle();
      continue;
    end

    // The write and the miss that pushes its block out
    env.mem.read_inject[block] = RESP_SLVERR;
    env.sb.may_fail[target] = 1;
    if (offset < 0) begin
      env.master.send(write_line(fillers[3], 6'd12));
      env.wait_cycles(-offset);
      env.master.send(write_line(target, 6'd2));
    end else begin
      env.master.send(write_line(target, 6'd2));
      env.wait_cycles(offset);
      env.master.send(write_line(fillers[3], 6'd12));
    end
    env.wait_cycles(400);
    env.mem.hold_r_line.delete();
    env.wait_idle();
    env.wait_memory_quiet();
    env.sb.keep_log = 0;
    env.sb.may_fail.delete();
    block_read = !env.mem.read_inject.exists(block);
    env.mem.read_inject.delete(block);

    first = logged(1, target);
    foreach (fillers[i]) begin
      bm_tb_req q = logged(1, fillers[i]);
      if (q == null || q.resp != RESP_OKAY) others_wrong++;
    end
    if (first == null) begin
      env.check(0, {round, ", write"}, "not accepted");
      continue;
    end
    if (first.resp == RESP_SLVERR) begin
      refused++;
      env.check(block_read, {round, ", refused after the block's read"}, $sformatf(
                "%s, counter block %h read with SLVERR %0d", first.describe(), block, block_read));
      expect_fault({round, ", fault"}, 3, -1);
    end else begin
      written++;
      env.check(!block_read && first.resp == RESP_OKAY, {round, ", written"}, $sformatf(
                "%s, counter block %h read with SLVERR %0d", first.describe(), block, block_read));
    end
  end

  $display(
      "%s: %0d writes refused after their counter block's refetch failed, %0d written, %0d attempts skipped",
      name, refused, written, skipped);
  env.check(others_wrong == 0, {name, ", other writes"}, $sformatf(
            "%0d writes to the MAC lines of the set not answered OKAY", others_wrong));
  env.check(skipped < attempts / 2 && refused > 0, {name, ", case reached"}, $sformatf(
            "%0d of %0d attempts set up, %0d refused", attempts - skipped, attempts, refused));

  // Older data where a write failed, then every line writes and reads again
  read_all(lines);
  write_all(lines);
  read_all(lines);
  check_no_fault(name);
endtask
