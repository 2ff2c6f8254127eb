// Tests of rare write-tracker and control states, members of bm_tb_tests

// Region writes of a round answered SLVERR, counted from the scoreboard
int unsigned cover_errors_before;

function bm_tb_txn single_beat_write(line_t line, int unsigned w_delay);
  bm_tb_txn t = new(1, any_id(), {line, 6'b0}, 0, 4, BURST_INCR);
  t.fill();
  t.w_delay = w_delay;
  return t;
endfunction

// fail_i raised in the cycle the test chooses, then the fail state is left by a reset
task cover_fail_round(string name, longint raise_cycle);
  env.keys.vif.fail = 1;
  watch_fail(20_000);
  env.check(fail_irq_seen >= 0 && fail_irq_seen - raise_cycle <= 8, {name, ", fail interrupt"},
            $sformatf(
            "fail_i raised at cycle %0d, interrupt seen at %0d", raise_cycle, fail_irq_seen));
  env.wait_idle();
  check_fail_status(name);
  expect_fault_at(name, FAULT_FAIL_INPUT, '0, 1);
  env.keys.vif.fail = 0;
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
  leave_fail(name);
endtask

// fail_i meets writes in three states: partial writes to never-written lines that wait for
// their data with a zero counter, and full writes that wait for the downstream AW. A full write
// whose new tag the metadata cache cannot store is then answered SLVERR.
task fail_write_states();
  string name;
  line_t lines[$];
  line_t mac;
  bit mac_read;
  int unsigned errors;
  int unsigned outstanding;
  int unsigned writes_before;
  longint raise_cycle;

  // Partial writes with a zero counter wait for their data when fail_i comes
  name = "fail_write_states zero counter";
  footprint(lines, 2, 4, 1, 300);
  env.protect();
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
  env.sb.fail_possible = 1;
  data_reads.delete();
  fork
    watch_data_reads();
  join_none
  cover_errors_before = env.sb.error_responses;
  foreach (lines[i]) env.master.send(single_beat_write(lines[i], 4000));
  env.wait_cycles(2000);
  watching = 0;
  outstanding = env.sb.outstanding();
  env.check(outstanding == lines.size() && data_reads.size() == 0, {name, ", writes waiting"},
            $sformatf(
            "%0d of %0d writes outstanding and %0d lines read downstream at fail_i",
            outstanding,
            lines.size(),
            data_reads.size()
            ));
  raise_cycle = env.cycle;
  cover_fail_round(name, raise_cycle);
  errors = env.sb.error_responses - cover_errors_before;
  env.check(errors == lines.size(), {name, ", answered SLVERR"}, $sformatf(
            "%0d of %0d writes answered SLVERR", errors, lines.size()));

  // Full writes held before the downstream AW when fail_i comes
  name = "fail_write_states held AW";
  footprint(lines, 2, 4, 1, 310);
  env.protect();
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
  write_all(lines);
  env.wait_memory_quiet();
  env.sb.fail_possible = 1;
  cover_errors_before = env.sb.error_responses;
  writes_before = env.mem.writes_total;
  env.mem.ready_percent = 0;
  foreach (lines[i]) env.master.send(write_line(lines[i], any_id()));
  env.wait_cycles(1500);
  outstanding = env.sb.outstanding();
  env.check(outstanding == lines.size() && env.mem.writes_total == writes_before, {
            name, ", writes waiting"}, $sformatf(
            "%0d of %0d writes outstanding and %0d downstream writes accepted at fail_i",
            outstanding,
            lines.size(),
            env.mem.writes_total - writes_before
            ));
  raise_cycle = env.cycle;
  fork
    begin
      env.wait_cycles(40);
      env.mem.ready_percent = 100;
    end
  join_none
  cover_fail_round(name, raise_cycle);
  errors = env.sb.error_responses - cover_errors_before;
  env.check(errors == lines.size(), {name, ", answered SLVERR"}, $sformatf(
            "%0d of %0d writes answered SLVERR", errors, lines.size()));

  // The MAC line of a never-written page is read for the new tag and memory answers SLVERR
  name = "fail_write_states tag write error";
  footprint(lines, 1, 1, 1, 320);
  mac = cfg.mac_line(lines[0]);
  env.protect();
  env.mem.read_inject[mac] = RESP_SLVERR;
  env.sb.may_fail[lines[0]] = 1;
  cover_errors_before = env.sb.error_responses;
  send(write_line(lines[0], any_id()));
  env.wait_idle();
  env.sb.may_fail.delete();
  errors   = env.sb.error_responses - cover_errors_before;
  mac_read = !env.mem.read_inject.exists(mac);
  env.check(mac_read && errors == 1, {name, ", answered SLVERR"}, $sformatf(
            "MAC line %h read with SLVERR %0d, writes answered SLVERR %0d", mac, mac_read, errors));
  expect_fault(name, 3, -1);
endtask

// fail_i raised while a disable waits for held traffic to drain. The fail state takes over the
// change, which leaves the block in the fail state rather than in bypass.
task fail_mode_change();
  string name = "fail_mode_change";
  line_t lines[$];
  bit [31:0] status;
  longint raise_cycle;
  footprint(lines, 2, 4, 1, 330);
  env.protect();
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
  write_all(lines);
  env.wait_memory_quiet();
  env.sb.fail_possible  = 1;

  env.mem.valid_percent = 0;
  mode_send_held(lines[0:3], lines[4:7]);
  mode_wait_held(name, 4, 4);
  env.apb.write_ok(REG_CTRL, 32'h1);
  env.read_status(status);
  env.check(status[3], {name, ", changing"}, $sformatf(
            "STATUS %h with %0d requests held", status, env.sb.outstanding()));

  raise_cycle = env.cycle;
  fork
    begin
      env.wait_cycles(30);
      env.mem.valid_percent = 100;
    end
  join_none
  cover_fail_round(name, raise_cycle);
endtask

// Fault records read back to back while reads of tampered lines keep raising tag faults, so that
// faults also land in the cycle of the read that releases a record
task fault_release_capture();
  string name = "fault_release_capture";
  line_t lines[$];
  bit tampered[line_t];
  bit [31:0] info;
  bit [39:0] addr;
  bit [31:0] low;
  bit [31:0] high;
  int unsigned records = 0;
  int unsigned wrong = 0;
  int unsigned errors;
  bit sending = 1;
  env.protect();
  footprint(lines, 2, 16, 1, 340);
  write_all(lines);
  env.wait_memory_quiet();
  foreach (lines[i]) begin
    env.mem.flip(lines[i], 9'($urandom_range(511)));
    env.sb.mark_bad(lines[i]);
    tampered[lines[i]] = 1;
  end
  quick_memory();
  cover_errors_before = env.sb.error_responses;

  fork
    begin
      for (int k = 0; k < 600; k++) begin
        send(read_line(lines[$urandom_range(lines.size()-1)], any_id()), 32);
      end
      env.wait_idle();
      sending = 0;
    end
  join_none
  // INFO first, so that the address belongs to the record that the last read releases
  while (sending) begin
    env.apb.read_ok(REG_FAULT_INFO, info);
    if (!info[0]) continue;
    env.apb.read_ok(REG_FAULT_ADDR_LO, low);
    env.apb.read_ok(REG_FAULT_ADDR_HI, high);
    addr = {high[7:0], low};
    records++;
    if (info[4:1] != 4'd1 || !tampered.exists(line_of(addr))) begin
      if (wrong++ == 0) $display("%s: record FAULT_INFO %h FAULT_ADDR %h", name, info, addr);
    end
  end
  default_latency();
  errors = env.sb.error_responses - cover_errors_before;
  env.check(errors == 600, {name, ", reads answered SLVERR"}, $sformatf(
            "%0d of 600 reads of tampered lines answered SLVERR", errors));
  env.check(records > 100 && wrong == 0, {name, ", fault records"}, $sformatf(
            "%0d records released, %0d not a tag mismatch of a tampered line", records, wrong));
  env.apb.write_ok(REG_EVENTS, 32'h2);
endtask

// The page of a partial write that waits for its data with a zero counter is blocked by an
// overflow of another line. The write looks its counter up again after the release. The
// overflowing write goes first and holds its data back for a while, because W beats follow
// the AW order.
task reenc_zero_held();
  int page = 23;
  line_t hot = page_line(page, 0);
  line_t hot_only[$];
  int unsigned held = 0;
  reenc_protect();
  hot_only.push_back(hot);
  quick_memory();
  raise_minors(hot_only, 127);

  for (int round = 0; round < 3; round++) begin
    string name = $sformatf("reenc_zero_held round %0d", round);
    line_t fresh = page_line(page, 10 + round);
    int unsigned rewrites_before = engine_writes(hot);
    bit waiting = 0;
    bm_tb_txn overflow;
    longint start;
    default_latency();
    overflow = write_line(hot, any_id());
    overflow.w_delay = 1000;
    send(overflow);
    send(single_beat_write(fresh, 4000));

    // The partial write still waits for its data when the page's rewrite reaches memory
    start = env.cycle;
    while (engine_writes(hot) == rewrites_before && env.cycle < start + 3000) env.wait_cycles(1);
    for (int id = 0; id < 64; id++)
    foreach (env.sb.wr_q[id][i]) if (env.sb.wr_q[id][i].line == fresh) waiting = 1;
    $display("%s: rewrite of the hot line at cycle %0d, partial write %0s", name, env.cycle,
             waiting ? "waiting" : "done");
    if (engine_writes(hot) > rewrites_before && waiting) held++;
    env.wait_idle();
    env.wait_memory_quiet();
    send(read_line(fresh, any_id()));
    send(read_line(hot, any_id()));
    env.wait_idle();

    quick_memory();
    if (round < 2) raise_minors(hot_only, 126);
  end
  env.check(held == 3, "reenc_zero_held, partial writes held", $sformatf(
            "%0d of 3 partial writes still waited for their data when the page was rewritten", held
            ));
  check_no_fault("reenc_zero_held");
endtask
