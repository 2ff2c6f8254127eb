// Directed and random tests of the top level, selected by +TEST=<name>

int unsigned pad_requests;

class bm_tb_tests;
  bm_tb_env env;
  bm_tb_cfg cfg;
  bm_tb_shape shape;
  int unsigned id_range = 63;

  function new(bm_tb_env environment);
    env   = environment;
    cfg   = env.cfg;
    shape = new();
  endfunction

  // Building blocks

  function bit [5:0] any_id();
    return 6'($urandom_range(id_range));
  endfunction

  function line_t pass_line(int unsigned index);
    return line_of(40'h00_2000_0000) + 34'(index);
  endfunction

  // Lines in groups of up to four neighbours, so that MAC lines carry several tags, spread over pages
  function void footprint(ref line_t lines[$], input int pages, input int per_page,
                          input int stride = 1, input int first_page = 0);
    int group = per_page < 4 ? per_page : 4;
    lines.delete();
    for (int p = 0; p < pages; p++)
    for (int j = 0; j < per_page; j++)
    lines.push_back(
        cfg.region_line(
        64 * (first_page + p * stride) + (j / group) * (64 * group / per_page) + j % group));
  endfunction

  function bm_tb_txn write_line(line_t line, bit [5:0] id);
    bm_tb_txn t = new(1, id, {line, 6'b0});
    t.fill();
    return t;
  endfunction

  function bm_tb_txn read_line(line_t line, bit [5:0] id);
    bm_tb_txn t = new(0, id, {line, 6'b0});
    return t;
  endfunction

  function bm_tb_txn shaped(bit write, line_t line, int unsigned strobe_percent = 100);
    bm_tb_txn t = new(write, any_id());
    if (shape.randomize() == 0) $error("shape randomization failed");
    shape.apply(t, line);
    t.lock  = $urandom_range(19) == 0;
    t.cache = 4'($urandom_range(15));
    t.prot  = 3'($urandom_range(7));
    t.qos   = 4'($urandom_range(15));
    if (write) t.fill(strobe_percent);
    return t;
  endfunction

  task send(bm_tb_txn t, int unsigned depth = 16);
    env.wait_room(depth);
    env.master.send(t);
  endtask

  task random_traffic(int n, line_t lines[$], int write_percent = 50, int unsigned depth = 16,
                      int max_gap = 3);
    for (int i = 0; i < n; i++) begin
      bm_tb_txn t;
      bit write = $urandom_range(99) < write_percent;
      t = shaped(write, lines[$urandom_range(lines.size()-1)], $urandom_range(1) != 0 ? 100 : 70);
      t.gap = $urandom_range(max_gap);
      send(t, depth);
    end
  endtask

  task write_all(line_t lines[$], int unsigned depth = 16);
    foreach (lines[i]) send(write_line(lines[i], any_id()), depth);
    env.wait_idle();
  endtask

  task read_all(line_t lines[$], int unsigned depth = 16);
    foreach (lines[i]) send(read_line(lines[i], any_id()), depth);
    env.wait_idle();
  endtask

  // Full writes to many MAC lines until this one has been written back count more times
  task evict_mac_line(line_t mac, int unsigned count, int first_page);
    int unsigned start = env.mem.writebacks.exists(mac) ? env.mem.writebacks[mac] : 0;
    int page = first_page;
    int rounds = 0;
    while ((env.mem.writebacks.exists(
        mac
    ) ? env.mem.writebacks[mac] : 0) < start + count && rounds < 8) begin
      for (int i = 0; i < 512; i++)
      send(write_line(cfg.region_line(64 * page + 8 * (i % 8) + 64 * 64 * (i / 8)), any_id()));
      page++;
      env.wait_idle();
      env.wait_memory_quiet();
      rounds++;
    end
    env.check((env.mem.writebacks.exists(mac) ? env.mem.writebacks[mac] : 0) >= start + count,
              "eviction", $sformatf("MAC line %h written back", mac));
  endtask

  function string spread(int values[$]);
    int p50 = env.sb.percentile(values, 50);
    int p99 = env.sb.percentile(values, 99);
    int worst = env.sb.percentile(values, 100);
    return $sformatf("p50 %0d p99 %0d max %0d cycles", p50, p99, worst);
  endfunction

  task latency_report(string name, int limit, int unsigned minimum_hits);
    int p99 = env.sb.percentile(env.sb.latency_hit, 99);
    $display("%s: %0d reads with counter hit, added latency %s", name, env.sb.latency_hit.size(),
             spread(env.sb.latency_hit));
    if (env.sb.latency_miss.size() == 0) $display("%s: no read needed a metadata fetch", name);
    else
      $display(
          "%s: %0d reads with a metadata fetch, added latency %s",
          name,
          env.sb.latency_miss.size(),
          spread(
              env.sb.latency_miss
          )
      );
    env.check(env.sb.latency_hit.size() >= minimum_hits, {name, " sample"}, $sformatf(
              "%0d of at least %0d reads measured with a counter hit",
              env.sb.latency_hit.size(),
              minimum_hits
              ));
    env.check(p99 >= 0 && p99 <= limit, {name, " p99"}, $sformatf(
              "%0d cycles, target at most %0d", p99, limit));
  endtask

  // Tests

  task smoke();
    bit [31:0] id;
    line_t plain_line = pass_line(3);
    line_t prot_line = cfg.region_line(5);

    env.apb.read_ok(REG_ID, id);
    env.check(id == ID_VALUE, "ID register", $sformatf("%h", id));
    send(write_line(plain_line, 1));
    send(write_line(prot_line, 3));
    env.wait_idle();
    send(read_line(plain_line, 2));
    send(read_line(prot_line, 3));
    env.wait_idle();

    // Refused enable, then an enable that raises the interrupt
    env.configure();
    env.refused_enable();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h8);
    env.load_keys();
    env.sb.key_enc = env.keys.enc;
    env.sb.key_mac = env.keys.mac;
    env.sb.engine_allowed = 1;
    env.apb.write_ok(REG_CTRL, 32'h0);
    env.sb.request_mode(MODE_PROTECTED, env.cycle);
    env.wait_mode(2'd1);
    env.wait_cycles(2);
    env.check(env.keys.vif.irq == 1, "interrupt", "raised by MODE_DONE");
    env.take_event(3, "MODE_DONE");
    env.wait_cycles(2);
    env.check(env.keys.vif.irq == 0, "interrupt", "cleared with EVENTS");
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
    send(write_line(prot_line, 4));
    send(read_line(prot_line, 5));
    env.wait_idle();
    send(read_line(prot_line, 6));
    env.wait_idle();
    env.check(env.sb.seed_checks == 1, "ciphertext", "one protected line written under a new seed");
    env.check(env.sb.data_checks == 16, "read back", $sformatf(
              "%0d of 16 beats compared", env.sb.data_checks));
  endtask

  task bursts();
    line_t lines[$];
    env.protect();
    footprint(lines, 2, 8);

    // Every WRAP and narrow size once, read back whole
    for (int size = 0; size <= 4; size++)
      for (int beats = 2; beats <= 16; beats *= 2) begin
        bm_tb_txn t;
        if ((beats << size) > 64) continue;
        t = new(
            1,
            any_id(),
            {lines[0], 6'b0} + 40'($urandom_range(
                63
            ) & ~((1 << size) - 1)),
            8'(beats - 1),
            3'(size),
            BURST_WRAP
        );
        t.fill();
        send(t);
        send(read_line(lines[0], any_id()));
        t = new(
            0,
            any_id(),
            {lines[1], 6'b0} + 40'($urandom_range(
                63
            ) & ~((1 << size) - 1)),
            8'(beats - 1),
            3'(size),
            BURST_WRAP
        );
        send(t);
      end
    for (int size = 0; size < 4; size++)
      for (int offset = 0; offset < 64; offset += 1 << size) begin
        bm_tb_txn t = new(1, any_id(), {lines[2+size], 6'b0} + 40'(offset), 0, 3'(size));
        t.fill();
        send(t);
        t = new(0, any_id(), {lines[8+size], 6'b0} + 40'(offset), 0, 3'(size));
        send(t);
      end
    for (int size = 0; size < 4; size++) send(read_line(lines[2+size], any_id()));
    env.wait_idle();

    // Random shapes and strobes
    random_traffic(600, lines, 50);
    read_all(lines);
  endtask

  task passthrough();
    line_t plain_lines[$];
    line_t prot_lines[$];
    line_t meta[$];
    for (int i = 0; i < 24; i++) plain_lines.push_back(pass_line(i * 5));
    footprint(prot_lines, 2, 8);
    for (int i = 0; i < 8; i++) meta.push_back(line_of(cfg.meta_base) + 34'(i));

    // Pass-through beside protected traffic
    env.protect();
    random_traffic(300, plain_lines, 50);
    random_traffic(200, prot_lines, 50);
    read_all(plain_lines);
    env.wait_idle();

    // Bypass shows the ciphertext and the metadata as they are in memory
    env.disable_protection();
    read_all(prot_lines);
    read_all(meta);
    random_traffic(200, prot_lines, 50);
    random_traffic(100, meta, 50);
    random_traffic(100, plain_lines, 50);
    env.wait_idle();

    // A new session starts from zero
    env.load_keys();
    env.enable_protection();
    read_all(prot_lines);
    random_traffic(200, prot_lines, 50);
    read_all(prot_lines);
  endtask

  task burst_errors();
    line_t prot_lines[$];
    line_t plain_lines[$];
    line_t meta[$];
    int unsigned count_before;
    env.protect();
    footprint(prot_lines, 2, 8);
    for (int i = 0; i < 8; i++) plain_lines.push_back(pass_line(i));
    meta.push_back(line_of(cfg.meta_base));
    meta.push_back(cfg.mac_line(prot_lines[0]));
    meta.push_back(cfg.ctr_line(prot_lines[0]));
    meta.push_back(line_of(cfg.meta_base + 40'(cfg.meta_bytes()) - 1));
    write_all(prot_lines);

    // Rule breakers in the region and metadata accesses must not reach memory, other rule breakers pass
    count_before = env.sb.error_responses;
    shape.weights(0, 0, 0, 0, 0, 1);
    random_traffic(200, prot_lines, 50);
    random_traffic(100, plain_lines, 50);
    shape.weights(40, 15, 20, 15, 5, 0);
    random_traffic(200, meta, 50);
    env.wait_idle();
    env.check(env.sb.error_responses - count_before == 400, "error responses", $sformatf(
              "%0d of 400", env.sb.error_responses - count_before));

    // Mixed with good traffic
    shape.weight_illegal = 20;
    random_traffic(400, prot_lines, 50);
    shape.weight_illegal = 0;
    read_all(prot_lines);
  endtask

  task same_line();
    line_t lines[$];
    bm_tb_txn t;
    env.protect();
    footprint(lines, 1, 4);

    // Read after write, write after read, write after write
    send(write_line(lines[0], 1));
    send(read_line(lines[0], 2));
    send(read_line(lines[0], 3));
    send(write_line(lines[0], 4));
    send(write_line(lines[0], 5));
    send(read_line(lines[0], 6));
    env.wait_idle();

    // Write and read offered in one cycle, the write ordered first
    for (int i = 0; i < 20; i++) begin
      env.master.send_pair(write_line(lines[1], any_id()), read_line(lines[1], any_id()));
      env.wait_idle();
    end

    // Forwarding from a write still in flight, whole and partial
    for (int i = 0; i < 20; i++) begin
      t = shaped(1, lines[2], i % 2 != 0 ? 100 : 60);
      send(t);
      send(read_line(lines[2], any_id()));
      send(shaped(0, lines[2]));
    end
    env.wait_idle();

    // Long same-line mixes
    random_traffic(400, lines, 50, 32, 0);
    read_all(lines);
  endtask

  task id_order();
    line_t near_lines[$];
    line_t far_lines[$];
    line_t plain_lines[$];
    line_t all[$];
    env.protect();
    footprint(near_lines, 2, 16);
    footprint(far_lines, 32, 2, 5, 40);
    for (int i = 0; i < 16; i++) plain_lines.push_back(pass_line(i));
    write_all(near_lines);

    // One ID over hits, misses and pass-through
    env.master.ready_percent = 60;
    all = {near_lines, far_lines, plain_lines};
    id_range = 0;
    random_traffic(400, all, 30, 32, 0);
    env.wait_idle();

    // Few IDs, then all IDs
    id_range = 3;
    random_traffic(400, all, 40, 32, 0);
    id_range = 63;
    random_traffic(400, all, 40, 32, 0);
    env.master.ready_percent = 100;
    read_all(all);
  endtask

  task meta_evict();
    line_t lines[$];
    env.protect();

    // Two lines on each of 320 pages, far_lines more metadata than the cache holds
    footprint(lines, 320, 2, 3);
    env.mem.engine_write_extra = 200;
    random_traffic(1500, lines, 60, 32, 0);
    env.wait_idle();

    // Quick returns to recently evicted lines hit the eviction buffer
    for (int round = 0; round < 4; round++) begin
      line_t recent[$];
      for (int i = 0; i < 40; i++) recent.push_back(lines[(round*160+i*4)%lines.size()]);
      random_traffic(200, lines, 70, 32, 0);
      random_traffic(100, recent, 50, 32, 0);
    end
    env.mem.engine_write_extra = 0;
    read_all(lines);
  endtask

  task unwritten();
    line_t lines[$];
    footprint(lines, 2, 8);

    // Data written in bypass is not a protected line
    write_all(lines);
    env.protect();
    read_all(lines);
    shape.weight_full = 10;
    for (int i = 0; i < 100; i++) send(shaped(0, lines[$urandom_range(lines.size()-1)]));
    env.wait_idle();
    footprint(lines, 4, 4, 7, 30);
    read_all(lines);

    // A partial write merges into zeros
    for (int i = 0; i < 8; i++) send(shaped(1, lines[i], 50));
    read_all(lines);
  endtask

  task dn_errors();
    line_t lines[$];
    line_t plain_line = pass_line(9);
    env.protect();
    footprint(lines, 1, 8);
    write_all(lines);
    send(write_line(plain_line, 1));
    env.wait_idle();

    // Read errors pass their code upstream, and the line stays good
    env.mem.read_inject[lines[0]] = RESP_SLVERR;
    send(read_line(lines[0], 1));
    env.wait_idle();
    env.mem.read_inject[lines[1]] = RESP_DECERR;
    send(read_line(lines[1], 2));
    env.wait_idle();
    env.mem.read_inject[plain_line] = RESP_DECERR;
    send(read_line(plain_line, 3));
    env.wait_idle();
    read_all(lines);

    // A lost protected write leaves a line that can only fail until written whole again
    env.mem.write_inject[lines[2]] = RESP_SLVERR;
    send(write_line(lines[2], 4));
    env.wait_idle();
    send(read_line(lines[2], 5));
    env.wait_idle();
    env.mem.write_inject[lines[3]] = RESP_DECERR;
    send(write_line(lines[3], 6));
    env.wait_idle();
    send(write_line(lines[3], 7));
    send(read_line(lines[3], 8));
    env.mem.write_inject[plain_line] = RESP_SLVERR;
    send(write_line(plain_line, 9));
    env.wait_idle();
    send(read_line(plain_line, 10));

    // Merge read of a partial write
    env.mem.read_inject[lines[4]] = RESP_SLVERR;
    send(shaped(1, lines[4], 50));
    env.wait_idle();
    send(write_line(lines[2], 11));
    read_all(lines);
    env.check(env.sb.error_responses >= 8, "error codes", $sformatf(
              "%0d error responses", env.sb.error_responses));
  endtask

  task tamper();
    line_t lines[$];
    line_t mac;
    bm_tb_txn t;
    env.protect();
    footprint(lines, 1, 16);
    write_all(lines);
    env.wait_memory_quiet();

    // Bit flip
    env.mem.flip(lines[0], 9'($urandom_range(511)));
    env.sb.mark_bad(lines[0]);
    send(read_line(lines[0], 1));

    // Splice of another line's ciphertext
    env.mem.splice(lines[1], lines[2]);
    env.sb.mark_bad(lines[1]);
    send(read_line(lines[1], 2));

    // Replay of the previous ciphertext
    send(write_line(lines[3], 3));
    env.wait_idle();
    env.wait_memory_quiet();
    void'(env.mem.replay(lines[3], 1));
    env.sb.mark_bad(lines[3]);
    send(read_line(lines[3], 4));
    env.wait_idle();

    // Whole writes repair the lines
    send(write_line(lines[0], 5));
    send(write_line(lines[1], 6));
    send(write_line(lines[3], 7));
    read_all(lines);

    // Replay of an old tag once its MAC line has left the cache
    mac = cfg.mac_line(lines[8]);
    evict_mac_line(mac, 1, 100);
    send(write_line(lines[8], 8));
    env.wait_idle();
    evict_mac_line(mac, 1, 200);
    t = read_line(lines[8], 9);
    if (env.mem.replay(mac, 1, 8 * 32'(lines[8][2:0]), 8)) begin
      env.sb.mark_bad(lines[8]);
      send(t);
      env.wait_idle();
    end else env.check(0, "tag replay", "no older MAC line in memory");
    env.check(env.sb.error_responses >= 4, "tamper detected", $sformatf(
              "%0d error responses", env.sb.error_responses));
  endtask

  task tamper_fail();
    line_t lines[$];
    line_t plain_line = pass_line(2);
    bit [31:0] status;
    env.fail_on_tamper = 1;
    env.protect();
    footprint(lines, 1, 8);
    write_all(lines);
    env.wait_memory_quiet();

    // The first mismatch zeroizes, then the region only answers errors
    env.mem.flip(lines[0], 7);
    env.sb.mark_bad(lines[0]);
    send(read_line(lines[0], 1));
    env.wait_idle();
    env.wait_cycles(20);
    env.read_status(status);
    env.check(status[1:0] == 2'd2, "fail state", $sformatf("STATUS %h", status));
    read_all(lines);
    send(write_line(lines[1], 2));
    send(write_line(plain_line, 3));
    send(read_line(plain_line, 4));
    env.wait_idle();

    // Only reset leaves
    env.apply_reset();
    env.wait_cycles(5);
    read_all(lines);
  endtask

  task random_mix();
    line_t prot_lines[$];
    line_t plain_lines[$];
    line_t all[$];
    env.protect();
    footprint(prot_lines, 8, 8);
    for (int i = 0; i < 16; i++) plain_lines.push_back(pass_line(i * 3));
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
  endtask

  task reset_traffic();
    line_t prot_lines[$];
    line_t plain_lines[$];
    line_t all[$];
    footprint(prot_lines, 4, 8);
    for (int i = 0; i < 8; i++) plain_lines.push_back(pass_line(i));
    all = {prot_lines, plain_lines};

    for (int round = 0; round < 3; round++) begin
      env.protect();
      env.mem.ready_percent = 80;
      random_traffic(300, all, 50, 24, 2);
      env.wait_cycles($urandom_range(200, 20));
      env.apply_reset($urandom_range(8, 1));

      // An access in the first cycle after reset
      env.master.send(read_line(plain_lines[0], 1));
      env.master.send(write_line(plain_lines[1], 2));
      env.wait_idle();
      read_all(all);
    end
  endtask

  // Partial write behind which more reads wait than there are read trackers
  task r4();
    line_t lines[$];
    bm_tb_txn t;
    env.protect();
    footprint(lines, 1, 4);
    write_all(lines);
    for (int round = 0; round < 4; round++) begin
      t = shaped(1, lines[0], 50);
      t.w_delay = 300;
      env.master.send(t);
      for (int i = 0; i < 40; i++) env.master.send(read_line(lines[0], any_id()));
      env.master.send(read_line(lines[1], any_id()));
      env.wait_idle(20_000);
    end
    read_all(lines);
  endtask

  // Dirty MAC lines evicted by writes to fresh pages and read again while the memory holds
  // their write-backs
  task r5();
    line_t watched[$];
    bit handled[line_t];
    int unsigned stress;
    int next_page = 64;
    env.protect();

    // One watched line per page, each on its own MAC line, whose write-backs are held
    for (int i = 0; i < 6; i++) watched.push_back(cfg.region_line(64 * (4 * i) + 8 * i));
    foreach (watched[i]) env.mem.line_write_extra[cfg.mac_line(watched[i])] = 1500;

    for (int round = 0; round < 4; round++) begin
      int unsigned reached_before = reached_in_flight;
      handled.delete();
      stress = 0;
      foreach (watched[i]) send(write_line(watched[i], any_id()));
      env.wait_idle();

      // Two metadata lines or more per stress write, several times the largest cache
      fork
        while (stress < 2000 && handled.size() < watched.size()) begin
          send(write_line(cfg.region_line(64 * next_page + (next_page * 9) % 64), any_id()), 8);
          next_page++;
          stress++;
        end
        while (stress < 2000 && handled.size() < watched.size()) begin
          foreach (watched[i]) begin
            line_t mac = cfg.mac_line(watched[i]);
            if (!handled.exists(mac) && write_back_out(mac)) begin
              automatic line_t line = watched[i];
              handled[mac] = 1;
              fork
                reread_in_flight(line);
              join_none
            end
          end
          env.wait_cycles(1);
        end
      join
      env.wait_idle();
      env.wait_memory_quiet();
      $display(
          "r5 round %0d: %0d stress writes, %0d of %0d watched MAC lines read during their write-back",
          round, stress, reached_in_flight - reached_before, watched.size());
    end
    env.mem.line_write_extra.delete();
    read_all(watched);
    env.check(reached_in_flight >= 16, "write-back in flight", $sformatf(
              "%0d of 24 re-reads accepted while the MAC line's write-back was outstanding, fill %0d to %0d cycles after its B",
              reached_in_flight,
              refill_gap_min,
              refill_gap_max
              ));
  endtask

  int unsigned reached_in_flight;
  int refill_gap_min = 1 << 30;
  int refill_gap_max = -1;

  function bit write_back_out(line_t line);
    return env.mem.meta_wr_out.exists(line) && env.mem.meta_wr_out[line] > 0;
  endfunction

  // Read of a line whose MAC line is being written back, a write of its neighbour on the same MAC
  // line and a read of that
  task reread_in_flight(line_t line);
    line_t mac = cfg.mac_line(line);
    bm_tb_txn t = read_line(line, any_id());
    longint b_cycle;
    env.master.send(t);
    env.master.send(write_line(line + 1, any_id()));
    env.master.send(read_line(line + 1, any_id()));
    while (!t.ar_done) env.wait_cycles(1);
    if (!write_back_out(mac)) return;
    reached_in_flight++;

    // How long the fill waited after the B
    while (write_back_out(mac)) env.wait_cycles(1);
    b_cycle = env.cycle;
    for (int waited = 0; waited < 3000; waited++) begin
      foreach (env.mem.engine_reads[i]) begin
        bm_tb_mem_read r = env.mem.engine_reads[i];
        if (line_of(r.addr) == mac && r.offer >= t.ar_cycle) begin
          int gap = int'(r.offer - b_cycle);
          if (gap < refill_gap_min) refill_gap_min = gap;
          if (gap > refill_gap_max) refill_gap_max = gap;
          return;
        end
      end
      env.wait_cycles(1);
    end
  endtask

  // Metadata helpers

  // One write on each of many fresh pages. The metadata they dirty is larger than the biggest
  // cache, so every older line is evicted whatever the set mapping.
  task flush_metadata(int first_page, int pages = 700);
    for (int i = 0; i < pages; i++)
      send(write_line(cfg.region_line(64 * (first_page + i) + (i * 9) % 64), any_id()));
    env.wait_idle();
    env.wait_memory_quiet();
  endtask

  function int unsigned fills_since(line_t line, longint first);
    int unsigned count = 0;
    foreach (env.mem.engine_reads[i])
    if (line_of(env.mem.engine_reads[i].addr) == line && env.mem.engine_reads[i].offer >= first)
      count++;
    return count;
  endfunction

  function bm_tb_mem_read first_fill(line_t line, longint first);
    foreach (env.mem.engine_reads[i])
    if (line_of(env.mem.engine_reads[i].addr) == line && env.mem.engine_reads[i].offer >= first)
      return env.mem.engine_reads[i];
    return null;
  endfunction

  function bm_tb_req logged(bit write, line_t line);
    foreach (env.sb.accepted_log[i])
    if (env.sb.accepted_log[i].write == write && env.sb.accepted_log[i].line == line)
      return env.sb.accepted_log[i];
    return null;
  endfunction

  task check_no_fault(string name);
    bit [31:0] info;
    bit [31:0] events;
    env.apb.read_ok(REG_FAULT_INFO, info);
    env.apb.read_ok(REG_EVENTS, events);
    env.check(!info[0] && !events[1], {name, ", no fault"}, $sformatf(
              "FAULT_INFO %h EVENTS %h", info, events));
  endtask

  task fast_data_slow_metadata();
    env.mem.latency_min = 20;
    env.mem.latency_max = 20;
    env.mem.engine_read_extra = 800;
  endtask

  task default_latency();
    env.mem.latency_min = 80;
    env.mem.latency_max = 140;
    env.mem.engine_read_extra = 0;
  endtask

  // Read of A and a write of A right behind it, with the read's data back long before its counter
  // (counter_slow) or its MAC line. In the second case the miss registers are kept busy with
  // counter misses of other pages, so the MAC lookup waits for a free one.
  task raw_release(bit counter_slow);
    string name = counter_slow ? "raw_counter_after_release" : "raw_release_after_tag";
    int unsigned reached = 0;
    env.protect();

    // Line 0 of the target page, a line on another MAC line of it, ten busy pages
    for (int round = 0; round < 4; round++) begin
      int page = 16 + 16 * round;
      send(write_line(cfg.region_line(64 * page), any_id()));
      send(write_line(cfg.region_line(64 * page + 40), any_id()));
      for (int k = 0; k < 10; k++)
      send(write_line(cfg.region_line(64 * (page + 1 + k) + 8 * (k % 8)), any_id()));
    end
    env.wait_idle();
    flush_metadata(2000);

    for (int round = 0; round < 4; round++) begin
      int page = 16 + 16 * round;
      line_t target = cfg.region_line(64 * page);
      longint start;
      bm_tb_txn write;
      bm_tb_req read;
      bm_tb_mem_read fill;

      // Counter block on chip, MAC line not
      if (!counter_slow) begin
        send(read_line(target + 40, any_id()));
        env.wait_idle();
      end

      fast_data_slow_metadata();
      if (!counter_slow) begin
        for (int k = 0; k < 10; k++)
        send(read_line(cfg.region_line(64 * (page + 1 + k) + 8 * (k % 8)), any_id()));
        env.wait_cycles(40);
      end
      env.sb.keep_log = 1;
      env.sb.accepted_log.delete();
      start = env.cycle;
      env.master.send(read_line(target, any_id()));
      write = write_line(target, any_id());
      write.gap = 2;
      env.master.send(write);
      env.wait_idle();
      env.sb.keep_log = 0;
      default_latency();

      // Did the data come back while the lookup was still waiting
      read = logged(0, target);
      if (counter_slow) begin
        fill = first_fill(cfg.ctr_line(target), start);
        if (read != null && read.dn_matched && fill != null && fill.last > read.dn_last) reached++;
      end else begin
        fill = first_fill(cfg.mac_line(target), start);
        if (read != null && read.dn_matched && fill != null && fill.offer > read.dn_last &&
            fills_since(
                cfg.ctr_line(target), start
            ) == 0)
          reached++;
      end

      send(read_line(target, any_id()));
      env.wait_idle();
      check_no_fault($sformatf("%s round %0d", name, round));
    end
    env.check(reached >= 3, {name, " reached"}, $sformatf(
              "%0d of 4 reads had their data before their %s",
              reached,
              counter_slow ? "counter block fill returned" : "MAC line fill was issued"
              ));
  endtask

  // A read and a write of two lines on one missing MAC line, offered from four cycles apart
  // one way to 35 cycles the other way, so that their lookups meet in the pipeline
  task meta_back_to_back_miss();
    int unsigned reached = 0;
    int rounds = 40;
    env.protect();
    for (int r = 0; r < rounds; r++) begin
      line_t first = cfg.region_line(64 * (3000 + 4 * r));
      send(write_line(first + 16, any_id()));
      send(write_line(first + 17, any_id()));
      send(write_line(first + 48, any_id()));
    end
    env.wait_idle();
    flush_metadata(5000);

    for (int r = 0; r < rounds; r++) begin
      line_t first = cfg.region_line(64 * (3000 + 4 * r));
      line_t mac = cfg.mac_line(first + 16);
      int offset = r - 4;
      bm_tb_txn read = read_line(first + 16, any_id());
      bm_tb_txn write = write_line(first + 17, any_id());
      longint start;
      int unsigned mac_fills;
      int unsigned ctr_fills;

      // Counter block on chip first in every other round
      if (r % 2 == 0) begin
        send(read_line(first + 48, any_id()));
        env.wait_idle();
      end
      if (r % 3 == 2) write.fill(70);
      if (offset >= 0) read.gap = offset;
      else write.gap = -offset;
      start = env.cycle;
      env.master.send(write);
      env.master.send(read);
      env.wait_idle();
      env.wait_memory_quiet();

      mac_fills = fills_since(mac, start);
      ctr_fills = fills_since(cfg.ctr_line(first), start);
      if (mac_fills == 1) reached++;
      env.check(mac_fills <= 1 && ctr_fills <= 1, "one fill per line", $sformatf(
                "round %0d: MAC line %h filled %0d times, counter block %0d times",
                r,
                mac,
                mac_fills,
                ctr_fills
                ));
    end
    env.check(reached >= 30, "MAC line missing", $sformatf(
              "%0d of %0d rounds started with the MAC line off chip", reached, rounds));
    for (int r = 0; r < rounds; r++) begin
      line_t first = cfg.region_line(64 * (3000 + 4 * r));
      send(read_line(first + 16, any_id()));
      send(read_line(first + 17, any_id()));
    end
    env.wait_idle();
  endtask

  // Requests to the eight lines of a missing MAC line, one a cycle, timed around its fill
  task meta_merge_during_fill();
    int unsigned reached = 0;
    int unsigned near_fill = 0;
    int rounds = 20;
    env.protect();
    for (int r = 0; r < rounds; r++) begin
      line_t first = cfg.region_line(64 * (4000 + 4 * r));
      for (int j = 24; j < 32; j++) send(write_line(first + 34'(j), any_id()));
      send(write_line(first + 56, any_id()));
    end
    env.wait_idle();
    flush_metadata(6000);

    for (int r = 0; r < rounds; r++) begin
      line_t first = cfg.region_line(64 * (4000 + 4 * r));
      line_t mac = cfg.mac_line(first + 24);
      longint start;
      bm_tb_mem_read fill;
      bit near;

      send(read_line(first + 56, any_id()));
      env.wait_idle();

      // Fixed latency, so the fill ends near cycle 80 of the round and the 14 requests
      // slide across it from one round to the next
      env.mem.latency_min = 60;
      env.mem.latency_max = 60;
      env.sb.keep_log = 1;
      env.sb.accepted_log.delete();
      start = env.cycle;
      env.master.send(read_line(first + 24, any_id()));
      env.wait_cycles(60 + r);
      for (int k = 0; k < 14; k++) begin
        int unsigned slot = 24 + (k + 1) % 8;
        if (k == 5) env.master.send(write_line(first + 27, any_id()));
        env.master.send(read_line(first + 34'(slot), any_id()));
        env.wait_cycles(1);
      end
      env.wait_idle();
      env.wait_memory_quiet();
      env.sb.keep_log = 0;
      default_latency();

      fill = first_fill(mac, start);
      if (fill != null) reached++;
      near = 0;
      if (fill != null)
        foreach (env.sb.accepted_log[i]) begin
          bm_tb_req q = env.sb.accepted_log[i];
          if (cfg.mac_line(
                  q.line
              ) == mac && q.accept_cycle + 8 >= fill.last && q.accept_cycle <= fill.last + 4)
            near = 1;
        end
      if (near) near_fill++;
      env.check(fills_since(mac, start) <= 1, "one fill per line", $sformatf(
                "round %0d: MAC line %h filled %0d times", r, mac, fills_since(mac, start)));
    end
    env.check(reached == rounds, "MAC line missing", $sformatf(
              "%0d of %0d rounds filled the MAC line", reached, rounds));
    env.check(near_fill >= rounds * 3 / 4, "requests at the fill", $sformatf(
              "%0d of %0d rounds had a request accepted within 8 cycles of the fill's last beat",
              near_fill,
              rounds
              ));
    for (int r = 0; r < rounds; r++) begin
      line_t first = cfg.region_line(64 * (4000 + 4 * r));
      for (int j = 24; j < 32; j++) send(read_line(first + 34'(j), any_id()));
    end
    env.wait_idle();
  endtask

  // Lines written in an earlier session read as zero once their metadata is in memory
  task new_session();
    line_t lines[$];
    env.protect();
    footprint(lines, 700, 1, 2);
    write_all(lines);
    flush_metadata(1500);
    env.disable_protection();
    env.load_keys();
    env.enable_protection();
    lines.shuffle();
    read_all(lines);
    check_no_fault("new_session");
  endtask

  // Clean metadata is never written back
  task clean_evict();
    line_t old_lines[$];
    line_t lines[$];
    int unsigned engine_writes;
    int unsigned writebacks_before[line_t];
    int unsigned fills_before[line_t];
    int unsigned delta[line_t];
    int unsigned fills_seen = 0;
    int unsigned writebacks_seen = 0;
    int unsigned clean_before;
    int unsigned over = 0;

    // First session leaves ciphertext and metadata in memory on the even pages
    env.protect();
    footprint(old_lines, 700, 1, 2);
    write_all(old_lines);
    env.wait_memory_quiet();
    env.disable_protection();
    env.load_keys();
    env.enable_protection();

    // Reads only under fresh keys, nothing may be written back
    footprint(lines, 700, 1, 2, 1);
    engine_writes = env.mem.engine_writes_total;
    for (int pass = 0; pass < 2; pass++) begin
      lines.shuffle();
      read_all(lines);
    end
    env.wait_memory_quiet();
    env.check(env.mem.engine_writes_total == engine_writes, "read-only session", $sformatf(
              "%0d metadata write-backs", env.mem.engine_writes_total - engine_writes));

    // One line on each of 700 odd pages, then read three times over
    write_all(lines);
    env.wait_memory_quiet();
    writebacks_before = env.mem.writebacks;
    fills_before = env.mem.fills;
    clean_before = env.sb.clean_checks;
    for (int pass = 0; pass < 3; pass++) begin
      lines.shuffle();
      read_all(lines);
    end
    env.wait_memory_quiet();

    foreach (env.mem.writebacks[line]) begin
      delta[line] = env.mem.writebacks[line] -
          (writebacks_before.exists(line) ? writebacks_before[line] : 0);
      writebacks_seen += delta[line];
    end
    foreach (env.mem.fills[line])
      if (cfg.is_mac_line(line) || cfg.is_ctr_line(line))
        fills_seen += env.mem.fills[line] - (fills_before.exists(line) ? fills_before[line] : 0);

    // Counter blocks and MAC lines at most once, a node once more for every child written back
    foreach (delta[line]) begin
      longint unsigned node;
      int level = cfg.level_of(line, node);
      int unsigned allowed = 1;
      if (level > 0)
        for (int c = 0; c < 8; c++) begin
          line_t child = cfg.child_line(level, node, c);
          if (delta.exists(child)) allowed += delta[child];
        end
      if (delta[line] > allowed) begin
        over++;
        if (over <= 10)
          $display(
              "metadata line %h (level %0d) written back %0d times, at most %0d expected",
              line,
              level,
              delta[line],
              allowed
          );
      end
    end
    $display("clean_evict: %0d counter and MAC fills, %0d write-backs in the read passes",
             fills_seen, writebacks_seen);
    env.check(over == 0, "clean lines kept", $sformatf(
              "%0d metadata lines written back more often than they can have changed", over));
    env.check(fills_seen > 1024 + writebacks_seen, "clean evictions", $sformatf(
              "%0d fills, at least %0d clean lines evicted",
              fills_seen,
              fills_seen - 1024 - writebacks_seen
              ));
    env.check(env.sb.clean_checks > clean_before || writebacks_seen == 0, "write-backs checked",
              $sformatf(
              "%0d engine writes of metadata lines checked", env.sb.clean_checks - clean_before));
  endtask

  // Leaving protection while metadata write-backs are still in flight
  task r8();
    line_t lines[$];
    line_t meta = line_of(cfg.meta_base);
    bm_tb_txn t;
    env.protect();
    footprint(lines, 300, 2, 3);
    env.mem.engine_write_extra = 400;
    random_traffic(800, lines, 100, 32, 0);
    env.wait_idle();
    env.check(env.mem.engine_busy(), "write-backs in flight",
              "engine traffic outstanding at disable");
    env.disable_protection();
    env.mem.engine_write_extra = 0;

    // Bypass writes over metadata lines that were just written back
    for (int i = 0; i < 64; i++) begin
      t = write_line(meta + 34'(i), any_id());
      send(t);
    end
    env.wait_idle();
    env.wait_cycles(1000);
    for (int i = 0; i < 64; i++) send(read_line(meta + 34'(i), any_id()));
    env.wait_idle();
  endtask

  // Same-ID reads keep memory order and their own ID downstream
  task r10();
    line_t lines[$];
    env.protect();
    footprint(lines, 4, 16);
    write_all(lines);
    read_all(lines);
    env.sb.measure_latency = 1;
    for (int i = 0; i < 2000; i++) begin
      bm_tb_txn t = read_line(lines[$urandom_range(lines.size()-1)], 6'($urandom_range(1)));
      t.gap = $urandom_range(6);
      send(t, 32);
    end
    env.wait_idle();
    env.sb.measure_latency = 0;
    latency_report("same-ID latency", 6, 1900);
  endtask

  // Pads are made only for the beats a read returns
  task r11();
    line_t lines[$];
    int unsigned count_before;
    int unsigned beats = 0;
    env.protect();
    footprint(lines, 2, 16);
    write_all(lines);
    read_all(lines);
    env.wait_cycles(50);
    count_before = pad_requests;
    for (int i = 0; i < 300; i++) begin
      bm_tb_txn t = new(
          0, any_id(), {lines[$urandom_range(lines.size()-1)], 6'b0} + 40'(16 * $urandom_range(3))
      );
      t.len  = 0;
      t.size = (i % 3 == 0) ? 3'd2 : 3'd4;
      if (i % 5 == 0) begin
        t.len   = 1;
        t.size  = 3'd4;
        t.burst = BURST_WRAP;
      end
      beats += 32'(t.len) + 1;
      send(t);
    end
    env.wait_idle();
    env.wait_cycles(50);
    env.check(pad_requests - count_before == beats, "pads per beat", $sformatf(
              "%0d pads for %0d beats returned", pad_requests - count_before, beats));
  endtask

  // Latency with and without resident metadata
  task r12();
    line_t hot  [$];
    line_t cold [$];
    line_t mixed[$];
    env.protect();
    footprint(cold, 16, 8, 9, 60);
    write_all(cold);
    footprint(hot, 4, 16);
    write_all(hot);
    for (int i = 0; i < 1024; i++)
      send(write_line(cfg.region_line(64 * (400 + i / 8) + 8 * (i % 8)), any_id()));
    env.wait_idle();
    read_all(hot);
    env.sb.measure_latency = 1;
    for (int i = 0; i < 1000; i++) begin
      bm_tb_txn t = read_line(
          i % 10 == 0 ? cold[(i/10)%cold.size()] : hot[$urandom_range(hot.size()-1)], any_id()
      );
      t.gap = $urandom_range(8);
      send(t, 32);
    end
    env.wait_idle();
    env.sb.measure_latency = 0;
    latency_report("resident-metadata latency", 6, 800);
    env.check(env.sb.latency_miss.size() > 0, "metadata misses seen", $sformatf(
              "%0d reads", env.sb.latency_miss.size()));
  endtask

  task latency();
    line_t lines[$];
    env.protect();
    footprint(lines, 4, 64);
    write_all(lines);
    read_all(lines);
    env.sb.measure_latency = 1;
    for (int i = 0; i < 10_000; i++) begin
      bm_tb_txn t = read_line(lines[$urandom_range(lines.size()-1)], any_id());
      t.gap = $urandom_range(8);
      send(t, 32);
    end
    env.wait_idle();
    env.sb.measure_latency = 0;
    latency_report("added read latency", 6, 9900);
  endtask

  // Warm figure, with the lines' counter blocks and many of their MAC lines still on chip
  task throughput();
    line_t lines[$];
    real fraction;
    env.protect();
    for (int i = 0; i < 2048; i++) lines.push_back(cfg.region_line(4096 + i));
    write_all(lines, 32);
    env.wait_memory_quiet();
    env.sb.measure_beats = 1;
    foreach (lines[i]) send(read_line(lines[i], 6'(i % 8)), 64);
    env.wait_idle();
    env.sb.measure_beats = 0;
    fraction = real'(env.sb.beat_count) / real'(env.sb.last_beat - env.sb.first_beat + 1);
    $display("sequential reads: %0d beats in %0d cycles, %0.1f%% of the upstream peak",
             env.sb.beat_count, env.sb.last_beat - env.sb.first_beat + 1, 100.0 * fraction);
    env.check(fraction >= 0.80, "sequential throughput", $sformatf(
              "%0.3f, target at least 0.800", fraction));
  endtask

  // Power: enables outside control once the engine has been idle for 16 cycles
  task idle_window(string phase, int unsigned window = 200);
    bit [31:0] status;
    env.wait_idle();
    env.wait_memory_quiet();
    env.wait_cycles(16);
    env.wait_cycles(window);
    $display(
        "idle, %s: %0d enable-cycles of %0d watched enables in the %0d cycles after 16 idle cycles",
        phase, bm_tb_power_pkg::active_in_window(window), bm_tb_power_pkg::watched.size(), window);
    env.check(!bm_tb_power_pkg::idle_check(window), {"idle enables, ", phase},
              bm_tb_power_pkg::active_names(window));
    env.read_status(status);
    env.check(status[4], {"STATUS.IDLE, ", phase}, $sformatf("STATUS %h", status));
  endtask

  task idle();
    line_t prot_lines[$];
    line_t plain_lines[$];
    line_t all[$];
    line_t hot[$];
    int unsigned rewrites;
    footprint(prot_lines, 2, 16);
    for (int i = 0; i < 16; i++) plain_lines.push_back(pass_line(i * 3));
    all = {prot_lines, plain_lines};
    env.protect();
    write_all(prot_lines);
    random_traffic(400, all, 50);
    idle_window("protected");

    // One page re-encrypted, so that the sequencer has worked before the next window
    rewrites = engine_writes(prot_lines[1]);
    hot.push_back(prot_lines[0]);
    quick_memory();
    raise_minors(hot, 128);
    default_latency();
    env.check(engine_writes(prot_lines[1]) > rewrites, "re-encryption", $sformatf(
              "line %h rewritten by the sequencer", prot_lines[1]));
    idle_window("after re-encryption");

    // Leaving protection zeroizes the keys, and the engines must stop without them
    env.disable_protection();
    random_traffic(200, all, 50);
    idle_window("bypass");
  endtask

  // Power: full-line reads and writes in equal mix at random addresses, one line every 16 cycles
  // on average, which is 25% of the upstream peak of one beat a cycle
  task aes_duty();
    line_t lines[$];
    longint unsigned cycles;
    real pad_duty;
    real mask_duty;
    real duty;
    env.protect();
    footprint(lines, 4, 64);
    write_all(lines);
    env.wait_memory_quiet();
    bm_tb_power_pkg::duty_start();
    for (int i = 0; i < 1400; i++) begin
      line_t line = lines[$urandom_range(lines.size()-1)];
      bm_tb_txn t = $urandom_range(1) != 0 ? write_line(line, any_id()) : read_line(line, any_id());
      env.wait_cycles($urandom_range(31, 1));
      env.master.send(t);
    end
    env.wait_idle();
    bm_tb_power_pkg::duty_stop();
    cycles = bm_tb_power_pkg::duty_cycles;
    pad_duty = bm_tb_power_pkg::pad_duty();
    mask_duty = bm_tb_power_pkg::mask_duty();
    duty = bm_tb_power_pkg::stage_duty();
    $display(
        "AES stage duty at %0.1f%% load over %0d cycles: pad stages %0.1f%%, mask cores %0.1f%%, all %0.1f%%",
        100.0 * 4 * 1400 / real'(cycles), cycles, 100.0 * pad_duty, 100.0 * mask_duty,
        100.0 * duty);
    env.check(cycles >= 20_000, "duty window", $sformatf("%0d cycles, at least 20000", cycles));
    env.check(duty <= 0.35, "AES stage duty", $sformatf("%0.3f, target at most 0.350", duty));
  endtask

  // Tree helpers

  // The fault record read whole, which releases it, and EVENTS.FAULT cleared
  task take_fault(output bit [31:0] info, output bit [39:0] addr);
    bit [31:0] low;
    bit [31:0] high;
    env.apb.read_ok(REG_FAULT_INFO, info);
    env.apb.read_ok(REG_FAULT_ADDR_LO, low);
    env.apb.read_ok(REG_FAULT_ADDR_HI, high);
    addr = {high[7:0], low};
    env.apb.write_ok(REG_EVENTS, 32'h2);
  endtask

  // A level below zero is not compared
  task expect_fault(string name, int fault_type, int level);
    bit [31:0] info;
    bit [39:0] addr;
    take_fault(info, addr);
    env.check(info[0] && info[4:1] == 4'(fault_type) && (level < 0 || info[15:12] == 4'(level)),
              name, $sformatf(
              "FAULT_INFO %h (type %0d, level %0d, address %h), expected type %0d level %0d",
              info,
              info[4:1],
              info[15:12],
              addr,
              fault_type,
              level
              ));
  endtask

  function string level_counts(ref int unsigned counts[int]);
    string text = "";
    for (int level = 0; level < cfg.depth(); level++)
    text = {text, $sformatf(" %0d", counts.exists(level) ? counts[level] : 0)};
    return text;
  endfunction

  function bit every_level(ref int unsigned counts[int]);
    for (int level = 0; level < cfg.depth(); level++)
    if (!counts.exists(level) || counts[level] == 0) return 0;
    return 1;
  endfunction

  // A level-1 node read during or up to 300 cycles after the start of an engine read of one of
  // its counter blocks (a walk on the path), followed by the write-back of one of its counter blocks (an update walk on the
  // same path), counted over reads offered from cycle first. A node is read by one walk at a
  // time, so the update walk waits for the read rather than reading the node beside it.
  function int unsigned path_meetings(longint first);
    int unsigned count = 0;
    bit counted[line_t];
    foreach (env.mem.engine_reads[i]) begin
      bm_tb_mem_read r = env.mem.engine_reads[i];
      line_t parent = line_of(r.addr);
      longint unsigned node;
      bit overlap = 0;
      bit written = 0;
      if (r.offer < first || counted.exists(parent) || cfg.level_of(parent, node) != 1) continue;
      foreach (env.mem.engine_reads[k]) begin
        bm_tb_mem_read other = env.mem.engine_reads[k];
        longint unsigned page;
        bit child = cfg.level_of(line_of(other.addr), page) == 0 && page >> 3 == node;
        bit inside_read = other.offer <= (r.last < 0 ? r.offer : r.last) &&
            other.offer + 300 >= r.offer;
        if (k != i && child && inside_read) overlap = 1;
      end
      foreach (env.mem.engine_writes[k]) begin
        longint unsigned page;
        longint accepted = env.mem.engine_writes[k].accepted;
        bit child = cfg.level_of(line_of(env.mem.engine_writes[k].addr), page) == 0;
        if (child && page >> 3 == node && accepted >= r.offer && accepted <= r.offer + 5000)
          written = 1;
      end
      if (overlap && written) begin
        counted[parent] = 1;
        count++;
      end
    end
    return count;
  endfunction

  // Tree depth from the region size, walks and write-backs on every level
  task tree_depth();
    line_t lines[$];
    line_t spread[$];
    line_t upper[$];
    line_t lower[$];
    longint unsigned subtree;
    longint unsigned stride = cfg.pages() / 48;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("tree_depth");
    env.protect();
    $display("tree_depth: s %0d, depth %0d, %0d pages", cfg.region_log2, cfg.depth(), cfg.pages());

    // Two lines on each of 48 pages spread over the region
    for (int p = 0; p < 48; p++) begin
      longint unsigned page = 64'(p) * stride + 64'(p % 8);
      lines.push_back(cfg.page_line(page, 8 * (p % 8)));
      lines.push_back(cfg.page_line(page, 8 * (p % 8) + 1));
    end
    write_all(lines);
    random_traffic(1200, lines, 50, 32, 0);
    env.wait_idle();

    // One write on each of 600 pages over the whole region, then the first lines again
    stride = cfg.pages() / 600;
    for (int p = 0; p < 600; p++) spread.push_back(cfg.page_line(64'(p) * stride + 3, 5));
    write_all(spread, 32);
    lines.shuffle();
    read_all(lines);
    random_traffic(600, {lines, spread}, 50, 32, 0);
    read_all(lines);
    env.wait_memory_quiet();
    quiet_check("tree_depth spread");

    // Nodes on chip are not read again, and the top nodes serve every walk of their subtree. We
    // read only lines of the last root subtree for a while, which we take to push the first
    // subtree's path out of the cache, and then the lines of the first subtree, whose walks have
    // to reach the top level again.
    subtree = cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    foreach (spread[i])
      if (cfg.page_of(spread[i]) >= cfg.pages() - subtree) upper.push_back(spread[i]);
    foreach (lines[i]) if (cfg.page_of(lines[i]) < subtree) lower.push_back(lines[i]);
    read_all(upper, 32);
    upper.shuffle();
    read_all(upper, 32);
    read_all(lower);
    env.wait_memory_quiet();

    $display("tree_depth: engine reads per level%s", level_counts(env.mem.level_reads));
    $display("tree_depth: engine writes per level%s", level_counts(env.mem.level_writes));
    env.check(every_level(env.mem.level_reads), "walks on every level", level_counts(
              env.mem.level_reads));
    env.check(env.mem.level_writes.exists(0) && env.mem.level_writes.exists(1),
              "write-backs of counter blocks and level-1 nodes", level_counts(env.mem.level_writes
              ));
    env.sb.check_entries(0);
    env.check(env.sb.entry_checks > 0, "tree entries", $sformatf(
              "%0d entries of written nodes matched their child", env.sb.entry_checks));
    check_no_fault("tree_depth");
  endtask

  // Tamper with each level of the path of the last page, top level first, and repair it after
  // each read. A failed walk keeps none of the nodes it could not verify, so the next read walks
  // up to the level under test again. Which nodes stay on chip depends on the cache size and the
  // traffic, so before each tamper we look at the cache view and push out the counter block and
  // every node up to the level under test that is still on chip, and only then change the memory
  // copy. Each read is still judged by whether the walk fetched the changed node. A fetched node
  // must fail its check, and a node left on chip must not change the result, although the test
  // has then missed its aim.
  task tree_tamper();
    longint unsigned target = cfg.pages() - 1;
    line_t first = cfg.page_line(target, 0);
    line_t second = cfg.page_line(target, 9);
    bit [31:0] status;
    bit fetched;
    bit found;
    bit [1:0] resp;
    longint unsigned others = cfg.pages() - cfg.pages() / cfg.level_nodes(int'(cfg.depth()) - 1);
    env.protect();

    // No memory holds
    env.set_progress_limit(walk_progress_limit(0, 0));

    // Two versions of the path in memory, with written neighbours to splice from
    send(write_line(first, any_id()));
    send(write_line(cfg.page_line(target - 1, 0), any_id()));
    send(write_line(cfg.page_line(target - 8, 0), any_id()));
    env.wait_idle();
    flush_metadata(0);
    send(write_line(second, any_id()));
    send(write_line(cfg.page_line(target - 1, 1), any_id()));
    env.wait_idle();
    flush_metadata(800);
    quiet_check("tree_tamper path written");
    for (int level = 0; level < cfg.depth(); level++)
      env.check(env.mem.writebacks.exists(cfg.path_line(level, target)), "path in memory",
                $sformatf("level %0d node %h written back", level, cfg.path_line(level, target)));

    for (int level = cfg.depth() - 1; level >= 0; level--)
      for (int variant = 0; variant < (level <= 1 ? 3 : 2); variant++) begin
        line_t node = cfg.path_line(level, target);
        line_data_t saved;
        string how = "flipped";
        longint start;
        int unsigned pushes = 0;
        bit on_path;

        // Path below the node off chip
        do begin
          on_path = 0;
          for (int k = 0; k <= level && tree_view != null; k++) begin
            line_t line = cfg.path_line(k, target);
            longint unsigned residue = 64'(line - cfg.path_line(0, 0)) % 256;
            bit dirty;
            line_data_t data;
            if (!tree_view.get_line(line, dirty, data) && !tree_view.in_evict(line)) continue;
            on_path = 1;

            // Counter blocks of other root subtrees on the line's low eight address bits land in
            // its set at every cache size
            for (int i = 0; i < 12; i++) begin
              longint unsigned page = (residue + 256 * 64'(12 * pushes + 5 * k + i)) % others;
              send(write_line(cfg.page_line(page, (i * 13 + k) % 64), any_id()));
            end
          end
          if (on_path) begin
            pushes++;
            env.wait_idle();
            env.wait_engine_quiet();
          end
        end while (on_path && pushes < 8);
        if (pushes > 0) begin
          string after = on_path ? "still on chip" : "now off chip";
          $display("tree_tamper: level %0d path pushed out %0d times, %s", level, pushes, after);
        end

        saved = env.mem.peek(node);
        case (variant)
          0: begin
            how = "replayed";
            if (!env.mem.replay_node(level, target)) begin
              env.check(0, "replay", $sformatf("no older content of node %h", node));
              continue;
            end
          end
          1: env.mem.flip_node(level, target, 9'($urandom_range(511)));
          default: begin
            how = "spliced";
            env.mem.splice_node(level, target, target - (64'd1 << (3 * level)));
          end
        endcase
        env.sb.fail_possible = 1;
        env.sb.keep_log = 1;
        env.sb.accepted_log.delete();
        start = env.cycle;
        send(read_line(first, any_id()));
        env.wait_idle();
        env.sb.fail_possible = 0;
        env.sb.keep_log = 0;
        env.mem.poke(node, saved);
        fetched = fills_since(node, start) > 0;
        resp = read_response(first, found);
        env.check(fetched, "walk reached", $sformatf(
                  "level %0d node %h fetched by the read", level, node));
        if (fetched) begin
          env.check(found && resp == RESP_SLVERR, $sformatf("level %0d %s read", level, how),
                    $sformatf("resp %0d, expected SLVERR", resp));
          expect_fault($sformatf("level %0d %s", level, how), 5, level);
        end else begin
          env.check(found && resp == RESP_OKAY, $sformatf("level %0d %s read", level, how),
                    $sformatf("resp %0d with the node on chip, expected OKAY", resp));
          check_no_fault($sformatf("level %0d %s on chip", level, how));
        end
      end

    // Repaired path, no false tamper, still protected
    send(read_line(first, any_id()));
    send(read_line(second, any_id()));
    send(read_line(cfg.page_line(target - 1, 0), any_id()));
    send(read_line(cfg.page_line(target - 8, 0), any_id()));
    env.wait_idle();
    check_no_fault("tree_tamper repaired");
    env.read_status(status);
    env.check(status[1:0] == 2'd1, "protected after tamper", $sformatf("STATUS %h", status));
  endtask

  // Review case R1: dirty nodes and their dirty children evicted together, with write-backs held
  // long, so that walks meet nodes whose write-back is in flight
  task tree_r1();
    line_t lines[$];
    int unsigned refetched = 0;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency plus the 300-cycle engine write hold
    set_tree_limit("tree_r1", 0, 300);
    env.protect();

    // Eight sibling pages under each of 12 level-1 nodes far apart
    for (int family = 0; family < 12; family++)
      for (int p = 0; p < 8; p++)
        lines.push_back(cfg.page_line(64'(family) * (cfg.pages() / 12) + 64'(p), 8 * p));
    env.mem.engine_write_extra = 300;
    write_all(lines);
    random_traffic(1500, lines, 70, 32, 0);
    env.wait_idle();
    env.mem.engine_write_extra = 0;
    quiet_check("tree_r1 held write-backs");
    flush_metadata(int'(cfg.pages() / 24));
    lines.shuffle();
    read_all(lines);

    // A node fetched soon after the B of its own write-back, then written again
    foreach (env.mem.engine_writes[i]) begin
      bm_tb_mem_write  w = env.mem.engine_writes[i];
      longint unsigned node;
      if (cfg.level_of(line_of(w.addr), node) < 1 || w.done < 0) continue;
      foreach (env.mem.engine_reads[k]) begin
        bm_tb_mem_read r = env.mem.engine_reads[k];
        if (line_of(r.addr) == line_of(w.addr) && r.offer >= w.done && r.offer < w.done + 50) begin
          refetched++;
          break;
        end
      end
    end
    $display("tree_r1: %0d tree node write-backs followed within 50 cycles by a fetch of the node",
             refetched);
    env.check(refetched > 0, "node refetched after its write-back", $sformatf("%0d times", refetched
              ));
    check_no_fault("tree_r1");
  endtask

  // Review case R2: dirty counter blocks whose parents are off chip fill the eviction buffer
  task tree_r2();
    line_t lines[$];
    int unsigned most = 0;
    bit done = 0;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency plus the 600-cycle engine write hold
    set_tree_limit("tree_r2", 0, 600);
    env.protect();
    for (int i = 0; i < 400; i++)
      lines.push_back(cfg.page_line(64'(i) * (cfg.pages() / 400) + 5, 7));
    env.mem.engine_write_extra = 600;
    fork
      begin
        lines.shuffle();
        foreach (lines[i]) send(write_line(lines[i], any_id()), 32);
        env.wait_idle(200_000);
        done = 1;
      end
      while (!done) begin
        int unsigned out = 0;
        foreach (env.mem.meta_wr_out[line]) out += env.mem.meta_wr_out[line];
        if (out > most) most = out;
        env.wait_cycles(1);
      end
    join
    env.mem.engine_write_extra = 0;
    $display("tree_r2: at most %0d metadata write-backs outstanding", most);
    env.check(most >= 8, "write-backs held", $sformatf(
              "%0d metadata write-backs outstanding at once", most));
    lines.shuffle();
    read_all(lines);
    check_no_fault("tree_r2");
  endtask

  // Review case R7: an update walk finds the parent of a dirty counter block corrupted in memory,
  // with FAIL_ON_TAMPER clear. Nothing but that walk reads the parent, so the fault must be
  // type 6. A parent still on chip at the eviction is trusted and patched there, and its own
  // write-back later repairs memory, so we corrupt it again and retry until the walk has to fetch
  // it.
  task tree_r7();
    longint unsigned target = cfg.pages() - 1;
    line_t parent = cfg.path_line(1, target);
    line_t plain_line = pass_line(4);
    bit [31:0] status;
    bit [31:0] info;
    bit [39:0] addr;
    int attempt;
    bit fetched = 0;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("tree_r7");
    env.protect();
    send(write_line(cfg.page_line(target, 0), any_id()));
    env.wait_idle();
    flush_metadata(0);
    quiet_check("tree_r7 before the corruption");

    env.sb.fail_possible = 1;
    for (attempt = 0; attempt < 8; attempt++) begin
      longint start;
      send(write_line(cfg.page_line(target, 1 + attempt), any_id()));
      env.wait_idle();
      env.wait_memory_quiet();
      env.mem.flip(parent, 9'($urandom_range(511)));
      start = env.cycle;
      flush_metadata(800 + 700 * attempt);
      fetched = fills_since(parent, start) > 0;
      env.read_status(status);
      if (fetched || status[1:0] == 2'd2) break;
    end
    env.check(fetched, "parent fetched by the update walk", $sformatf(
              "in attempt %0d of 8", attempt + 1));
    env.check(status[1:0] == 2'd2, "fail state", $sformatf(
              "STATUS %h after %0d attempts", status, attempt + 1));
    env.check(!status[2], "keys zeroized", $sformatf("STATUS %h", status));
    env.sb.enter_fail();
    take_fault(info, addr);
    env.check(info[0] && info[4:1] == 4'd6 && info[15:12] == 4'd1, "update walk fault", $sformatf(
              "FAULT_INFO %h (type %0d, level %0d, address %h), expected type 6 level 1",
              info,
              info[4:1],
              info[15:12],
              addr
              ));
    env.take_event(2, "FAIL");

    // Region answers errors, pass-through goes on
    send(read_line(cfg.page_line(target, 0), any_id()));
    send(write_line(cfg.page_line(3, 3), any_id()));
    send(write_line(plain_line, any_id()));
    send(read_line(plain_line, any_id()));
    env.wait_idle();
  endtask

  // A dirty counter-block eviction whose parent misses while a read walks the same path
  task tree_walk_race();
    line_t lines[$];
    int unsigned meetings = 0;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency plus the 150-cycle engine read hold
    set_tree_limit("tree_walk_race", 150, 0);
    env.protect();
    for (int family = 0; family < 16; family++)
      for (int p = 0; p < 8; p++)
        lines.push_back(cfg.page_line(64'(family) * (cfg.pages() / 16) + 64'(p), 9 * p % 64));
    write_all(lines);

    // Slow metadata widens the window in which an eviction and a walk overlap
    env.mem.engine_read_extra = 150;
    for (int round = 0; round < 6; round++) begin
      longint first = env.cycle;
      random_traffic(300, lines, 50, 32, 0);
      flush_metadata(int'(cfg.pages() / 32) + 64 * round, 64);
      meetings += path_meetings(first);
      quiet_check($sformatf("tree_walk_race round %0d", round));
    end
    env.mem.engine_read_extra = 0;
    read_all(lines);
    $display(
        "tree_walk_race: %0d times a level-1 node was fetched beside one of its counter blocks and a counter block under it written back",
        meetings);
    env.check(meetings >= 3, "eviction meets walk", $sformatf("%0d times", meetings));
    check_no_fault("tree_walk_race");
  endtask

  // Tamper met in the middle of a walk with FAIL_ON_TAMPER set, while traffic is in flight
  task tree_tamper_fail();
    longint unsigned target = cfg.pages() - 1;
    line_t first = cfg.page_line(target, 0);
    line_t region_lines[$];
    line_t plain_lines[$];
    line_t mixed[$];
    line_t node = cfg.path_line(2, target);
    bit [31:0] status;
    longint start;
    longint fail_first;
    longint drained = -1;
    longint last_before = -1;
    int unsigned fail_writes = 0;
    int unsigned late_writes = 0;
    int unsigned in_flight = 0;
    bit seen = 0;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("tree_tamper_fail");
    env.fail_on_tamper = 1;
    env.protect();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
    footprint(region_lines, 8, 8, 5, 100);
    for (int i = 0; i < 16; i++) plain_lines.push_back(pass_line(i * 7));
    send(write_line(first, any_id()));
    write_all(region_lines);
    flush_metadata(2000);
    read_all(region_lines[0:15]);
    quiet_check("tree_tamper_fail before the corruption");

    // Level 2 of the target corrupted, then the target and a burst of other traffic. Only the
    // update walk of the target's counter block touched its path, early in the flush, so we take
    // the path to be off chip. The walk-reached check below shows whether it was.
    env.mem.flip(node, 9'($urandom_range(511)));
    env.sb.fail_possible = 1;
    env.sb.must_fail[first] = 1;
    start = env.cycle;
    mixed = {region_lines, plain_lines};
    fork
      begin
        env.master.send(read_line(first, any_id()));
        random_traffic(300, mixed, 40, 32, 1);
        env.wait_idle();
      end
      begin
        while (!seen && env.cycle < start + 200_000) begin
          env.wait_cycles(1);
          if (env.keys.vif.irq) begin
            env.sb.fail_irq_cycle = env.cycle + 1;
            env.sb.enter_fail();
            in_flight = env.sb.outstanding();
            seen = 1;
          end
        end

        // STATUS polled until the fail drain is over
        if (seen) begin
          do env.read_status(status); while (status[3] && env.cycle < start + 200_000);
          if (!status[3]) drained = env.cycle;
        end
      end
    join
    env.check(seen && in_flight >= 8, "fail interrupt", $sformatf(
              "raised by the tamper with %0d requests in flight", in_flight));
    env.check(fills_since(cfg.path_line(1, target), start) > 0 && fills_since(node, start) > 0,
              "walk reached", $sformatf("level 1 and level 2 nodes fetched from cycle %0d", start));
    env.read_status(status);
    env.check(status[1:0] == 2'd2 && !status[2], "fail state, keys zeroized", $sformatf(
              "STATUS %h", status));
    expect_fault("tamper mid-walk", 5, 2);
    env.take_event(2, "FAIL");

    // Later region accesses refused, pass-through served
    env.wait_memory_quiet();
    random_traffic(200, mixed, 40, 32, 1);
    read_all(plain_lines);
    env.wait_engine_quiet();

    // Only write-backs handed over before the fail go out, and none after the drain. EVENTS.FAIL
    // and irq_o are each one register behind the first fail cycle, so we count from two cycles
    // before the interrupt.
    fail_first = env.sb.fail_irq_cycle - 2;
    foreach (env.mem.engine_writes[i]) begin
      if (env.mem.engine_writes[i].accepted < fail_first) begin
        last_before = env.mem.engine_writes[i].accepted;
        continue;
      end
      fail_writes++;
      $display("engine write of %h at cycle %0d, fail interrupt at %0d, drain over by %0d",
               env.mem.engine_writes[i].addr, env.mem.engine_writes[i].accepted,
               env.sb.fail_irq_cycle, drained);
      if (drained < 0 || env.mem.engine_writes[i].accepted > drained) late_writes++;
    end
    env.check(seen && drained >= 0, "fail drain", $sformatf(
              "STATUS.CHANGING read 0 at cycle %0d, first fail cycle %0d, last engine write before it at %0d",
              drained,
              fail_first,
              last_before
              ));
    env.check(seen && fail_writes <= 15, "write-backs after fail", $sformatf(
              "%0d engine writes from the first fail cycle, at most 15", fail_writes));
    env.check(seen && late_writes == 0, "no write-back after drain", $sformatf(
              "%0d engine writes after STATUS.CHANGING cleared", late_writes));
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Uniform random full-line traffic over the whole region; the throughput is reported only
  task random_region();
    longint first_cycle;
    longint cycles;
    int unsigned count = 4000;
    int unsigned beats_before = env.sb.reads_done + env.sb.writes_done;
    // Limit from the walks and launch attempts the specification allows ahead at this depth, each
    // walk at the memory model's worst latency
    set_tree_limit("random_region");
    env.protect();
    first_cycle = env.cycle;
    for (int i = 0; i < count; i++) begin
      line_t line = cfg.region_line($urandom_range(32'(cfg.region_bytes() / 64) - 1));
      send($urandom_range(1) != 0 ? write_line(line, any_id()) : read_line(line, any_id()), 64);
    end
    env.wait_idle(400_000);
    cycles = env.cycle - first_cycle;
    $display(
        "random_region: %0d full-line requests over %0d MiB in %0d cycles, %0.1f%% of the port's peak of one beat a cycle",
        count, cfg.region_bytes() >> 20, cycles, 100.0 * 4 * count / real'(cycles));
    env.check(env.sb.reads_done + env.sb.writes_done - beats_before >= count, "random region done",
              $sformatf("%0d responses", env.sb.reads_done + env.sb.writes_done - beats_before));
    check_no_fault("random_region");
  endtask

  // A stream of writes waits for a counter-block fill (walk = 0) or for the fill of the level-1
  // node of its walk (walk = 1), and the memory answers that read with SLVERR. The flush is taken
  // to push the level-1 node out of the cache, and the failing-fill check shows whether it did.
  task fill_error(bit walk);
    string name = walk ? "walk_fill_error" : "ctr_fill_error";
    longint unsigned page = walk ? cfg.pages() - 1 : cfg.pages() - 65;
    line_t failing = cfg.path_line(walk ? 1 : 0, page);
    line_t lines[$];
    bm_tb_req stream[$];
    bm_tb_mem_read fill;
    longint start;
    int unsigned refused = 0;
    int unsigned written = 0;
    int unsigned late = 0;
    int unsigned fills;
    env.protect();
    for (int j = 0; j < 12; j++) lines.push_back(cfg.page_line(page, 5 * j));

    // Older data on four lines, all metadata pushed out
    for (int j = 0; j < 4; j++) send(write_line(lines[j], any_id()));
    env.wait_idle();
    flush_metadata(0);

    // Each write either fails whole or goes through under a later fill
    env.mem.read_inject[failing] = RESP_SLVERR;
    env.mem.engine_read_extra = 300;
    foreach (lines[j]) env.sb.may_fail[lines[j]] = 1;
    env.sb.keep_log = 1;
    env.sb.accepted_log.delete();
    start = env.cycle;
    foreach (lines[j]) begin
      bm_tb_txn t = j < 2 ? shaped(1, lines[j], 50) : write_line(lines[j], any_id());
      env.master.send(t);
    end
    while (!env.master.idle()) env.wait_cycles(1);
    env.sb.may_fail.delete();
    env.wait_idle();
    env.sb.keep_log = 0;
    env.mem.engine_read_extra = 0;
    env.check(!env.mem.read_inject.exists(failing), "failing fill", $sformatf(
              "%s %h read and answered SLVERR", walk ? "level 1 node" : "counter block", failing));
    expect_fault(name, 3, -1);

    // Outcome of every write of the stream
    fill = first_fill(failing, start);
    foreach (lines[j]) begin
      bm_tb_req q = logged(1, lines[j]);
      if (q == null) continue;
      stream.push_back(q);
      if (q.resp == RESP_SLVERR) refused++;
      else if (q.resp == RESP_OKAY) written++;
      if (fill == null || fill.last < 0 || q.accept_cycle > fill.last) late++;
    end
    fills = fills_since(failing, start);
    $display("%s: %0d writes SLVERR, %0d OKAY, %0d fills of %h", name, refused, written, fills,
             failing);
    env.check(stream.size() == 12 && late == 0, "stream accepted", $sformatf(
              "%0d of 12 writes accepted before the failing fill returned", stream.size() - late));
    env.check(refused + written == stream.size(), "stream responses", $sformatf(
              "%0d SLVERR and %0d OKAY of %0d", refused, written, stream.size()));
    env.check(stream.size() > 0 && stream[0].resp == RESP_SLVERR, "first waiting write",
              stream.size() > 0 ? stream[0].describe() : "not accepted");
    env.check(written == 0 || fills >= 2, "new fetch", $sformatf(
              "%0d fills of %h for %0d writes that went through", fills, failing, written));

    // Older data or zeros where a write failed, then the lines work again
    read_all(lines);
    write_all(lines);
    read_all(lines);
    check_no_fault(name);
  endtask

  `include "bm_tb_tests_reenc.svh"
  `include "bm_tb_tests_fail.svh"
  `include "bm_tb_tests_fail_walk.svh"
  `include "bm_tb_tests_tree.svh"
  `include "bm_tb_tests_tree_wb.svh"
  `include "bm_tb_tests_tree_progress.svh"
  `include "bm_tb_tests_tree_age.svh"
  `include "bm_tb_tests_mode.svh"
  `include "bm_tb_tests_stream.svh"
  `include "bm_tb_tests_cover.svh"
  `include "bm_tb_tests_port.svh"
  `include "bm_tb_tests_cover2.svh"
  `include "bm_tb_tests_tag_refill.svh"
  `include "bm_tb_tests_random.svh"
  `include "bm_tb_tests_fail_r.svh"
  `include "bm_tb_tests_fail_b.svh"

  task run(string name);
    int unsigned log2;
    if ($value$plusargs("REGION_LOG2=%d", log2)) cfg.set_size(log2);
    case (name)
      "smoke": smoke();
      "bursts": bursts();
      "passthrough": passthrough();
      "burst_errors": burst_errors();
      "same_line": same_line();
      "id_order": id_order();
      "meta_evict": meta_evict();
      "unwritten": unwritten();
      "dn_errors": dn_errors();
      "tamper": tamper();
      "tamper_fail": tamper_fail();
      "random": random_mix();
      "reset_traffic": reset_traffic();
      "r4": r4();
      "r5": r5();
      "raw_release_after_tag": raw_release(0);
      "raw_counter_after_release": raw_release(1);
      "meta_back_to_back_miss": meta_back_to_back_miss();
      "meta_merge_during_fill": meta_merge_during_fill();
      "clean_evict": clean_evict();
      "new_session": new_session();
      "r8": r8();
      "r10": r10();
      "r11": r11();
      "r12": r12();
      "latency": latency();
      "throughput": throughput();
      "throughput_cold": throughput_cold();
      "throughput_cold_spread": throughput_cold_spread();
      "throughput_cold_pages": throughput_cold_pages();
      "wipe_buffers": wipe_buffers();
      "wipe_buffers_fail": wipe_buffers_fail();
      "fail_partial_writes": fail_partial_writes();
      "partial_write_errors": partial_write_errors();
      "fail_write_states": fail_write_states();
      "fail_mode_change": fail_mode_change();
      "fault_release_capture": fault_release_capture();
      "reenc_zero_held": reenc_zero_held();
      "mac_fill_error": mac_fill_error();
      "dn_read_beat_error": dn_read_beat_error();
      "fail_unsent_requests": fail_unsent_requests();
      "fail_read_behind_fill": fail_read_behind_fill();
      "share_contention": share_contention();
      "ctr_write_refill_error": ctr_write_refill_error();
      "idle_wipe": idle_wipe();
      "idle_b_held": idle_b_held();
      "tag_refill": tag_refill();
      "idle": idle();
      "aes_duty": aes_duty();
      "tree_depth": tree_depth();
      "tree_tamper": tree_tamper();
      "tree_r1": tree_r1();
      "tree_r2": tree_r2();
      "tree_r7": tree_r7();
      "tree_walk_race": tree_walk_race();
      "tree_tamper_fail": tree_tamper_fail();
      "random_region": random_region();
      "tree_cached_walk": tree_cached_walk();
      "tree_cached_tamper": tree_cached_tamper();
      "tree_consistency": tree_consistency();
      "tree_wb_siblings_fresh": tree_wb_siblings_fresh();
      "tree_wb_dirty_parent_in_evict": tree_wb_dirty_parent_in_evict();
      "tree_wb_no_fallback": tree_wb_no_fallback();
      "tree_wb_write_ids": tree_wb_write_ids();
      "tree_wb_replay_written_node": tree_wb_replay_written_node();
      "tree_wb_replay_dirty_on_chip": tree_wb_replay_dirty_on_chip();
      "tree_write_stream": tree_write_stream();
      "tree_wb_insert_before_b": tree_wb_insert_before_b();
      "tree_wb_update_tamper": tree_wb_update_tamper();
      "tree_wb_fail_mid_update": tree_wb_fail_mid_update();
      "tree_wb_reset_mid_update": tree_wb_reset_mid_update();
      "tree_wb_model_claims": tree_wb_model_claims();
      "tree_wb_model_outstanding": tree_wb_model_outstanding();
      "tree_wb_model_locked_entry": tree_wb_model_locked_entry();
      "tree_wb_model_reprobe": tree_wb_model_reprobe();
      "tree_wb_model_pin": tree_wb_model_pin();
      "tree_age_inherit": tree_age_inherit();
      "tree_random": tree_random();
      "tree_progress_oldest_update": tree_progress_oldest("tree_progress_oldest_update", 0);
      "tree_progress_oldest_verify": tree_progress_oldest("tree_progress_oldest_verify", 1);
      "tree_progress_insert_wait": tree_progress_insert_wait();
      "tree_progress_siblings": tree_progress_siblings();
      "tree_progress_fail_insert": tree_progress_fail_insert();
      "tree_progress_pin": tree_progress_pin();
      "tree_progress_three_requests": tree_progress_three_requests();
      "tree_progress_full_buffer": tree_progress_full_buffer();
      "ctr_fill_error": fill_error(0);
      "walk_fill_error": fill_error(1);
      "reenc_basic": reenc_basic();
      "reenc_reads_in_flight": reenc_reads_in_flight();
      "reenc_sixteen_writes": reenc_sixteen_writes();
      "reenc_older_pending": reenc_older_pending();
      "reenc_second_overflow": reenc_second_overflow();
      "reenc_held_read_reissue": reenc_held_read_reissue();
      "reenc_partial_overflow": reenc_partial_overflow();
      "reenc_partial_merge_held": reenc_partial_merge_held();
      "reenc_tampered_line": reenc_tampered_line();
      "reenc_counter_block_tampered": reenc_counter_block_tampered();
      "reenc_reset": reenc_reset();
      "reenc_major_wrap": reenc_major_wrap();
      "reenc_random": reenc_random();
      "fail_during_reenc": fail_during_reenc();
      "reenc_final_write_error": reenc_final_write_error();
      "fail_withdraws_writebacks": fail_withdraws_writebacks();
      "decrypted_counter": decrypted_counter();
      "mode_change_traffic": mode_change_traffic();
      "fail_reenc_aw": fail_reenc_aw();
      "random_hot": random_hot();
      "fail_walk_wait": fail_walk_wait();
      "fail_r_window": fail_r_window();
      "fail_b_window": fail_b_window();
      default: env.check(0, "test name", $sformatf("unknown test %s", name));
    endcase
    env.wait_idle();
    env.wait_engine_quiet();
    end_check(name);
    env.summary();
  endtask
endclass
