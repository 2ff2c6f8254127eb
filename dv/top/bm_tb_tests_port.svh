// Tests of metadata fill errors, fail-state traffic, read-beat errors and STATUS.IDLE, members
// of bm_tb_tests

localparam int unsigned FAULT_DATA_ERROR = 2;
localparam int unsigned FAULT_META_READ_ERROR = 3;

// fail_i first sampled high at the edge that ends cycle t makes cycle t + 3 the first fail cycle
localparam int unsigned FAIL_INPUT_DELAY = 3;

// BREADY-high cycles within which a write in flight at the fail gets its B
localparam int unsigned FAIL_B_LIMIT = 64;

// Downstream address offers and upstream BREADY, sampled in the middle of every cycle
bit port_watching;
longint port_offer_cycle[$];
bit port_offer_write[$];
bit [7:0] port_offer_id[$];
bit [39:0] port_offer_addr[$];
longint port_bready_count[longint];
longint port_dn_b_cycle[longint];

// Port helpers

function bm_tb_txn partial_write(line_t line, bit [5:0] id);
  bm_tb_txn t = write_line(line, id);
  t.fill(60);
  t.wstrb[0][0] = 1'b0;
  return t;
endfunction

function void port_clear();
  port_offer_cycle.delete();
  port_offer_write.delete();
  port_offer_id.delete();
  port_offer_addr.delete();
  port_bready_count.delete();
  port_dn_b_cycle.delete();
endfunction

// An AR or AW counts as newly offered in the first cycle its VALID is high, and again only after
// a handshake. The downstream B of every logged protected write is noted in its cycle too.
task port_watch();
  bit ar_waiting = 0;
  bit aw_waiting = 0;
  longint bready_total = 0;
  port_watching = 1;
  while (port_watching) begin
    @(negedge env.up.clk);
    #1;
    if (env.up.bready) bready_total++;
    port_bready_count[env.cycle] = bready_total;
    if (env.dn.arvalid && !ar_waiting) begin
      port_offer_cycle.push_back(env.cycle);
      port_offer_write.push_back(0);
      port_offer_id.push_back(env.dn.arid);
      port_offer_addr.push_back(env.dn.araddr);
    end
    if (env.dn.awvalid && !aw_waiting) begin
      port_offer_cycle.push_back(env.cycle);
      port_offer_write.push_back(1);
      port_offer_id.push_back(env.dn.awid);
      port_offer_addr.push_back(env.dn.awaddr);
    end
    ar_waiting = env.dn.arvalid && !env.dn.arready;
    aw_waiting = env.dn.awvalid && !env.dn.awready;
    foreach (env.sb.accepted_log[i]) begin
      bm_tb_req q = env.sb.accepted_log[i];
      if (q.write && q.dn_b_seen && !port_dn_b_cycle.exists(q.seq))
        port_dn_b_cycle[q.seq] = env.cycle;
    end
  end
endtask

// Region data traffic has the downstream ID {2'b00, upstream ID}
function bit port_data_offer(int k);
  return port_offer_id[k][7:6] == 2'b00 && cfg.in_region(port_offer_addr[k]);
endfunction

// The request's own downstream read or write offered from its acceptance up to the given cycle
function bit port_offered_by(bm_tb_req q, longint last);
  foreach (port_offer_cycle[k])
  if (port_data_offer(
          k
      ) && port_offer_id[k][5:0] == q.id && line_of(
          port_offer_addr[k]
      ) == q.line && port_offer_cycle[k] >= q.accept_cycle && port_offer_cycle[k] <= last)
    return 1;
  return 0;
endfunction

function bit port_in_flight(bm_tb_req q, longint fail_cycle);
  return q.accept_cycle <= fail_cycle && (q.done_cycle == 0 || q.done_cycle >= fail_cycle);
endfunction

function longint port_bready_between(longint first, longint last);
  if (!port_bready_count.exists(first) || !port_bready_count.exists(last)) return -1;
  return port_bready_count[last] - port_bready_count[first];
endfunction

// The request's own downstream write offered from its acceptance up to the given cycle
function bit port_write_offered_by(bm_tb_req q, longint last);
  foreach (port_offer_cycle[k])
  if (port_offer_write[k] && port_data_offer(
          k
      ) && port_offer_id[k][5:0] == q.id && line_of(
          port_offer_addr[k]
      ) == q.line && port_offer_cycle[k] >= q.accept_cycle && port_offer_cycle[k] <= last)
    return 1;
  return 0;
endfunction

// Start of the B bound of a write in flight at the fail: the first fail cycle, its last W beat,
// the response to its own downstream read or write if that was offered by then, or the B of the
// write before it with the same ID. The downstream write's B is known only while port_watch runs.
function longint port_b_base(bm_tb_req q, longint fail_cycle);
  longint base = fail_cycle;
  if (q.data_done && q.data_cycle > base) base = q.data_cycle;
  if (q.dn_matched && q.dn_offer <= fail_cycle && q.dn_last > base) base = q.dn_last;
  if (port_write_offered_by(q, fail_cycle) && port_dn_b_cycle.exists(q.seq)) begin
    if (port_dn_b_cycle[q.seq] > base) base = port_dn_b_cycle[q.seq];
  end
  foreach (env.sb.accepted_log[i]) begin
    bm_tb_req w = env.sb.accepted_log[i];
    if (w.write && w.id == q.id && w.seq < q.seq && w.done_cycle > base) base = w.done_cycle;
  end
  return base;
endfunction

// Metadata fill errors

// The MAC-line fill of a write is answered SLVERR. The write must get SLVERR and leave its
// line's counter alone, so the line reads as before and its next write uses the next minor.
task mac_fill_failed_write(string name, line_t line, bit partial);
  line_t mac = cfg.mac_line(line);
  int unsigned errors_before = env.sb.error_responses;
  bm_tb_txn t = partial ? partial_write(line, 6'(5 + partial)) : write_line(line, 6'(3));
  env.mem.read_inject[mac] = RESP_SLVERR;
  env.sb.must_fail[line]   = 1;
  send(t);
  env.wait_idle();
  env.sb.must_fail.delete(line);
  env.check(!env.mem.read_inject.exists(mac), {name, ", MAC line read"}, $sformatf(
            "MAC line %h %s", mac, env.mem.read_inject.exists(mac) ? "never read" : "read, SLVERR"
            ));
  env.check(env.sb.error_responses - errors_before == 1, {name, ", write answered SLVERR"},
            $sformatf("%0d error responses", env.sb.error_responses - errors_before));
  expect_fault_at(name, FAULT_META_READ_ERROR, {mac, 6'b0});
  env.apb.write_ok(REG_EVENTS, 32'h2);
endtask

// Reads of the lines return what was there before the failed writes, with OKAY
task mac_fill_read_back(string name, line_t lines[$]);
  int unsigned errors_before = env.sb.error_responses;
  bit [31:0] info;
  bit [39:0] addr;
  foreach (lines[i]) send(read_line(lines[i], 6'(20 + i)));
  env.wait_idle();
  env.check(env.sb.error_responses == errors_before, {name, ", lines read back"}, $sformatf(
            "%0d of %0d reads answered with an error",
            env.sb.error_responses - errors_before,
            lines.size()
            ));
  check_no_fault({name, ", read back"});

  // Released, so that the next failed write records its own fault
  read_fault(info, addr);
  env.apb.write_ok(REG_EVENTS, 32'h2);
endtask

// Full writes after the failed ones must use the minor after the last one written
task mac_fill_next_minor(string name, line_t lines[$], int unsigned minor);
  foreach (lines[i]) send(write_line(lines[i], 6'(30 + i)));
  env.wait_idle();
  foreach (lines[i])
    env.check(counter_of(lines[i]) == {48'd0, 7'(minor)}, {name, ", next minor"}, $sformatf(
              "line %h written under %s, expected 0/%0d", lines[i], counter_text(lines[i]), minor));
endtask

// A full and a partial write to never-written lines, then to lines written once whose MAC line
// has left the cache, each with its MAC-line fill answered SLVERR
task mac_fill_error();
  string name = "mac_fill_error";
  line_t fresh[$];
  line_t written[$];
  fresh.push_back(page_line(9000, 9));
  fresh.push_back(page_line(9001, 17));
  written.push_back(page_line(9002, 3));
  written.push_back(page_line(9002, 4));
  env.protect();

  mac_fill_failed_write({name, " full, never written"}, fresh[0], 0);
  mac_fill_failed_write({name, " partial, never written"}, fresh[1], 1);
  mac_fill_read_back({name, " never written"}, fresh);

  // Both written lines share one MAC line, which full writes to other pages push out
  write_all(written);
  evict_mac_line(cfg.mac_line(written[0]), 1, 100);
  mac_fill_failed_write({name, " full, written"}, written[0], 0);
  mac_fill_failed_write({name, " partial, written"}, written[1], 1);
  mac_fill_read_back({name, " written"}, written);

  mac_fill_next_minor({name, " never written"}, fresh, 1);
  mac_fill_next_minor({name, " written"}, written, 2);
  read_all({fresh, written});
  check_no_fault(name);
endtask

// Read errors on one beat

// A data read or a merge read whose downstream read has an error on one beat only. The request
// gets the error on every beat (SLVERR for the partial write), and the fault is recorded with the
// line's address and the request's ID.
task dn_read_beat_error();
  string name;
  line_t lines[$];
  int unsigned beats[6] = '{0, 1, 2, 3, 2, 1};
  bit [1:0] codes[6] = '{
      RESP_SLVERR,
      RESP_SLVERR,
      RESP_SLVERR,
      RESP_SLVERR,
      RESP_DECERR,
      RESP_SLVERR
  };
  for (int j = 0; j < 8; j++) lines.push_back(page_line(60, 8 * j + 1));
  env.protect();
  write_all(lines);
  env.wait_memory_quiet();
  check_no_fault("dn_read_beat_error, before");

  foreach (beats[round]) begin
    bit partial = round == 5;
    bit [5:0] id = 6'(11 + round);
    line_t line = lines[round];
    bit [39:0] line_addr = {line, 6'b0};
    bit recorded;
    int unsigned errors_before = env.sb.error_responses;
    bit [31:0] events;
    bit [31:0] info;
    bit [39:0] addr;
    name = $sformatf(
        "dn_read_beat_error %s, %s on beat %0d",
        partial ? "merge read" : "read",
        codes[round] == RESP_SLVERR ? "SLVERR" : "DECERR",
        beats[round]
    );
    env.mem.read_inject[line] = codes[round];
    env.mem.read_inject_beat[line] = beats[round];
    send(partial ? partial_write(line, id) : read_line(line, id));
    env.wait_idle();
    env.check(!env.mem.read_inject.exists(line), {name, ", line read"}, $sformatf(
              "line %h read downstream", line));
    env.check(env.sb.error_responses - errors_before == 1, {name, ", error response"}, $sformatf(
              "%0d error responses", env.sb.error_responses - errors_before));
    env.apb.read_ok(REG_EVENTS, events);
    read_fault(info, addr);
    recorded = info[0] && info[4:1] == 4'(FAULT_DATA_ERROR) && info[5] == partial &&
        info[11:6] == id && addr == line_addr;
    env.check(events[1] && recorded, {name, ", fault record"}, $sformatf(
              "EVENTS %h FAULT_INFO %h FAULT_ADDR %h, expected type %0d write %0d ID %0d at %h",
              events,
              info,
              addr,
              FAULT_DATA_ERROR,
              partial,
              id,
              line_addr
              ));
    env.apb.write_ok(REG_EVENTS, 32'h2);
  end

  // The lines stay good
  read_all(lines);
  check_no_fault("dn_read_beat_error, after");
endtask

// Requests in flight at the fail

// fail_i rises while reads, full writes and partial writes to written lines wait downstream or
// inside the block, with memory answering after 200 cycles. Each round raises it at another
// distance from the first write's AW, early in rounds with merge reads and later in rounds of
// full writes, whose downstream writes leave one by one. From the cycle after the first fail
// cycle no region data read or write may be newly offered downstream, and every write in flight
// gets its B within FAIL_B_LIMIT BREADY-high cycles of the bound's start.
task fail_unsent_requests();
  int unsigned delays[$];
  line_t lines[$];
  int unsigned rounds_reached = 0;
  int unsigned late_reads = 0;
  int unsigned late_writes = 0;
  for (int page = 5; page < 7; page++)
    for (int j = 0; j < 32; j++) lines.push_back(page_line(page, j));
  for (int i = 0; i < 13; i++) begin
    delays.push_back(2 + 4 * i);
    delays.push_back(60 + 10 * i);
  end

  foreach (delays[round]) begin
    string name = $sformatf("fail_unsent_requests round %0d", round);
    bit full_only = round % 2 != 0;
    bm_tb_txn anchor;
    longint raise_cycle;
    longint fail_cycle;
    int unsigned late_offers = 0;
    int unsigned in_flight = 0;
    int unsigned unsent = 0;
    int unsigned late_bs = 0;
    longint worst_b = 0;
    string late_detail = "";
    string b_detail = "";

    env.protect();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
    write_all(lines);
    env.wait_memory_quiet();
    env.mem.latency_min = 200;
    env.mem.latency_max = 200;

    // In odd rounds the memory takes AR, AW and W at half rate, so that the block's downstream
    // requests queue inside it
    env.mem.ready_percent = full_only ? 50 : 100;
    env.sb.fail_possible = 1;
    env.sb.keep_log = 1;
    env.sb.accepted_log.delete();
    port_clear();
    fork
      port_watch();
    join_none

    // A write to line 5 of page 5, full writes right behind it, then reads and writes of other
    // lines. The writes are partial ones and full ones in even rounds, and full ones only in odd
    // rounds, which keeps the full writes from queueing behind merge reads.
    anchor = full_only ? write_line(page_line(5, 5), 1) : partial_write(page_line(5, 5), 1);
    env.master.send(anchor);
    for (int k = 0; k < 3; k++) env.master.send(write_line(page_line(6, 26 + k), 6'(40 + k)));
    for (int k = 0; k < 18; k++) begin
      line_t line = page_line(5 + k % 2, 8 + k);
      bm_tb_txn t;
      case (k % 3)
        0: t = read_line(line, 6'(2 + k));
        1: t = write_line(line, 6'(2 + k));
        default: t = full_only ? write_line(line, 6'(2 + k)) : partial_write(line, 6'(2 + k));
      endcase
      t.gap = $urandom_range(6);
      env.master.send(t);
    end
    while (!anchor.aw_done) env.wait_cycles(1);
    while (env.cycle < anchor.aw_cycle + longint'(delays[round])) env.wait_cycles(1);
    raise_cycle = env.cycle;
    env.keys.vif.fail = 1;
    fail_cycle = raise_cycle + 1 + longint'(FAIL_INPUT_DELAY);
    watch_fail(20_000);
    env.wait_idle();
    env.wait_memory_quiet();
    port_watching = 0;
    env.sb.keep_log = 0;
    env.mem.ready_percent = 100;
    default_latency();
    $display(
        "%s: fail_i raised at cycle %0d, %0d after the first write's AW, first fail cycle %0d, interrupt seen at %0d",
        name, raise_cycle, raise_cycle - anchor.aw_cycle, fail_cycle, fail_irq_seen);
    env.check(fail_irq_seen >= 0 && fail_irq_seen - raise_cycle <= 8, {name, ", fail interrupt"},
              $sformatf(
              "fail_i raised at cycle %0d, interrupt seen at %0d", raise_cycle, fail_irq_seen));

    // No region data AR or AW newly offered after the first fail cycle
    foreach (port_offer_cycle[k])
    if (port_data_offer(k) && port_offer_cycle[k] > fail_cycle) begin
      if (port_offer_write[k]) late_writes++;
      else late_reads++;
      if (late_offers++ == 0)
        late_detail = $sformatf(
            ", first %s ID %h addr %h at cycle %0d, %0d after the first fail cycle",
            port_offer_write[k] ? "AW" : "AR",
            port_offer_id[k],
            port_offer_addr[k],
            port_offer_cycle[k],
            port_offer_cycle[k] - fail_cycle
        );
    end
    env.check(late_offers == 0, {name, ", nothing new offered"}, $sformatf(
              "%0d region data reads and writes offered downstream after the first fail cycle%s",
              late_offers,
              late_detail
              ));

    // Every write in flight answered within the bound, counted in BREADY-high cycles
    foreach (env.sb.accepted_log[i]) begin
      bm_tb_req q = env.sb.accepted_log[i];
      longint   base;
      longint   waited;
      if (!port_in_flight(q, fail_cycle)) continue;
      in_flight++;
      if (!port_offered_by(q, fail_cycle)) unsent++;
      if (!q.write) continue;
      base   = port_b_base(q, fail_cycle);
      waited = q.done_cycle > 0 ? port_bready_between(base, q.done_cycle) : -1;
      if (waited > worst_b) worst_b = waited;
      if (waited < 0 || waited > longint'(FAIL_B_LIMIT)) begin
        if (late_bs++ == 0)
          b_detail = $sformatf(
              ", first %s, bound from cycle %0d, B at cycle %0d", q.describe(), base, q.done_cycle
          );
      end
    end
    env.check(late_bs == 0, {name, ", B within the bound"}, $sformatf(
              "%0d writes answered later than %0d BREADY-high cycles after the bound's start, worst %0d%s",
              late_bs,
              FAIL_B_LIMIT,
              worst_b,
              b_detail
              ));
    $display(
        "%s: %0d requests in flight at the first fail cycle, %0d without their own downstream read or write offered",
        name, in_flight, unsent);
    if (unsent > 0) rounds_reached++;

    check_fail_status(name);
    expect_fault_at(name, FAULT_FAIL_INPUT, '0, 1);
    env.keys.vif.fail = 0;
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
    leave_fail(name);
  end
  $display(
      "fail_unsent_requests: %0d reads and %0d writes offered downstream after the first fail cycle in %0d rounds",
      late_reads, late_writes, delays.size());
  env.check(rounds_reached == delays.size(), "fail_unsent_requests, case reached", $sformatf(
            "%0d of %0d rounds had requests in flight at the fail with nothing offered downstream",
            rounds_reached,
            delays.size()
            ));
endtask

// STATUS.IDLE

// STATUS polled through a leave of protected mode right after 20 writes. IDLE must never read 1
// while the tracker wipes its buffers or the change is running.
task idle_wipe();
  string name = "idle_wipe";
  bit [31:0] status;
  bit [31:0] last_status = '1;
  int unsigned polls = 0;
  int unsigned wiping = 0;
  int unsigned with_wiping = 0;
  int unsigned with_changing = 0;
  string trace = "";
  line_t lines[$];
  for (int j = 0; j < 20; j++) lines.push_back(page_line(70 + j / 8, 3 * (j % 8)));
  env.protect();
  foreach (lines[i]) send(write_line(lines[i], any_id()));
  env.wait_idle();

  env.apb.write_ok(REG_CTRL, 32'h1);
  env.sb.request_mode(MODE_BYPASS, env.cycle);
  do begin
    env.read_status(status);
    polls++;
    if (status[5]) wiping++;
    if (status[4] && status[5]) with_wiping++;
    if (status[4] && status[3]) with_changing++;
    if (status != last_status) trace = {trace, $sformatf(" %0d:%h", env.cycle, status)};
    last_status = status;
  end while ((status[3] || status[1:0] != 2'd0) && polls < 5000);
  $display("%s: %0d polls, STATUS by cycle%s", name, polls, trace);
  env.check(!status[3] && status[1:0] == 2'd0, {name, ", bypass"}, $sformatf(
            "STATUS %h after %0d polls", status, polls));
  env.check(wiping > 0, {name, ", wipe seen"}, $sformatf("%0d polls read WIPING", wiping));
  env.check(with_wiping == 0 && with_changing == 0, {name, ", IDLE clear"}, $sformatf(
            "%0d polls read IDLE with WIPING and %0d IDLE with CHANGING", with_wiping, with_changing
            ));
  env.take_event(3, {name, ", MODE_DONE"});
  env.sb.engine_allowed = 0;
  read_all(lines[0:3]);
endtask

// A write's B offered while BREADY is held low. The write is outstanding until its B handshake,
// so IDLE must stay clear, and a leave of protected mode must not zeroize the keys before the B
// is taken.
task idle_b_held();
  string name = "idle_b_held";
  line_t line = page_line(80, 4);
  bm_tb_req writer;
  bit [31:0] status;
  longint offered;
  longint keys_gone = -1;
  int unsigned polls = 0;
  int unsigned idle_polls = 0;
  int unsigned wrong_polls = 0;
  int unsigned waited = 0;
  bit b_waited = 1;
  string detail = "";
  env.protect();
  env.sb.keep_log = 1;
  env.sb.accepted_log.delete();
  env.master.hold_bready = 1;
  send(write_line(line, 7));
  while (!env.up.bvalid && waited++ < 5000) env.wait_cycles(1);
  offered = env.cycle;
  env.check(env.up.bvalid, {name, ", B offered"}, $sformatf("B offered at cycle %0d", offered));
  if (env.sb.accepted_log.size() == 0) begin
    env.check(0, {name, ", write accepted"}, "no write accepted");
    return;
  end
  writer = env.sb.accepted_log[0];

  // IDLE clear while the B waits
  env.wait_cycles(64);
  for (int i = 0; i < 8; i++) begin
    env.read_status(status);
    if (status[4]) idle_polls++;
  end
  env.check(idle_polls == 0 && env.up.bvalid, {name, ", IDLE clear"}, $sformatf(
            "%0d of 8 polls read IDLE with the B offered since cycle %0d, STATUS %h",
            idle_polls,
            offered,
            status
            ));

  // A leave of protected mode waits for the B, keys and mode untouched
  env.apb.write_ok(REG_CTRL, 32'h1);
  env.sb.request_mode(MODE_BYPASS, env.cycle);
  while (polls < 60) begin
    env.read_status(status);
    polls++;
    b_waited &= env.up.bvalid;
    if (status[4] || !status[2] || !status[3] || status[1:0] != 2'd1) begin
      if (wrong_polls++ == 0)
        detail = $sformatf(", first STATUS %h at cycle %0d", status, env.cycle);
    end
  end
  env.check(b_waited && wrong_polls == 0, {name, ", leave waits for the B"}, $sformatf(
            "%0d of %0d polls not protected, keys ready, changing and not idle%s",
            wrong_polls,
            polls,
            detail
            ));

  env.master.hold_bready = 0;
  polls = 0;
  do begin
    env.read_status(status);
    polls++;
    if (!status[2] && keys_gone < 0) keys_gone = env.cycle;
  end while ((status[3] || status[1:0] != 2'd0) && polls < 5000);
  env.sb.keep_log = 0;
  env.check(!status[3] && status[1:0] == 2'd0 && !status[2], {name, ", bypass"}, $sformatf(
            "STATUS %h after %0d polls", status, polls));
  env.check(
      writer.done_cycle > 0 && keys_gone > writer.done_cycle, {name, ", keys kept"}, $sformatf(
      "B taken at cycle %0d, KEYS_READY first read 0 at cycle %0d", writer.done_cycle, keys_gone));
  env.take_event(3, {name, ", MODE_DONE"});
  env.sb.engine_allowed = 0;
endtask
