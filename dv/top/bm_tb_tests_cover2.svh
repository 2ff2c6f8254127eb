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
