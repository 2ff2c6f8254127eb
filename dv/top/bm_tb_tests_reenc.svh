// Page re-encryption tests, members of bm_tb_tests
//
// Include this file inside class bm_tb_tests, ahead of task run. Lines for tests.txt:
//   reenc_basic 70
//   reenc_reads_in_flight 71
//   reenc_sixteen_writes 72
//   reenc_older_pending 73
//   reenc_second_overflow 74
//   reenc_held_read_reissue 75
//   reenc_partial_overflow 76
//   reenc_partial_merge_held 77
//   reenc_tampered_line 78
//   reenc_counter_block_tampered 79 -GMETA_CACHE_KB=4
//   reenc_reset 80
//   reenc_major_wrap 81
//   reenc_random 82
//   reenc_random 83 -GMETA_CACHE_KB=4
// Lines for the case statement of run:
//   "reenc_basic": reenc_basic();
//   "reenc_reads_in_flight": reenc_reads_in_flight();
//   "reenc_sixteen_writes": reenc_sixteen_writes();
//   "reenc_older_pending": reenc_older_pending();
//   "reenc_second_overflow": reenc_second_overflow();
//   "reenc_held_read_reissue": reenc_held_read_reissue();
//   "reenc_partial_overflow": reenc_partial_overflow();
//   "reenc_partial_merge_held": reenc_partial_merge_held();
//   "reenc_tampered_line": reenc_tampered_line();
//   "reenc_counter_block_tampered": reenc_counter_block_tampered();
//   "reenc_reset": reenc_reset();
//   "reenc_major_wrap": reenc_major_wrap();
//   "reenc_random": reenc_random();

localparam bit [11:0] REG_VALIDATED_LO = 12'h058;
localparam bit [11:0] REG_VALIDATED_HI = 12'h05C;
localparam bit [11:0] REG_DECRYPTED_LO = 12'h050;
localparam bit [11:0] REG_DECRYPTED_HI = 12'h054;
localparam int unsigned FAULT_TAG_MISMATCH = 1;
localparam int unsigned FAULT_VERIFY_MISMATCH = 5;
localparam int unsigned FAULT_MAJOR_WRAP = 7;

int unsigned rewrites_base[line_t];
int unsigned data_reads[bit [39:0]];
bit watching;

// Re-encryption helpers

function line_t page_line(int page, int index);
  return cfg.region_line(64 * page + index);
endfunction

task reenc_protect();
  env.sb.overflow_is_error = 0;
  env.protect();
endtask

// Short memory latency while minors are driven up, because writes to one line are serialized
task quick_memory();
  env.mem.latency_min = 8;
  env.mem.latency_max = 16;
endtask

// Full writes in rounds over the lines, count writes to each
task raise_minors(line_t lines[$], int unsigned count);
  for (int i = 0; i < count; i++) foreach (lines[k]) send(write_line(lines[k], any_id()), 32);
  env.wait_idle();
  env.wait_memory_quiet();
endtask

task read_page(int page);
  for (int j = 0; j < 64; j++) send(read_line(page_line(page, j), any_id()), 32);
  env.wait_idle();
endtask

function int unsigned engine_writes(line_t line);
  return env.mem.writebacks.exists(line) ? env.mem.writebacks[line] : 0;
endfunction

function void note_page(int page);
  for (int j = 0; j < 64; j++)
  rewrites_base[page_line(page, j)] = engine_writes(page_line(page, j));
endfunction

// Each line of the page written by the sequencer the given number of times since note_page,
// except the untouched ones
function void check_rewrites(string name, int page, int unsigned times, int untouched[$]);
  int unsigned wrong = 0;
  string detail = "";
  for (int j = 0; j < 64; j++) begin
    line_t line = page_line(page, j);
    int unsigned seen = engine_writes(line) - rewrites_base[line];
    int unsigned expected = (j inside {untouched}) ? 0 : times;
    if (seen != expected && wrong++ == 0)
      detail = $sformatf(", line %0d written %0d times, expected %0d", j, seen, expected);
  end
  env.check(wrong == 0, {name, ", sequencer writes"}, $sformatf(
            "page %0d: %0d of 64 lines wrong%s", page, wrong, detail));
endfunction

// Counters of the page's lines as the seed checker found them in the ciphertext
function void check_counters(string name, int page, bit [47:0] major, int ones[$], int skip[$]);
  int unsigned wrong = 0;
  string detail = "";
  for (int j = 0; j < 64; j++) begin
    line_t line = page_line(page, j);
    bit [54:0] expected = {major, (j inside {ones}) ? 7'd1 : 7'd0};
    bit [54:0] seen = env.sb.last_ctr.exists(line) ? env.sb.last_ctr[line] : '1;
    if (j inside {skip}) continue;
    if (seen != expected && wrong++ == 0)
      detail = $sformatf(
          ", line %0d under %0d/%0d, expected %0d/%0d",
          j,
          seen[54:7],
          seen[6:0],
          expected[54:7],
          expected[6:0]
      );
  end
  env.check(wrong == 0, {name, ", counters"}, $sformatf(
            "page %0d: %0d lines off%s", page, wrong, detail));
endfunction

function bit [54:0] counter_of(line_t line);
  return env.sb.last_ctr.exists(line) ? env.sb.last_ctr[line] : '1;
endfunction

function string counter_text(line_t line);
  bit [54:0] counter = counter_of(line);
  return $sformatf("%0d/%0d", counter[54:7], counter[6:0]);
endfunction

// Reading all three registers releases the record
task read_fault(output bit [31:0] info, output bit [39:0] addr);
  bit [31:0] low;
  bit [31:0] high;
  env.apb.read_ok(REG_FAULT_ADDR_LO, low);
  env.apb.read_ok(REG_FAULT_ADDR_HI, high);
  env.apb.read_ok(REG_FAULT_INFO, info);
  addr = {high[7:0], low};
endtask

task read_decrypted(output longint unsigned bytes);
  bit [31:0] low;
  bit [31:0] high;
  env.apb.read_ok(REG_DECRYPTED_LO, low);
  env.apb.read_ok(REG_DECRYPTED_HI, high);
  bytes = {16'b0, high[15:0], low};
endtask

task read_validated(output longint unsigned bytes);
  bit [31:0] low;
  bit [31:0] high;
  env.apb.read_ok(REG_VALIDATED_LO, low);
  env.apb.read_ok(REG_VALIDATED_HI, high);
  bytes = {16'b0, high[15:0], low};
endtask

function bit sequencer_read(bm_tb_mem_read r, int page, longint first);
  return r.id[7] && r.id[6:4] == 3'd2 && cfg.in_region(r.addr) &&
      cfg.page_of(line_of(r.addr)) == longint'(page) && r.offer >= first;
endfunction

function int unsigned sequencer_reads(int page, longint first);
  int unsigned count = 0;
  foreach (env.mem.engine_reads[i])
  if (sequencer_read(env.mem.engine_reads[i], page, first)) count++;
  return count;
endfunction

function longint first_sequencer_read(int page, longint first);
  foreach (env.mem.engine_reads[i])
  if (sequencer_read(env.mem.engine_reads[i], page, first)) return env.mem.engine_reads[i].offer;
  return -1;
endfunction

// Last sequencer write response on the page since a cycle, or -1
function longint last_rewrite(int page, longint first);
  longint last = -1;
  for (int j = 0; j < 64; j++) begin
    line_t  line = page_line(page, j);
    longint seen = env.mem.writeback_cycle.exists(line) ? env.mem.writeback_cycle[line] : -1;
    if (seen >= first && seen > last) last = seen;
  end
  return last;
endfunction

// Sequencer progress on a page: reads issued or lines written since note_page
function int unsigned sequencer_progress(int page, longint first);
  int unsigned count = sequencer_reads(page, first);
  for (int j = 0; j < 64; j++)
  count += engine_writes(page_line(page, j)) - rewrites_base[page_line(page, j)];
  return count;
endfunction

// Downstream data reads per upstream ID and line, to see a held request read its line again
task watch_data_reads();
  watching = 1;
  while (watching) begin
    @(negedge env.dn.clk);
    if (env.dn.rst_n && env.dn.arvalid && env.dn.arready && !env.dn.arid[7]) begin
      bit [39:0] key = {env.dn.arid[5:0], line_of(env.dn.araddr)};
      data_reads[key] = data_reads.exists(key) ? data_reads[key] + 1 : 1;
    end
  end
endtask

function int unsigned reads_again();
  int unsigned count = 0;
  foreach (data_reads[key]) if (data_reads[key] > 1) count++;
  return count;
endfunction

// Writes outstanding on a page must end in SLVERR and change nothing, which the model
// handles like a refused overflow
function void refuse_writes(int page);
  for (int id = 0; id < 64; id++)
  for (int i = 0; i < env.sb.wr_q[id].size(); i++) begin
    bm_tb_req q = env.sb.wr_q[id][i];
    if (q.cls == REQ_PROT && cfg.page_of(q.line) == longint'(page)) q.overflow = 1;
  end
endfunction

// The metadata cache keeps each 64-byte line as four 128-bit rows in the data RAM of its
// way. Only the major-wrap preload needs these RAM models, so we reach them by path from
// inside the package and accept the simulator's warning about it.
function bit [127:0] cache_row(int way, int row);
`ifdef BM_GATE_LEVEL
  $fatal(1, "cache_row: no cache RAM model in a gate-level run");
  return '0;
`else
  case (way)
    0: return tb_top.u_dut.u_meta_cache.u_lookup.g_ram[0].u_data.g_flops.memory_q[row];
    1: return tb_top.u_dut.u_meta_cache.u_lookup.g_ram[1].u_data.g_flops.memory_q[row];
    2: return tb_top.u_dut.u_meta_cache.u_lookup.g_ram[2].u_data.g_flops.memory_q[row];
    default: return tb_top.u_dut.u_meta_cache.u_lookup.g_ram[3].u_data.g_flops.memory_q[row];
  endcase
`endif
endfunction

function void set_cache_row(int way, int row, bit [127:0] data);
`ifdef BM_GATE_LEVEL
  $fatal(1, "set_cache_row: no cache RAM model in a gate-level run");
`else
  case (way)
    0: tb_top.u_dut.u_meta_cache.u_lookup.g_ram[0].u_data.g_flops.memory_q[row] = data;
    1: tb_top.u_dut.u_meta_cache.u_lookup.g_ram[1].u_data.g_flops.memory_q[row] = data;
    2: tb_top.u_dut.u_meta_cache.u_lookup.g_ram[2].u_data.g_flops.memory_q[row] = data;
    default: tb_top.u_dut.u_meta_cache.u_lookup.g_ram[3].u_data.g_flops.memory_q[row] = data;
  endcase
`endif
endfunction

// Row of beat b of a cached line, with the beat in the low or in the high row bits
function int cache_row_index(int layout, int set, int beat, int sets);
  return layout == 0 ? 4 * set + beat : beat * sets + set;
endfunction

// Finds the page's counter block in the cache from the counters the seed checker knows and
// writes a new major and one new minor into it
function bit preload_counter(int page, int index, bit [47:0] major, bit [6:0] minor);
`ifdef BM_GATE_LEVEL
  int rows = 0;
`else
  int rows = $size(tb_top.u_dut.u_meta_cache.u_lookup.g_ram[0].u_data.g_flops.memory_q);
`endif
  int sets = rows / 4;
  int found = 0;
  int found_way;
  int found_set;
  int found_layout;
  line_data_t expected = '0;
  line_data_t patched;
  for (int j = 0; j < 64; j++)
  if (env.sb.last_ctr.exists(page_line(page, j))) begin
    expected[47:0] = env.sb.last_ctr[page_line(page, j)][54:7];
    expected[minor_position(j)+:7] = env.sb.last_ctr[page_line(page, j)][6:0];
  end
  for (int way = 0; way < 4; way++)
  for (int set = 0; set < sets; set++)
  for (int layout = 0; layout < 2; layout++) begin
    bit same = 1;
    for (int b = 0; b < 4; b++)
    same &= cache_row(way, cache_row_index(layout, set, b, sets)) == expected[128*b+:128];
    if (same) begin
      found++;
      found_way = way;
      found_set = set;
      found_layout = layout;
    end
  end
  $display("preload: counter block of page %0d found %0d times in %0d rows per way", page, found,
           rows);
  if (found != 1) return 0;
  patched = expected;
  patched[47:0] = major;
  patched[minor_position(index)+:7] = minor;
  for (int b = 0; b < 4; b++)
  set_cache_row(found_way, cache_row_index(found_layout, found_set, b, sets), patched[128*b+:128]);
  return 1;
endfunction

// One write on each of many fresh pages, eight at a time, to push older metadata out
task evict_metadata(int first_page, int pages);
  for (int i = 0; i < pages; i++) begin
    send(write_line(cfg.region_line(64 * (first_page + i) + (i * 9) % 64), any_id()));
    if (i % 8 == 7) env.wait_idle();
  end
  env.wait_idle();
  env.wait_memory_quiet();
endtask

// Re-encryption tests

task reenc_basic();
  int page = 3;
  int hot_index = 17;
  line_t hot = page_line(page, hot_index);
  line_t fresh = page_line(page, 40);
  int written[$] = '{0, 5, 9, 63};
  int ones[$];
  int none[$];
  line_t hot_only[$];
  longint unsigned validated_before;
  longint unsigned validated_after;
  longint unsigned decrypted_before;
  longint unsigned decrypted_after;
  int unsigned seeds_before;
  int unsigned seeds_added;
  reenc_protect();

  // A few lines written once, one line up to minor 127
  quick_memory();
  foreach (written[k]) send(write_line(page_line(page, written[k]), any_id()));
  hot_only.push_back(hot);
  raise_minors(hot_only, 127);
  env.check(counter_of(hot) == {48'd0, 7'd127}, "minor 127", {"hot line under ", counter_text(hot)
            });
  default_latency();
  note_page(page);
  read_validated(validated_before);
  read_decrypted(decrypted_before);
  seeds_before = env.sb.seed_checks;

  // The next write overflows, the page moves to major 1 and the write takes minor 1
  send(write_line(hot, any_id()));
  env.wait_idle();
  env.wait_memory_quiet();
  read_validated(validated_after);
  read_decrypted(decrypted_after);
  check_rewrites("reenc_basic", page, 1, none);
  ones.push_back(hot_index);
  check_counters("reenc_basic", page, 48'd1, ones, none);
  seeds_added = env.sb.seed_checks - seeds_before;
  env.check(seeds_added == 65, "seeds checked", $sformatf(
            "%0d new seeds, 64 lines re-encrypted and one write", seeds_added));
  env.check(validated_after - validated_before == 64 * 5, "validated bytes", $sformatf(
            "%0d bytes for the 5 written lines", validated_after - validated_before));

  // The sequencer's own decryptions serve no upstream read or merge
  env.check(decrypted_after == decrypted_before, "decrypted bytes", $sformatf(
            "%0d bytes for a full write and the re-encryption", decrypted_after - decrypted_before
            ));
  read_page(page);

  // First writes after the re-encryption use minor 1, the hot line goes on to minor 2
  send(write_line(fresh, any_id()));
  send(write_line(hot, any_id()));
  env.wait_idle();
  env.check(counter_of(fresh) == {48'd1, 7'd1}, "first write after", {
            "line 40 under ", counter_text(fresh)});
  env.check(counter_of(hot) == {48'd1, 7'd2}, "second write after", {
            "hot line under ", counter_text(hot)});
  read_page(page);
  check_no_fault("reenc_basic");
endtask

task reenc_reads_in_flight();
  int page = 5;
  int other = 9;
  int hot_index = 2;
  line_t hot = page_line(page, hot_index);
  line_t lines[$];
  line_t others[$];
  line_t hot_only[$];
  int ones[$];
  int none[$];
  int unsigned in_flight = 0;
  int unsigned beside = 0;
  env.sb.keep_log = 1;
  reenc_protect();
  for (int j = 0; j < 8; j++) lines.push_back(page_line(page, 8 * j + 1));
  for (int j = 0; j < 8; j++) others.push_back(page_line(other, j));
  hot_only.push_back(hot);
  ones.push_back(hot_index);

  quick_memory();
  write_all(lines);
  write_all(others);
  raise_minors(hot_only, 127);

  for (int round = 0; round < 2; round++) begin
    bm_tb_txn overflow;
    longint   start;
    longint   first_read;
    longint   last_write;
    default_latency();
    if (round == 1) begin
      env.mem.valid_percent = 70;
      env.master.ready_percent = 70;
    end
    note_page(page);
    start = env.cycle;

    // Reads of both pages around the overflowing write, then reads of the other page only
    overflow = write_line(hot, any_id());
    for (int i = 0; i < 40; i++) begin
      bm_tb_txn t = read_line(
          ($urandom_range(1) != 0) ? lines[$urandom_range(7)] : others[$urandom_range(7)], any_id()
      );
      t.gap = $urandom_range(2);
      send(t, 48);
      if (i == 20) begin
        while (!t.ar_done) env.wait_cycles(1);
        send(overflow, 48);
      end
    end
    while (!overflow.aw_done) env.wait_cycles(1);
    for (int i = 0; i < 300; i++) begin
      bm_tb_txn t = read_line(others[$urandom_range(7)], any_id());
      t.gap = $urandom_range(8);
      send(t, 24);
    end
    env.wait_idle();
    env.wait_memory_quiet();
    env.mem.valid_percent = 100;
    env.master.ready_percent = 100;

    check_rewrites($sformatf("reenc_reads_in_flight round %0d", round), page, 1, none);
    check_counters($sformatf("reenc_reads_in_flight round %0d", round), page, 48'(round + 1), ones,
                   none);

    // Reads of the page that were in flight at the overflow, and reads of the other page
    // that were served while the page was being re-encrypted
    first_read = first_sequencer_read(page, start);
    last_write = last_rewrite(page, start);
    foreach (env.sb.accepted_log[i]) begin
      bm_tb_req q = env.sb.accepted_log[i];
      longint unsigned on_page = cfg.page_of(q.line);
      if (q.write || q.accept_cycle < start) continue;
      if (on_page == longint'(page) && q.accept_cycle < overflow.aw_cycle &&
          q.done_cycle > overflow.aw_cycle)
        in_flight++;
      if (on_page == longint'(other) && first_read >= 0 && q.accept_cycle > first_read &&
          q.done_cycle < last_write)
        beside++;
    end
    env.sb.accepted_log.delete();
    read_page(page);

    quick_memory();
    if (round == 0) raise_minors(hot_only, 126);
  end
  env.check(in_flight >= 4, "reads in flight", $sformatf(
            "%0d reads of the page were in flight at the overflow", in_flight));
  env.check(beside >= 10, "other page served", $sformatf(
            "%0d reads of another page served during the re-encryption", beside));
  env.sb.keep_log = 0;
  check_no_fault("reenc_reads_in_flight");
endtask

// All sixteen write trackers hold writes that overflow on one page
task reenc_sixteen_writes();
  int page = 7;
  line_t lines[$];
  int ones[$];
  int none[$];
  reenc_protect();
  for (int j = 0; j < 16; j++) begin
    lines.push_back(page_line(page, 4 * j + 1));
    ones.push_back(4 * j + 1);
  end

  quick_memory();
  raise_minors(lines, 127);
  default_latency();
  note_page(page);

  // Sixteen writes, reads of the same lines behind them and one write to another page
  foreach (lines[k]) send(write_line(lines[k], any_id()), 64);
  foreach (lines[k]) send(read_line(lines[k], any_id()), 64);
  send(write_line(page_line(page + 1, 0), any_id()), 64);
  env.wait_idle();
  env.wait_memory_quiet();
  check_rewrites("reenc_sixteen_writes", page, 1, none);
  check_counters("reenc_sixteen_writes", page, 48'd1, ones, none);
  read_page(page);
  check_no_fault("reenc_sixteen_writes");
endtask

// A read and a write of line 0 wait when a write to line 1 overflows
task reenc_older_pending();
  int page = 11;
  line_t line0 = page_line(page, 0);
  line_t line1 = page_line(page, 1);
  line_t first_only[$];
  int ones[$];
  int none[$];
  reenc_protect();
  first_only.push_back(line1);

  quick_memory();
  send(write_line(line0, any_id()));
  raise_minors(first_only, 127);

  for (int round = 0; round < 3; round++) begin
    string name = $sformatf("reenc_older_pending round %0d", round);
    default_latency();
    note_page(page);
    case (round)
      // R0 and W0 in order, then W1
      0: begin
        bm_tb_txn r0 = read_line(line0, 1);
        send(r0);
        while (!r0.ar_done) env.wait_cycles(1);
        send(write_line(line0, 2));
        send(write_line(line1, 3));
      end
      // R0 whose data the memory holds back, so that W0 waits behind it for long
      1: begin
        bm_tb_txn r0 = read_line(line0, 1);
        send(r0);
        while (!r0.ar_done) env.wait_cycles(1);
        send(write_line(line0, 2));
        while (env.mem.hold_reads(line0, 1500) == 0) env.wait_cycles(1);
        send(write_line(line1, 3));
      end
      // W0 has its counter before W1 overflows, and R0 waits behind W0
      default: begin
        send(write_line(line0, 2));
        env.wait_cycles(40);
        send(read_line(line0, 1));
        send(write_line(line1, 3));
      end
    endcase
    env.wait_idle();
    env.wait_memory_quiet();
    check_rewrites(name, page, 1, none);
    ones.delete();
    ones.push_back(1);
    if (round < 2) ones.push_back(0);
    check_counters(name, page, 48'(round + 1), ones, none);
    send(read_line(line0, 4));
    send(read_line(line1, 5));
    env.wait_idle();

    quick_memory();
    if (round < 2) raise_minors(first_only, 126);
  end
  check_no_fault("reenc_older_pending");
endtask

// Overflows on a second page wait, overflows on the same page join
task reenc_second_overflow();
  int page = 13;
  int other = 14;
  int a_index = 4;
  int c_index = 30;
  int d_index = 50;
  int b_index = 9;
  line_t hot[$];
  int page_ones[$];
  int other_ones[$];
  int none[$];
  longint start;
  longint page_first;
  longint page_last;
  longint other_first;
  longint other_last;
  int unsigned waited = 0;
  reenc_protect();
  hot.push_back(page_line(page, a_index));
  hot.push_back(page_line(page, c_index));
  hot.push_back(page_line(other, b_index));

  quick_memory();
  send(write_line(page_line(page, d_index), any_id()));
  raise_minors(hot, 127);
  default_latency();
  note_page(page);
  note_page(other);
  start = env.cycle;

  // Two overflows on the page and one on the other page, back to back
  send(write_line(page_line(page, a_index), 1));
  send(write_line(page_line(page, c_index), 2));
  send(write_line(page_line(other, b_index), 3));

  // A write and a read of the page once its re-encryption is under way
  while (sequencer_reads(
      page, start
  ) + sequencer_reads(
      other, start
  ) == 0 &&
  waited++
  < 5000)
    env.wait_cycles(1);
  env.check(waited < 5000, "re-encryption started", $sformatf("after %0d cycles", waited));
  send(write_line(page_line(page, d_index), 4));
  send(read_line(page_line(page, a_index), 5));
  env.wait_idle();
  env.wait_memory_quiet();

  check_rewrites("reenc_second_overflow", page, 1, none);
  check_rewrites("reenc_second_overflow", other, 1, none);
  page_ones = '{a_index, c_index, d_index};
  other_ones.push_back(b_index);
  check_counters("reenc_second_overflow", page, 48'd1, page_ones, none);
  check_counters("reenc_second_overflow", other, 48'd1, other_ones, none);

  // One page at a time
  page_first  = first_sequencer_read(page, start);
  page_last   = last_rewrite(page, start);
  other_first = first_sequencer_read(other, start);
  other_last  = last_rewrite(other, start);
  env.check(
      page_first >= 0 && other_first >= 0 && (page_last < other_first || other_last < page_first),
      "one page at a time", $sformatf(
      "page %0d from %0d to %0d, page %0d from %0d to %0d",
      page,
      page_first,
      page_last,
      other,
      other_first,
      other_last
      ));
  read_page(page);
  read_page(other);
  check_no_fault("reenc_second_overflow");
endtask

// Reads accepted one a cycle around the overflow. Those whose data read is out but whose
// counter is not yet in when the page blocks must read their line again.
task reenc_held_read_reissue();
  int page = 17;
  int hot_index = 40;
  line_t hot = page_line(page, hot_index);
  line_t lines[$];
  line_t hot_only[$];
  int ones[$];
  int none[$];
  int unsigned reached = 0;
  reenc_protect();
  for (int j = 0; j < 8; j++) lines.push_back(page_line(page, j));
  hot_only.push_back(hot);
  ones.push_back(hot_index);

  quick_memory();
  write_all(lines);
  raise_minors(hot_only, 127);
  fork
    watch_data_reads();
  join_none

  for (int round = 0; round < 4; round++) begin
    string name = $sformatf("reenc_held_read_reissue round %0d", round);
    bm_tb_txn overflow = write_line(hot, 63);
    default_latency();
    note_page(page);
    data_reads.delete();

    // Write data late, so that the overflow falls inside the stream of reads
    overflow.w_delay = 6 + 4 * round;
    send(overflow, 64);
    for (int i = 0; i < 24; i++) send(read_line(lines[i%8], 6'(i)), 64);
    env.wait_idle();
    env.wait_memory_quiet();
    if (reads_again() > 0) reached++;
    $display("%s: %0d reads went downstream twice", name, reads_again());
    check_rewrites(name, page, 1, none);
    check_counters(name, page, 48'(round + 1), ones, none);
    read_all(lines);

    quick_memory();
    if (round < 3) raise_minors(hot_only, 126);
  end
  watching = 0;
  env.check(reached >= 1, "held reads read again", $sformatf(
            "%0d of 4 rounds had a held read that went downstream twice", reached));
  check_no_fault("reenc_held_read_reissue");
endtask

// Partial writes whose own increment overflows redo their merge under the new major
task reenc_partial_overflow();
  int page = 19;
  int hot_index = 3;
  line_t hot = page_line(page, hot_index);
  line_t hot_only[$];
  int ones[$];
  int none[$];
  int unsigned redone = 0;
  reenc_protect();
  hot_only.push_back(hot);
  ones.push_back(hot_index);

  quick_memory();
  send(write_line(page_line(page, 4), any_id()));
  raise_minors(hot_only, 127);
  fork
    watch_data_reads();
  join_none

  for (int round = 0; round < 3; round++) begin
    string name = $sformatf("reenc_partial_overflow round %0d", round);
    bm_tb_txn t;
    default_latency();
    note_page(page);
    data_reads.delete();
    case (round)
      0: begin
        t = new(1, 9, {hot, 6'b0}, 3, 4, BURST_INCR);
        t.fill(50);
      end
      1: begin
        t = new(1, 9, {hot, 6'b0} + 40'($urandom_range(15) * 4), 0, 2, BURST_INCR);
        t.fill();
      end
      default: begin
        t = new(1, 9, {hot, 6'b0} + 40'h10, 1, 4, BURST_WRAP);
        t.fill();
      end
    endcase
    send(t);
    send(read_line(hot, 10));
    env.wait_idle();
    env.wait_memory_quiet();
    if (data_reads.exists({6'd9, hot}) && data_reads[{6'd9, hot}] == 2) redone++;
    check_rewrites(name, page, 1, none);
    check_counters(name, page, 48'(round + 1), ones, none);
    read_page(page);

    quick_memory();
    if (round < 2) raise_minors(hot_only, 126);
  end
  watching = 0;
  env.check(redone == 3, "merges redone", $sformatf(
            "%0d of 3 overflowing partial writes read their line again after the release", redone));
  check_no_fault("reenc_partial_overflow");
endtask

// A partial write has read the old counter for its merge when another write overflows
task reenc_partial_merge_held();
  int page = 21;
  line_t hot = page_line(page, 0);
  line_t merged = page_line(page, 1);
  line_t hot_only[$];
  int ones[$];
  int none[$];
  int delays[$] = '{5, 20, 40, 70};
  int unsigned reached = 0;
  reenc_protect();
  hot_only.push_back(hot);
  ones.push_back(0);
  ones.push_back(1);

  quick_memory();
  send(write_line(merged, any_id()));
  raise_minors(hot_only, 127);
  fork
    watch_data_reads();
  join_none

  foreach (delays[round]) begin
    string name = $sformatf("reenc_partial_merge_held round %0d", round);
    bm_tb_txn partial = new(1, 7, {merged, 6'b0}, 3, 4, BURST_INCR);
    partial.fill(60);
    default_latency();
    note_page(page);
    data_reads.delete();

    send(partial);
    env.wait_cycles(delays[round]);
    send(write_line(hot, 8));
    env.wait_idle();
    env.wait_memory_quiet();
    if (reads_again() > 0) reached++;
    $display("%s: %0d merges read their line twice", name, reads_again());
    check_rewrites(name, page, 1, none);
    check_counters(name, page, 48'(round + 1), ones, none);
    send(read_line(merged, any_id()));
    send(read_line(hot, any_id()));
    env.wait_idle();

    quick_memory();
    if (round < delays.size() - 1) raise_minors(hot_only, 126);
  end
  watching = 0;
  env.check(reached >= 2, "merges redone", $sformatf(
            "%0d of %0d rounds redid the merge after the release", reached, delays.size()));
  check_no_fault("reenc_partial_merge_held");
endtask

// A line tampered before the re-encryption stays as it is, and the rest of the page moves on
task reenc_tampered_line();
  int page = 23;
  int hot_index = 20;
  int bad_index = 3;
  line_t hot = page_line(page, hot_index);
  line_t bad = page_line(page, bad_index);
  line_t lines[$];
  line_t hot_only[$];
  line_data_t tampered;
  int ones[$];
  int skip[$];
  bit [31:0] info;
  bit [31:0] status;
  bit [39:0] addr;
  longint unsigned validated_before;
  longint unsigned validated_after;
  int unsigned errors_before;
  reenc_protect();
  for (int j = 0; j < 8; j++) lines.push_back(page_line(page, j));
  hot_only.push_back(hot);
  ones.push_back(hot_index);
  skip.push_back(bad_index);

  quick_memory();
  write_all(lines);
  raise_minors(hot_only, 127);
  default_latency();
  check_no_fault("reenc_tampered_line, before");

  env.mem.flip(bad, 9'($urandom_range(511)));
  env.sb.mark_bad(bad);
  tampered = env.mem.peek(bad);
  note_page(page);
  read_validated(validated_before);
  send(write_line(hot, any_id()));
  env.wait_idle();
  env.wait_memory_quiet();
  read_validated(validated_after);

  // Fault recorded, line left alone, page released
  read_fault(info, addr);
  env.check(info[0] && info[4:1] == 4'(FAULT_TAG_MISMATCH), "fault recorded", $sformatf(
            "FAULT_INFO %h, FAULT_ADDR %h", info, addr));
  env.take_event(1, "FAULT");
  env.read_status(status);
  env.check(status[1:0] == 2'd1, "still protected", $sformatf("STATUS %h", status));
  check_rewrites("reenc_tampered_line", page, 1, skip);
  check_counters("reenc_tampered_line", page, 48'd1, ones, skip);
  env.check(env.mem.peek(bad) == tampered, "tampered line kept", "ciphertext unchanged in memory");
  env.check(validated_after - validated_before == 64 * 9, "validated bytes", $sformatf(
            "%0d bytes for 9 lines compared, the tampered one included",
            validated_after - validated_before
            ));

  // Only the tampered line fails
  errors_before = env.sb.error_responses;
  read_page(page);
  env.check(env.sb.error_responses - errors_before == 1, "one bad line", $sformatf(
            "%0d error responses over the page", env.sb.error_responses - errors_before));
endtask

// The counter block is evicted while the re-encryption waits for a read, tampered with in
// memory, and fails its verification when the sequencer fetches it
task reenc_counter_block_tampered();
  int page = 25;
  int hot_index = 10;
  line_t hot = page_line(page, hot_index);
  line_t reader = page_line(page, 2);
  line_t block = cfg.ctr_line(hot);
  line_t lines[$];
  line_t hot_only[$];
  line_t others[$];
  int none[$];
  int unsigned writebacks_before;
  int unsigned errors_before;
  int unsigned waited = 0;
  int fresh_page = 200;
  bit [31:0] info;
  bit [39:0] addr;
  reenc_protect();
  for (int j = 0; j < 4; j++) lines.push_back(page_line(page, j));
  for (int j = 0; j < 4; j++) others.push_back(page_line(page + 1, j));
  hot_only.push_back(hot);

  quick_memory();
  write_all(lines);
  write_all(others);
  raise_minors(hot_only, 127);
  default_latency();
  note_page(page);

  // A read of the page that has its counter and whose data the memory holds back. The
  // overflowing write waits behind it until the counter block has been pushed out, which takes
  // up to the read's hold of 40,000 cycles, so the response limit is that hold plus 10,000
  // cycles for the fault and the release of the page.
  env.set_progress_limit(50_000);
  send(read_line(reader, 1));
  while (env.mem.hold_reads(reader, 40_000) == 0 && waited++ < 1000) env.wait_cycles(1);
  env.check(waited < 1000, "read held", "data read of the page held in memory");
  env.wait_cycles(50);
  send(write_line(hot, 2));
  env.wait_cycles(200);

  // Evict the counter block through writes to fresh pages, then tamper with it in memory
  writebacks_before = engine_writes(block);
  for (int round = 0; round < 10 && engine_writes(block) == writebacks_before; round++) begin
    for (int i = 0; i < 40; i++)
    send(write_line(cfg.region_line(64 * (fresh_page + i) + (i * 7) % 64), any_id()), 16);
    fresh_page += 40;
    while (env.mem.meta_wr_out.exists(block) && env.mem.meta_wr_out[block] > 0) env.wait_cycles(1);
    env.wait_cycles(300);
  end
  while (env.mem.meta_wr_out.exists(block) && env.mem.meta_wr_out[block] > 0) env.wait_cycles(1);
  env.check(engine_writes(block) > writebacks_before, "counter block evicted", $sformatf(
            "block %h written back %0d times", block, engine_writes(block) - writebacks_before));
  env.mem.flip(block, 9'd0);
  for (int j = 0; j < 64; j++) env.sb.mark_bad(page_line(page, j));
  refuse_writes(page);
  errors_before = env.sb.error_responses;

  // The held write and a later read of the page fail, the other page is served
  void'(env.mem.hold_reads(reader, 0));
  send(read_line(page_line(page, 0), 3));
  send(read_line(page_line(page + 1, 0), 4));
  env.wait_idle();
  env.wait_memory_quiet();
  read_fault(info, addr);
  env.check(info[0] && info[4:1] == 4'(FAULT_VERIFY_MISMATCH) && info[15:12] == 4'd0,
            "fault recorded", $sformatf("FAULT_INFO %h, FAULT_ADDR %h", info, addr));
  check_rewrites("reenc_counter_block_tampered", page, 0, none);
  env.check(env.sb.error_responses - errors_before == 2, "held requests fail", $sformatf(
            "%0d error responses", env.sb.error_responses - errors_before));
  read_all(others);
endtask

// Reset while a page is re-encrypted, twice, then a session in which it completes
task reenc_reset();
  int page = 27;
  int hot_index = 33;
  line_t hot = page_line(page, hot_index);
  line_t lines[$];
  line_t plain_lines[$];
  line_t hot_only[$];
  int ones[$];
  int none[$];
  bit [31:0] status;
  bit [31:0] info;
  for (int j = 0; j < 8; j++) lines.push_back(page_line(page, 2 * j));
  for (int j = 0; j < 4; j++) plain_lines.push_back(pass_line(j));
  hot_only.push_back(hot);
  ones.push_back(hot_index);

  for (int round = 0; round < 3; round++) begin
    string name = $sformatf("reenc_reset round %0d", round);
    longint start;
    int unsigned target;
    int unsigned waited = 0;
    reenc_protect();
    quick_memory();
    if (round > 0) read_page(page);
    write_all(lines);
    raise_minors(hot_only, 127);
    default_latency();
    note_page(page);
    start = env.cycle;

    send(write_line(hot, any_id()));
    for (int i = 0; i < 8; i++) send(read_line(lines[i], any_id()));
    for (int i = 0; i < 4; i++) send(write_line(plain_lines[i], any_id()));

    // The last session lets the re-encryption finish
    if (round == 2) begin
      env.wait_idle();
      env.wait_memory_quiet();
      check_rewrites(name, page, 1, none);
      check_counters(name, page, 48'd1, ones, none);
      read_page(page);
      break;
    end

    // Reset once the sequencer has some lines of the page in hand
    target = 4 + 20 * round;
    while (sequencer_progress(
        page, start
    ) < target && waited < 20_000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.check(waited < 20_000, {name, ", re-encryption under way"}, $sformatf(
              "%0d sequencer reads and writes", sequencer_progress(page, start)));
    env.apply_reset($urandom_range(8, 1));

    // An access in the first cycle after reset
    env.master.send(read_line(plain_lines[0], 1));
    env.master.send(write_line(plain_lines[1], 2));
    env.wait_idle();
    env.read_status(status);
    env.apb.read_ok(REG_FAULT_INFO, info);
    env.check(status[1:0] == 2'd0 && !info[0], {name, ", bypass after reset"}, $sformatf(
              "STATUS %h FAULT_INFO %h", status, info));
    read_all(plain_lines);
  end
  check_no_fault("reenc_reset");
endtask

// The major of a page is set to its largest value in the cache, and the next overflow must
// enter the fail state
task reenc_major_wrap();
  int page = 31;
  int hot_index = 12;
  line_t hot = page_line(page, hot_index);
  line_t plain_line = pass_line(4);
  line_t lines[$];
  bit [31:0] status;
  bit [31:0] info;
  bit [31:0] events;
  bit [39:0] addr;
  bit acked = 0;
  int unsigned errors_before;
  reenc_protect();
  for (int j = 0; j < 4; j++) lines.push_back(page_line(page, j));

  // Counter block in the cache with a pattern we can find, then the major and minor set there
  write_all(lines);
  send(write_line(hot, any_id()));
  send(write_line(hot, any_id()));
  env.wait_idle();
  env.wait_memory_quiet();
  env.wait_cycles(50);
  if (!preload_counter(page, hot_index, 48'hFFFF_FFFF_FFFF, 7'd127)) begin
    env.check(0, "preload", "counter block not found in the cache");
    return;
  end

  errors_before = env.sb.error_responses;
  send(write_line(hot, any_id()));
  while (env.master.pending() > 0) env.wait_cycles(1);
  refuse_writes(page);
  env.sb.enter_fail();
  env.wait_idle();
  env.wait_cycles(20);
  env.read_status(status);
  env.check(status[1:0] == 2'd2 && !status[2], "fail state, keys zeroized", $sformatf(
            "STATUS %h", status));
  read_fault(info, addr);
  env.check(info[0] && info[4:1] == 4'(FAULT_MAJOR_WRAP), "major wrap recorded", $sformatf(
            "FAULT_INFO %h", info));
  env.apb.read_ok(REG_EVENTS, events);
  env.check(events[2], "FAIL event", $sformatf("EVENTS %h", events));
  env.check(env.sb.error_responses - errors_before == 1, "overflowing write", $sformatf(
            "%0d error responses", env.sb.error_responses - errors_before));

  // Region errors afterwards, pass-through served, no key accepted
  read_all(lines);
  send(write_line(lines[1], any_id()));
  send(write_line(plain_line, any_id()));
  send(read_line(plain_line, any_id()));
  env.wait_idle();
  env.check(env.sb.error_responses - errors_before == 6, "region refused", $sformatf(
            "%0d error responses", env.sb.error_responses - errors_before));

  // The key port rule keeps an offer up until it is acknowledged, so it stays up to the end
  env.keys.draw_fresh();
  env.keys.vif.key_enc   = env.keys.enc;
  env.keys.vif.key_mac   = env.keys.mac;
  env.keys.vif.key_valid = 1;
  for (int i = 0; i < 300; i++) begin
    env.wait_cycles(1);
    acked |= env.keys.vif.key_ack;
  end
  env.check(!acked, "key offer", "not acknowledged in the fail state");
endtask

// Random reads and writes over six lines on two pages, so that minors overflow often
task reenc_random();
  int pages[$] = '{29, 30};
  int indices[$] = '{0, 1, 8, 5, 40, 41};
  line_t lines[$];
  int unsigned start_writes[$];
  int unsigned count = 0;
  int unsigned metadata_before = 0;
  int unsigned metadata_after = 0;
  reenc_protect();
  foreach (indices[k]) lines.push_back(page_line(pages[k/3], indices[k]));
  foreach (pages[p]) start_writes.push_back(engine_writes(page_line(pages[p], 63)));
  foreach (lines[k])
    metadata_before += engine_writes(
        cfg.mac_line(lines[k])
    ) + engine_writes(
        cfg.ctr_line(lines[k])
    );

  // Writes to many fresh pages between the rounds evict the pages' metadata, so that the
  // scoreboard checks re-encrypted tags and counter blocks as they are written back
  env.mem.ready_percent = 80;
  env.mem.valid_percent = 80;
  env.master.ready_percent = 80;
  env.master.valid_percent = 90;
  for (int round = 0; round < 2; round++) begin
    random_traffic(3000, lines, 60, 24, 2);
    evict_metadata(100 + 300 * round, 300);
  end
  env.wait_idle();
  env.wait_memory_quiet();
  foreach (lines[k])
    metadata_after += engine_writes(cfg.mac_line(lines[k])) + engine_writes(cfg.ctr_line(lines[k]));
  env.check(metadata_after > metadata_before, "metadata written back", $sformatf(
            "%0d write-backs of their metadata, %0d tags and %0d counter blocks checked",
            metadata_after - metadata_before,
            env.sb.tag_checks,
            env.sb.ctr_checks
            ));

  // Line 63 of each page is only ever written by the sequencer
  foreach (pages[p]) count += engine_writes(page_line(pages[p], 63)) - start_writes[p];
  env.check(count >= 4, "re-encryptions", $sformatf("%0d pages re-encrypted", count));
  read_all(lines);
  check_no_fault("reenc_random");
endtask

// fail_i around the first AW of a sequencer write

// Sequencer write of a line since a cycle, from the memory's records, or null
function bm_tb_mem_write sequencer_write(line_t line, longint first);
  foreach (env.mem.engine_writes[i]) begin
    bm_tb_mem_write w = env.mem.engine_writes[i];
    if (w.id[6:4] == 3'd2 && line_of(w.addr) == line && w.accepted >= first) return w;
  end
  return null;
endfunction

// Line 4 of the page is driven to minor 127 beside lines 0 to 31, and its next write starts the
// re-encryption. The memory holds every line read of the re-encryption except line 1's, so the
// sequencer's first AW is line 1's. Returns the cycle of the RLAST of line 1's read, or -1.
task fail_reenc_aw_setup(string name, int page, output longint start, output longint returned);
  line_t lines[$];
  line_t hot_only[$];
  line_t hot = page_line(page, 4);
  returned = -1;
  for (int j = 0; j < 32; j++) lines.push_back(page_line(page, j));
  hot_only.push_back(hot);
  reenc_protect();
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
  quick_memory();
  write_all(lines);
  raise_minors(hot_only, 126);
  env.check(counter_of(hot) == {48'd0, 7'd127}, {name, ", minor 127"}, {
            "line 4 under ", counter_text(hot)});
  for (int j = 0; j < 64; j++) if (j != 1) env.mem.hold_r_line[page_line(page, j)] = 1;

  // A fixed latency keeps the sequencer's timing the same from round to round
  env.mem.latency_min = 16;
  env.mem.latency_max = 16;
  note_page(page);
  start = env.cycle;
  send(write_line(hot, any_id()));

  // RLAST of line 1's read
  for (int waited = 0; returned < 0 && waited < 10_000; waited++) begin
    env.wait_cycles(1);
    foreach (env.mem.engine_reads[i]) begin
      bm_tb_mem_read r = env.mem.engine_reads[i];
      if (sequencer_read(r, page, start) && line_of(r.addr) == page_line(page, 1) && r.last >= 0)
        returned = r.last;
    end
  end
  env.check(returned >= 0, {name, ", line 1 read"}, $sformatf(
            "sequencer read of line 1 returned at cycle %0d", returned));
endtask

// Every sequencer AW since a cycle has its four W beats and its B
function int unsigned sequencer_writes_open(longint first, output int unsigned total);
  int unsigned open = 0;
  total = 0;
  foreach (env.mem.engine_writes[i]) begin
    bm_tb_mem_write w = env.mem.engine_writes[i];
    if (w.id[6:4] != 3'd2 || w.accepted < first) continue;
    total++;
    if (w.last_w < 0 || w.data.size() != 4 || w.done < 0) open++;
  end
  return open;
endfunction

// The memory holds every line read of a re-encryption but line 1's, and AWREADY stays high.
// Round 0 runs without a fail and measures the cycles from the RLAST of line 1's read to the
// first offer of line 1's AW. The later rounds, each after a reset, raise fail_i so that the
// first fail cycle falls from eight cycles before that offer to four after it. In every round
// each sequencer AW must get its four W beats and its B, every request its one response, and the
// fail drain must end in time.
task fail_reenc_aw();
  int page = 61;
  line_t target = page_line(page, 1);
  longint gap = -1;
  int unsigned offered_before = 0;
  int unsigned not_offered = 0;
  for (int round = 0; round <= 13; round++) begin
    string name = $sformatf("fail_reenc_aw round %0d", round);
    int offset = round - 9;
    longint start;
    longint returned;
    longint raise_cycle;
    longint first_fail;
    longint last_response;
    int unsigned open;
    int unsigned total;
    int unsigned late = 0;
    bm_tb_mem_write line_write;
    string outcome;
    env.sb.keep_log = 1;
    env.sb.accepted_log.delete();
    fail_reenc_aw_setup(name, page, start, returned);
    if (returned < 0) return;

    // Offer of line 1's AW without a fail, AWREADY high, so the handshake is the first offer
    if (round == 0) begin
      line_write = sequencer_write(target, start);
      for (int waited = 0; line_write == null && waited < 2000; waited++) begin
        env.wait_cycles(1);
        line_write = sequencer_write(target, start);
      end
      env.check(line_write != null, {name, ", line 1 written"}, "sequencer AW of line 1 seen");
      if (line_write == null) return;
      gap = line_write.accepted - returned;
      $display("%s: line 1's AW offered %0d cycles after its read data returned", name, gap);
      env.mem.hold_r_line.delete();
      env.wait_idle();
      env.wait_engine_quiet();
      open = sequencer_writes_open(start, total);
      env.check(total == 64 && open == 0, {name, ", sequencer writes"}, $sformatf(
                "%0d of %0d AWs without all W beats or B", open, total));
      env.apply_reset($urandom_range(8, 1));
      continue;
    end

    // fail_i set now is sampled at the edge that ends the next cycle, three cycles before the
    // first fail cycle
    env.sb.fail_possible = 1;
    while (env.cycle < returned + gap + offset - 4) env.wait_cycles(1);
    raise_cycle = env.cycle;
    env.keys.vif.fail = 1;
    first_fail = raise_cycle + 4;
    wait_fail_irq(100);
    env.check(fail_irq_seen >= 0, {name, ", fail interrupt"}, $sformatf(
              "fail_i raised at cycle %0d, interrupt seen at %0d", raise_cycle, fail_irq_seen));

    // The held reads are let out, so the block can take their data and drain
    env.wait_cycles(50);
    env.mem.hold_r_line.delete();
    wait_fail_drain(5000);
    for (int waited = 0; sequencer_writes_open(start, total) > 0 && waited < 1000; waited++) begin
      env.wait_cycles(1);
    end
    open = sequencer_writes_open(start, total);
    line_write = sequencer_write(target, start);
    outcome = "not offered";
    if (line_write == null) not_offered++;
    else begin
      if (line_write.accepted < first_fail) offered_before++;
      outcome = $sformatf(
          "taken at %0d, %0d W beats, B at %0d",
          line_write.accepted - first_fail,
          line_write.data.size(),
          line_write.done - first_fail
      );
      if (line_write.done < 0)
        outcome = $sformatf(
            "taken at %0d, %0d W beats, no B",
            line_write.accepted - first_fail,
            line_write.data.size()
        );
    end
    $display(
        "%s: first fail cycle %0d cycles after line 1's offer without a fail (%0d by the interrupt), line 1's AW %s, %0d sequencer AWs",
        name, first_fail - (returned + gap), first_fail_cycle() - (returned + gap), outcome, total);
    env.check(open == 0, {name, ", sequencer writes complete"}, $sformatf(
              "%0d of %0d sequencer AWs without four W beats and a B", open, total));

    // One response each, in flight ones within 64 cycles of the first fail cycle, and CHANGING
    // clear within 200 cycles of the last response on either port (plus one STATUS poll)
    last_response = env.sb.last_progress;
    foreach (env.mem.engine_reads[i])
    if (env.mem.engine_reads[i].last > last_response) last_response = env.mem.engine_reads[i].last;
    foreach (env.mem.engine_writes[i])
    if (env.mem.engine_writes[i].done > last_response)
      last_response = env.mem.engine_writes[i].done;
    foreach (env.sb.accepted_log[i]) begin
      bm_tb_req q = env.sb.accepted_log[i];
      if (q.accept_cycle <= first_fail && (q.done_cycle == 0 || q.done_cycle > first_fail + 64))
        late++;
    end
    env.check(env.sb.outstanding() == 0 && late == 0, {name, ", responses"}, $sformatf(
              "%0d requests outstanding, %0d in flight at the fail answered late",
              env.sb.outstanding(),
              late
              ));
    env.check(fail_drained >= 0 && fail_drained - last_response <= 208, {name, ", fail drain"},
              $sformatf(
              "STATUS.CHANGING read 0 at cycle %0d, last response on the ports at %0d",
              fail_drained,
              last_response
              ));
    env.sb.keep_log   = 0;
    env.keys.vif.fail = 0;
    leave_fail(name);
  end
  env.check(gap >= 0 && offered_before > 0 && not_offered > 0, "fail_reenc_aw, sweep", $sformatf(
            "%0d rounds with line 1's AW offered before the first fail cycle, %0d with none offered",
            offered_before,
            not_offered
            ));
endtask
