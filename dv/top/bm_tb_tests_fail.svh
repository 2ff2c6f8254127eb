// Fail-state and byte-counter tests, members of bm_tb_tests

localparam int unsigned FAULT_WRITEBACK_ERROR = 4;
localparam int unsigned FAULT_FAIL_INPUT = 9;
localparam int unsigned FAIL_WRITE_LIMIT = 17;

// Fail watch of the current round
longint fail_irq_seen;
longint fail_drained;
longint changing_last;
int unsigned fail_in_flight;

// Byte counters at the last reading
longint unsigned decrypted_seen;
longint unsigned validated_seen;

// Fail-state helpers

// The fail interrupt is two registers behind the first fail cycle, as in tree_tamper_fail
task wait_fail_irq(longint limit);
  longint start = env.cycle;
  fail_irq_seen  = -1;
  fail_drained   = -1;
  changing_last  = -1;
  fail_in_flight = 0;
  while (!env.keys.vif.irq && env.cycle < start + limit) env.wait_cycles(1);
  if (!env.keys.vif.irq) return;
  fail_irq_seen = env.cycle;
  env.sb.fail_irq_cycle = env.cycle + 1;
  env.sb.enter_fail();
  fail_in_flight = env.sb.outstanding();
endtask

// STATUS polled until the fail drain is over
task wait_fail_drain(longint limit);
  bit [31:0] status;
  longint start = env.cycle;
  if (fail_irq_seen < 0) return;
  do begin
    env.read_status(status);
    if (status[3]) changing_last = env.cycle;
  end while (status[3] && env.cycle < start + limit);
  if (!status[3]) fail_drained = env.cycle;
endtask

task watch_fail(longint limit);
  wait_fail_irq(limit);
  wait_fail_drain(limit);
endtask

function longint first_fail_cycle();
  return env.sb.fail_irq_cycle - 2;
endfunction

function bit engine_aw_offered();
  return env.dn.awvalid && env.dn.awid[7];
endfunction

// Engine writes from the first fail cycle, by source, and none once the drain is over
task check_fail_writes(string name, output int unsigned after);
  int unsigned late = 0;
  int unsigned by_source[4] = '{0, 0, 0, 0};
  after = 0;
  foreach (env.mem.engine_writes[i]) begin
    bm_tb_mem_write w = env.mem.engine_writes[i];
    if (w.accepted < first_fail_cycle()) continue;
    after++;
    by_source[w.id[5:4]]++;
    if (fail_drained < 0 || w.accepted > fail_drained) late++;
  end
  env.check(fail_drained >= 0, {name, ", fail drain"}, $sformatf(
            "first fail cycle %0d, STATUS.CHANGING last read 1 at %0d, read 0 at %0d",
            first_fail_cycle(),
            changing_last,
            fail_drained
            ));
  env.check(after <= FAIL_WRITE_LIMIT, {name, ", write-backs after fail"}, $sformatf(
            "%0d engine writes from the first fail cycle (%0d cache, %0d tree, %0d sequencer), at most %0d",
            after,
            by_source[0],
            by_source[1],
            by_source[2],
            FAIL_WRITE_LIMIT
            ));
  env.check(late == 0, {name, ", no write-back after drain"}, $sformatf(
            "%0d engine writes after STATUS.CHANGING read 0", late));
endtask

// No upstream AR or AW accepted while STATUS.CHANGING read 1. Three cycles of margin on each
// side cover the registered READY outputs and the APB read.
function void check_no_accept_while_changing(string name);
  int unsigned accepted = 0;
  string detail = "";
  foreach (env.sb.accepted_log[i]) begin
    bm_tb_req q = env.sb.accepted_log[i];
    if (q.accept_cycle > first_fail_cycle() + 3 && q.accept_cycle < changing_last - 3) begin
      if (accepted++ == 0) detail = {", first ", q.describe()};
    end
  end
  env.check(accepted == 0, {name, ", no accept while changing"}, $sformatf(
            "%0d requests accepted from cycle %0d to %0d%s",
            accepted,
            first_fail_cycle(),
            changing_last,
            detail
            ));
endfunction

// After the drain, region requests get SLVERR without a memory access and leave the byte
// counters alone, and pass-through is served
task check_fail_service(string name, line_t region_lines[$], line_t plain_lines[$]);
  int unsigned reads_before = env.mem.reads_total;
  int unsigned writes_before = env.mem.writes_total;
  int unsigned errors_before = env.sb.error_responses;
  int unsigned responses_before = env.sb.reads_done + env.sb.writes_done;
  int unsigned responses;
  int unsigned errors;
  longint unsigned decrypted_before;
  longint unsigned validated_before;
  longint unsigned decrypted_after;
  longint unsigned validated_after;
  read_byte_counters(decrypted_before, validated_before);
  foreach (region_lines[i]) begin
    send(read_line(region_lines[i], any_id()));
    send(write_line(region_lines[i], any_id()));
  end
  send(shaped(0, region_lines[0]));
  send(shaped(1, region_lines[1], 70));
  env.wait_idle();
  responses = env.sb.reads_done + env.sb.writes_done - responses_before;
  errors = env.sb.error_responses - errors_before;
  env.check(responses == 2 * region_lines.size() + 2 && errors == responses, {
            name, ", region refused"}, $sformatf(
            "%0d of %0d region requests answered SLVERR", errors, responses));
  env.check(env.mem.reads_total == reads_before && env.mem.writes_total == writes_before, {
            name, ", no memory access"}, $sformatf(
            "%0d reads and %0d writes downstream for refused region requests",
            env.mem.reads_total - reads_before,
            env.mem.writes_total - writes_before
            ));
  read_byte_counters(decrypted_after, validated_after);
  env.check(decrypted_after == decrypted_before && validated_after == validated_before, {
            name, ", byte counters held"}, $sformatf(
            "DECRYPTED %0d to %0d, VALIDATED %0d to %0d",
            decrypted_before,
            decrypted_after,
            validated_before,
            validated_after
            ));

  errors_before = env.sb.error_responses;
  foreach (plain_lines[i]) send(write_line(plain_lines[i], any_id()));
  read_all(plain_lines);
  env.check(env.sb.error_responses == errors_before, {name, ", pass-through served"}, $sformatf(
            "%0d error responses on pass-through", env.sb.error_responses - errors_before));
endtask

// Fault record read whole, which releases it. With no_source set, ID, WRITE and LEVEL are zero too.
task expect_fault_at(string name, int unsigned fault_type, bit [39:0] address, bit no_source = 0);
  bit [31:0] info;
  bit [39:0] addr;
  bit source_ok;
  read_fault(info, addr);
  source_ok = !no_source || info[15:5] == 0;
  env.check(info[0] && info[4:1] == 4'(fault_type) && addr == address && source_ok, {
            name, ", fault record"}, $sformatf(
            "FAULT_INFO %h FAULT_ADDR %h, expected type %0d at %h", info, addr, fault_type, address
            ));
endtask

// Mode, keys and EVENTS.FAIL once the fail drain is over
task check_fail_status(string name);
  bit [31:0] status;
  env.read_status(status);
  env.check(status[1:0] == 2'd2 && !status[2] && !status[3], {name, ", fail state"}, $sformatf(
            "STATUS %h, expected mode 2 with KEYS_READY and CHANGING clear", status));
  env.take_event(2, {name, ", FAIL event"});
endtask

// Reset, then an access in the first cycle after it, in bypass
task leave_fail(string name);
  bit [31:0] status;
  bit [31:0] info;
  line_t plain_lines[$];
  for (int j = 0; j < 2; j++) plain_lines.push_back(pass_line(60 + j));
  env.apply_reset($urandom_range(8, 1));
  env.master.send(read_line(plain_lines[0], 1));
  env.master.send(write_line(plain_lines[1], 2));
  env.wait_idle();
  env.read_status(status);
  env.apb.read_ok(REG_FAULT_INFO, info);
  env.check(status[1:0] == 2'd0 && !info[0], {name, ", bypass after reset"}, $sformatf(
            "STATUS %h FAULT_INFO %h", status, info));
  read_all(plain_lines);
  env.fail_on_tamper = 0;
endtask

task read_byte_counters(output longint unsigned decrypted, output longint unsigned validated);
  read_decrypted(decrypted);
  read_validated(validated);
endtask

// Fail state entered in the middle of a page re-encryption, by fail_i in round 0, and with
// FAIL_ON_TAMPER set by a line of the page that fails its tag check in round 1 or whose read
// the memory answers SLVERR in round 2
task fail_during_reenc();
  string causes[3] = '{"fail_i", "tamper", "read error"};
  int unsigned fault_types[3] = '{FAULT_FAIL_INPUT, FAULT_TAG_MISMATCH, 2};
  for (int round = 0; round < 3; round++) begin
    bit by_tamper = round > 0;
    string name = {"fail_during_reenc ", causes[round]};
    int page = 33 + 4 * round;
    int other = page + 1;
    int hot_index = 5;
    int bad_index = 36;
    line_t hot = page_line(page, hot_index);
    line_t bad = page_line(page, bad_index);
    line_t lines[$];
    line_t others[$];
    line_t plain_lines[$];
    line_t hot_only[$];
    line_t mixed[$];
    line_t region_lines[$];
    longint start;
    longint raise_cycle = -1;
    int unsigned progress_at_fail = 0;
    int unsigned after;
    for (int j = 0; j < 8; j++) lines.push_back(page_line(page, 8 * j + 2));
    for (int j = 0; j < 8; j++) others.push_back(page_line(other, j));
    for (int j = 0; j < 8; j++) plain_lines.push_back(pass_line(40 + 3 * j));
    hot_only.push_back(hot);

    env.fail_on_tamper = by_tamper;
    reenc_protect();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
    quick_memory();
    write_all(lines);
    write_all(others);
    send(write_line(bad, any_id()));
    raise_minors(hot_only, 127);
    default_latency();
    check_no_fault({name, ", before"});
    note_page(page);
    env.sb.keep_log = 1;
    env.sb.accepted_log.delete();

    // The bad line is left out of the traffic, so that only the sequencer meets it
    if (round == 1) env.mem.flip(bad, 9'($urandom_range(511)));
    if (round == 2) env.mem.read_inject[bad] = RESP_SLVERR;
    if (by_tamper) env.sb.mark_bad(bad);
    env.sb.fail_possible = 1;
    start = env.cycle;
    mixed = {lines, others, plain_lines};
    env.mem.ready_percent = 90;
    env.master.ready_percent = 90;

    fork
      begin
        send(write_line(hot, any_id()));
        random_traffic(400, mixed, 40, 32, 2);
        env.wait_idle();
      end
      begin
        if (!by_tamper) begin
          int unsigned waited = 0;
          while (sequencer_progress(page, start) < 40 && waited++ < 40_000) env.wait_cycles(1);
          raise_cycle = env.cycle;
          env.keys.vif.fail = 1;
        end
        wait_fail_irq(200_000);
        progress_at_fail = sequencer_progress(page, start);
        wait_fail_drain(200_000);
      end
    join
    env.mem.ready_percent = 100;
    env.master.ready_percent = 100;
    env.sb.keep_log = 0;

    env.check(fail_irq_seen >= 0 && fail_in_flight >= 4, {name, ", fail interrupt"}, $sformatf(
              "seen at cycle %0d with %0d requests in flight", fail_irq_seen, fail_in_flight));
    env.check(progress_at_fail > 0 && progress_at_fail < 128, {name, ", mid re-encryption"},
              $sformatf(
              "%0d of 128 sequencer reads and writes of page %0d done at the fail interrupt",
              progress_at_fail,
              page
              ));
    if (!by_tamper)
      env.check(
          raise_cycle >= 0 && fail_irq_seen - raise_cycle >= 3 && fail_irq_seen - raise_cycle <= 8,
          {name, ", fail_i delay"}, $sformatf(
          "fail_i raised at cycle %0d, interrupt seen at %0d", raise_cycle, fail_irq_seen));
    if (fail_irq_seen < 0) return;
    check_fail_status(name);
    if (by_tamper) expect_fault_at(name, fault_types[round], {bad, 6'b0});
    else expect_fault_at(name, FAULT_FAIL_INPUT, '0, 1);
    check_no_accept_while_changing(name);
    env.wait_memory_quiet();
    region_lines = {lines[0:3], hot, bad};
    check_fail_service(name, region_lines, plain_lines);
    env.wait_engine_quiet();
    check_fail_writes(name, after);

    // A fail_i still high through a reset enters the fail state again
    if (!by_tamper) begin
      bit [31:0] status;
      env.apply_reset($urandom_range(8, 1));
      env.wait_cycles(10);
      env.read_status(status);
      env.check(status[1:0] == 2'd2, {name, ", fail again after reset"}, $sformatf(
                "STATUS %h with fail_i high", status));
      env.keys.vif.fail = 0;
    end
    leave_fail(name);
  end
endtask

// The first downstream write of the page's new counter block is answered SLVERR, which is
// fatal. The block may write it at the end of the re-encryption or keep it in the cache, so
// writes to fresh pages follow until it has been written.
task reenc_final_write_error();
  string name = "reenc_final_write_error";
  int page = 41;
  int hot_index = 9;
  int next_page = 200;
  line_t hot = page_line(page, hot_index);
  line_t block = cfg.ctr_line(hot);
  line_t lines[$];
  line_t others[$];
  line_t plain_lines[$];
  line_t hot_only[$];
  int none[$];
  longint start;
  longint released;
  int unsigned after;
  bm_tb_mem_write failed_write;
  string detail;
  for (int j = 0; j < 8; j++) lines.push_back(page_line(page, 7 * j + 1));
  for (int j = 0; j < 8; j++) others.push_back(page_line(page + 1, j));
  for (int j = 0; j < 4; j++) plain_lines.push_back(pass_line(50 + j));
  hot_only.push_back(hot);

  reenc_protect();
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
  quick_memory();
  write_all(lines);
  write_all(others);
  raise_minors(hot_only, 127);
  default_latency();
  env.wait_engine_quiet();
  check_no_fault({name, ", before"});
  note_page(page);

  // The cache holds every line so far, so the next write of the block carries the new major
  env.mem.write_inject[block] = RESP_SLVERR;
  env.sb.fail_possible = 1;
  env.sb.keep_log = 1;
  env.sb.accepted_log.delete();
  start = env.cycle;
  send(write_line(hot, any_id()));
  for (int i = 0; i < 40; i++) begin
    bm_tb_txn t = read_line(
        ($urandom_range(1) != 0) ? lines[$urandom_range(7)] : others[$urandom_range(7)], any_id()
    );
    t.gap = $urandom_range(20);
    send(t, 32);
  end
  env.wait_idle();
  released = env.cycle;
  check_rewrites(name, page, 1, none);
  $display("%s: counter block %h %s by the end of the re-encryption", name, block,
           env.mem.write_inject.exists(block) ? "not written" : "written");

  // Writes to fresh pages push the block out of the cache
  fail_irq_seen = -1;
  fork
    begin
      bit armed = 1;
      while (armed) begin
        send(write_line(cfg.region_line(64 * next_page + (next_page * 5) % 64), any_id()), 24);
        next_page++;
        armed = next_page < 1400 && env.mem.write_inject.exists(block) && !env.keys.vif.irq;
      end
    end
    watch_fail(200_000);
  join
  env.wait_idle();
  env.sb.keep_log = 0;

  foreach (env.mem.engine_writes[i]) begin
    bm_tb_mem_write w = env.mem.engine_writes[i];
    if (line_of(w.addr) == block && w.accepted >= start) failed_write = w;
  end
  detail = $sformatf("counter block %h never written", block);
  if (failed_write != null)
    detail = $sformatf(
        "counter block %h written with ID %h at cycle %0d, %0d cycles after the release",
        block,
        failed_write.id,
        failed_write.accepted,
        failed_write.accepted - released
    );
  env.check(!env.mem.write_inject.exists(block) && failed_write != null, {
            name, ", counter block written"}, detail);
  env.check(fail_irq_seen >= 0, {name, ", fail interrupt"}, $sformatf(
            "seen at cycle %0d with %0d requests in flight", fail_irq_seen, fail_in_flight));
  if (fail_irq_seen < 0) return;
  check_fail_status(name);
  expect_fault_at(name, FAULT_WRITEBACK_ERROR, {block, 6'b0});
  check_no_accept_while_changing(name);
  env.wait_memory_quiet();
  check_fail_service(name, lines[0:3], plain_lines);
  env.wait_engine_quiet();
  check_fail_writes(name, after);
  leave_fail(name);
endtask

// Dirty counter blocks and MAC lines queue for write-back when fail_i rises. The memory answers
// engine writes late, so the eviction buffer fills with issued write-backs, and in round 1 it
// also holds AWREADY low for engine writes, so that the next one waits at the downstream port.
task fail_withdraws_writebacks();
  int next_page = 0;
  line_t plain_lines[$];
  for (int j = 0; j < 4; j++) plain_lines.push_back(pass_line(20 + j));

  for (int round = 0; round < 2; round++) begin
    string name = $sformatf("fail_withdraws_writebacks round %0d", round);
    line_t region_lines[$];
    int unsigned outstanding_peak = 0;
    int unsigned stable = 0;
    int unsigned waited = 0;
    int unsigned after;
    bit held_at_fail;
    bit sending;
    longint raise_cycle;
    int unsigned outstanding_at_fail;
    env.protect();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);

    // Enough dirty metadata to keep the cache evicting
    for (int i = 0; i < 120; i++) begin
      line_t line = cfg.region_line(64 * next_page + (next_page * 9) % 64);
      region_lines.push_back(line);
      send(write_line(line, any_id()), 32);
      next_page++;
    end
    env.wait_idle();

    env.mem.engine_write_extra = 6000;
    env.sb.fail_possible = 1;

    // Writes to fresh pages and reads of the older lines, whose metadata has left the cache,
    // until eight engine writes are outstanding and no more have come for 200 cycles
    sending = 1;
    fork
      begin
        for (int i = 0; i < 400 && !env.keys.vif.fail; i++) begin
          line_t line = cfg.region_line(64 * next_page + (next_page * 9) % 64);
          send(write_line(line, any_id()), 48);
          send(read_line(region_lines[$urandom_range(region_lines.size()-1)], any_id()), 48);
          next_page++;
        end
        sending = 0;
      end
    join_none
    while (!(outstanding_peak >= 8 && stable >= 200) && waited < 30_000) begin
      int unsigned outstanding = env.mem.eng_wr_busy.size() + (engine_aw_offered() ? 1 : 0);
      env.wait_cycles(1);
      waited++;
      if (outstanding > outstanding_peak) begin
        outstanding_peak = outstanding;
        stable = 0;
      end else stable++;
    end
    if (round == 1) begin
      env.mem.hold_engine_aw = 1;
      waited = 0;
      while (!engine_aw_offered() && waited++ < 10_000) env.wait_cycles(1);
      env.wait_cycles(200);
    end
    held_at_fail = engine_aw_offered();
    outstanding_at_fail = env.mem.eng_wr_busy.size();
    raise_cycle = env.cycle;
    env.keys.vif.fail = 1;
    $display(
        "%s: %0d engine writes outstanding or offered at the peak, %0d outstanding at fail_i, %0d requests in flight, engine AW %s at fail_i",
        name, outstanding_peak, outstanding_at_fail, env.sb.outstanding(),
        held_at_fail ? "offered" : "not offered");

    // The held write-backs are let out once the fail state has begun
    fork
      watch_fail(200_000);
      begin
        while (fail_irq_seen < 0 && env.cycle < raise_cycle + 2000) env.wait_cycles(1);
        env.wait_cycles(100);
        env.mem.hold_engine_aw = 0;
        env.mem.engine_write_extra = 0;
      end
    join
    while (sending) env.wait_cycles(1);
    env.wait_idle();

    env.check(outstanding_peak >= 8, {name, ", write-backs queued"}, $sformatf(
              "%0d engine writes outstanding or offered before fail_i", outstanding_peak));
    if (round == 1)
      env.check(held_at_fail, {name, ", write-back offered at fail_i"},
                "engine AW held by the memory");
    if (fail_irq_seen < 0) return;
    check_fail_status(name);
    expect_fault_at(name, FAULT_FAIL_INPUT, '0, 1);
    env.wait_memory_quiet();
    check_fail_service(name, region_lines[0:3], plain_lines);
    env.wait_engine_quiet();
    check_fail_writes(name, after);
    if (round == 1)
      env.check(!held_at_fail || after >= 1, {name, ", offered write completes"}, $sformatf(
                "%0d engine writes after the fail, one was offered at fail_i", after));
    env.keys.vif.fail = 0;
    leave_fail(name);
  end
endtask

// Byte-counter helpers

// Counter steps since the last reading against the model. An open case is printed only.
task counter_step(string name, longint unsigned decrypted_bytes, longint unsigned validated_bytes,
                  bit checked = 1);
  longint unsigned decrypted;
  longint unsigned validated;
  longint unsigned decrypted_step;
  longint unsigned validated_step;
  read_byte_counters(decrypted, validated);
  decrypted_step = (decrypted - decrypted_seen) & 64'h0000_FFFF_FFFF_FFFF;
  validated_step = (validated - validated_seen) & 64'h0000_FFFF_FFFF_FFFF;
  decrypted_seen = decrypted;
  validated_seen = validated;
  if (decrypted[5:0] != 0 || validated[5:0] != 0)
    env.check(0, {name, ", counter low bits"}, $sformatf(
              "DECRYPTED %h VALIDATED %h", decrypted, validated));
  if (!checked) begin
    $display("%s: DECRYPTED +%0d, VALIDATED +%0d (not checked)", name, decrypted_step,
             validated_step);
    return;
  end
  env.check(decrypted_step == decrypted_bytes && validated_step == validated_bytes, name, $sformatf(
            "DECRYPTED +%0d, VALIDATED +%0d, expected +%0d and +%0d",
            decrypted_step,
            validated_step,
            decrypted_bytes,
            validated_bytes
            ));
endtask

// Whether a protected write with a result was accepted on the line ahead of this request
function bit written_before(bm_tb_req q);
  bm_tb_version v = q.write ? q.ver.prev : q.ver;
  while (v != null && (v.writer == null || v.failed)) v = v.prev;
  return v != null;
endfunction

// Whether the content the request finds in memory fails its check
function bit line_bad(bm_tb_req q);
  bm_tb_version v = q.write ? q.ver.prev : q.ver;
  if (v == null || !env.sb.resolve(v)) return 0;
  return v.bad;
endfunction

// Model of the counters over logged requests. A read or a partial write that fetched its
// line from memory has its tag compared, and passes the check unless its version is bad.
// The definitions leave open a line never written and a line read answered with an error,
// so such requests are only counted in open_cases.
function void predict_counters(output longint unsigned decrypted, output longint unsigned validated,
                               output int unsigned open_cases, output int unsigned unfetched);
  decrypted  = 0;
  validated  = 0;
  open_cases = 0;
  unfetched  = 0;
  foreach (env.sb.accepted_log[i]) begin
    bm_tb_req q = env.sb.accepted_log[i];
    if (q.cls != REQ_PROT || (q.write && q.full_strobe)) continue;
    if (!q.dn_matched) begin
      unfetched++;
      continue;
    end
    if (!written_before(q)) begin
      open_cases++;
      continue;
    end
    if (q.inject_resp != RESP_OKAY) begin
      open_cases++;
      continue;
    end
    validated += 64;
    if (!line_bad(q)) decrypted += 64;
  end
endfunction

// Directed cases one at a time, then random traffic checked against the model
task decrypted_counter();
  line_t lines[$];
  line_t plain_lines[$];
  line_t fresh = cfg.region_line(64 * 12 + 5);
  line_t meta_first = line_of(cfg.meta_base);
  longint unsigned decrypted;
  longint unsigned validated;
  int unsigned open_cases;
  int unsigned unfetched;
  int unsigned counted;
  bit [31:0] info;
  bit [39:0] addr;
  footprint(lines, 2, 8, 1, 4);
  for (int j = 0; j < 4; j++) plain_lines.push_back(pass_line(70 + j));
  env.protect();
  read_byte_counters(decrypted_seen, validated_seen);

  // Full writes read nothing, full and short reads count one line each
  write_all(lines);
  counter_step("decrypted full writes", 0, 0);
  read_all(lines);
  counter_step("decrypted full reads", 64 * lines.size(), 64 * lines.size());
  for (int i = 0; i < 8; i++) send(shaped(0, lines[i]));
  env.wait_idle();
  counter_step("decrypted short reads", 64 * 8, 64 * 8);

  // Partial writes merge into their checked line
  for (int i = 0; i < 4; i++) send(shaped(1, lines[i], 60));
  env.wait_idle();
  counter_step("decrypted partial writes", 64 * 4, 64 * 4);
  read_all(lines[0:3]);
  counter_step("decrypted reads after merge", 64 * 4, 64 * 4);

  // A tampered line is compared but never decrypted, for a read and for a partial write
  env.wait_memory_quiet();
  env.mem.flip(lines[8], 9'($urandom_range(511)));
  env.sb.mark_bad(lines[8]);
  send(read_line(lines[8], 3));
  env.wait_idle();
  counter_step("decrypted tampered read", 0, 64);
  send(shaped(1, lines[8], 50));
  env.wait_idle();
  counter_step("decrypted tampered merge", 0, 64);
  take_fault(info, addr);
  env.check(info[0] && info[4:1] == 4'(FAULT_TAG_MISMATCH), "decrypted tamper fault", $sformatf(
            "FAULT_INFO %h FAULT_ADDR %h", info, addr));
  send(write_line(lines[8], 4));
  env.wait_idle();
  counter_step("decrypted repair write", 0, 0);

  // Refused bursts, metadata-area reads and pass-through are not protected line reads
  shape.weights(0, 0, 0, 0, 0, 1);
  for (int i = 0; i < 4; i++) send(shaped(0, lines[i]));
  shape.weights(40, 15, 20, 15, 5, 0);
  for (int i = 0; i < 4; i++) send(read_line(meta_first + 34'(i), 5));
  foreach (plain_lines[i]) send(write_line(plain_lines[i], 6));
  read_all(plain_lines);
  counter_step("decrypted refused and pass-through", 0, 0);

  // Cases the counter definitions leave open are printed only
  send(read_line(fresh, 7));
  env.wait_idle();
  counter_step("decrypted read of a line never written", 0, 0, 0);
  send(shaped(1, fresh + 34'd1, 50));
  env.wait_idle();
  counter_step("decrypted partial write to a line never written", 0, 0, 0);
  env.wait_memory_quiet();
  env.mem.read_inject[lines[9]] = RESP_SLVERR;
  send(read_line(lines[9], 8));
  env.wait_idle();
  counter_step("decrypted read answered SLVERR downstream", 0, 0, 0);
  take_fault(info, addr);

  // Random traffic with backpressure over lines written in this session
  send(write_line(lines[9], 9));
  env.wait_idle();
  read_byte_counters(decrypted_seen, validated_seen);
  env.sb.keep_log = 1;
  env.sb.accepted_log.delete();
  env.mem.ready_percent = 80;
  env.mem.valid_percent = 80;
  env.master.ready_percent = 80;
  env.master.valid_percent = 90;
  random_traffic(1500, {lines, plain_lines}, 50, 24, 3);
  env.wait_idle();
  env.mem.ready_percent = 100;
  env.mem.valid_percent = 100;
  env.master.ready_percent = 100;
  env.master.valid_percent = 100;
  predict_counters(decrypted, validated, open_cases, unfetched);
  counted = 0;
  foreach (env.sb.accepted_log[i]) if (env.sb.accepted_log[i].cls == REQ_PROT) counted++;
  $display("decrypted random: %0d protected requests, %0d open, %0d served without a line read",
           counted, open_cases, unfetched);
  env.check(open_cases == 0, "decrypted random model", $sformatf(
            "%0d requests outside the counter definitions", open_cases));
  counter_step("decrypted random", decrypted, validated);
  env.sb.keep_log = 0;

  // Nothing counts in bypass
  env.disable_protection();
  read_all(lines);
  counter_step("decrypted bypass reads", 0, 0);
endtask
