// Streaming, wiping and held partial-write tests, members of bm_tb_tests

// Downstream reads by kind
int unsigned stream_data_reads;
int unsigned stream_mac_reads;
int unsigned stream_ctr_reads;
int unsigned stream_tree_reads;
int unsigned stream_other_reads;
int unsigned stream_engine_writes;
int unsigned stream_mac_seen[line_t];
int unsigned stream_ctr_seen[line_t];
int unsigned stream_node_seen[line_t];
bit stream_counting;
bit stream_monitor_running;

// Downstream monitor

function void stream_clear();
  stream_data_reads = 0;
  stream_mac_reads = 0;
  stream_ctr_reads = 0;
  stream_tree_reads = 0;
  stream_other_reads = 0;
  stream_engine_writes = 0;
  stream_mac_seen.delete();
  stream_ctr_seen.delete();
  stream_node_seen.delete();
endfunction

// Kind of a downstream read, by the metadata address map
function void stream_count_read(bit [39:0] addr);
  line_t line = line_of(addr);
  if (cfg.in_region(addr)) stream_data_reads++;
  else if (cfg.is_mac_line(line)) begin
    stream_mac_reads++;
    stream_mac_seen[line]++;
  end else if (cfg.is_ctr_line(line)) begin
    stream_ctr_reads++;
    stream_ctr_seen[line]++;
  end else if (cfg.in_meta(addr)) begin
    stream_tree_reads++;
    stream_node_seen[line]++;
  end else stream_other_reads++;
endfunction

// Handshakes are sampled half a cycle after the drivers move, as the environment does
task stream_monitor();
  forever begin
    @(negedge env.dn.clk);
    if (!stream_counting || !env.dn.rst_n) continue;
    if (env.dn.arvalid === 1'b1 && env.dn.arready === 1'b1) stream_count_read(env.dn.araddr);
    if (env.dn.awvalid === 1'b1 && env.dn.awready === 1'b1 && env.dn.awid[7])
      stream_engine_writes++;
  end
endtask

task stream_start();
  stream_clear();
  if (!stream_monitor_running) begin
    stream_monitor_running = 1;
    fork
      stream_monitor();
    join_none
  end
  stream_counting = 1;
endtask

// Within 5% plus two of the expected count
function bit stream_near(int unsigned seen, int unsigned expected);
  int unsigned margin = expected / 20 + 2;
  return seen + margin >= expected && seen <= expected + margin;
endfunction

// Cold sequential reads

// A read and a write of one line on each of a number of other pages. The pages are nine apart,
// so that their counter blocks and level-1 nodes reach every set of the cache, and the line
// moves through the page, so that the MAC lines do too. The reads come first, so that the
// writes leave the cache full of dirty lines.
task stream_other_traffic(int first_page, int pages, int unsigned depth = 32);
  line_t others[$];
  for (int p = 0; p < pages; p++)
    others.push_back(cfg.page_line(64'(first_page + 9 * p), 8 * (p % 8)));
  others.shuffle();
  foreach (others[i]) send(read_line(others[i], any_id()), depth);
  others.shuffle();
  foreach (others[i]) send(write_line(others[i], any_id()), depth);
  env.wait_idle();
endtask

// Counter block or tree node above one of the stream's pages
function bit stream_node(int level, longint unsigned node, line_t first, int unsigned stream_lines);
  longint unsigned first_page = cfg.page_of(first);
  longint unsigned end_page = first_page + 64'(stream_lines / 64);
  return ((node + 1) << (3 * level)) > first_page && (node << (3 * level)) < end_page;
endfunction

// Metadata of the stream: its MAC lines, counter blocks and the tree nodes above its pages
function bit stream_metadata(line_t line, line_t first, int unsigned stream_lines);
  longint unsigned node;
  int level;
  if (cfg.is_mac_line(line))
    return line >= cfg.mac_line(first) && line <= cfg.mac_line(first + 34'(stream_lines - 1));
  level = cfg.level_of(line, node);
  if (level < 0) return 0;
  return stream_node(level, node, first, stream_lines);
endfunction

// Valid, dirty and stream-owned lines on chip, from the cache view, and the first owned line
function void stream_cache_census(line_t first, int unsigned stream_lines,
                                  output int unsigned ways, output int unsigned valid,
                                  output int unsigned dirty, output int unsigned owned,
                                  output line_t first_owned);
  ways = 0;
  valid = 0;
  dirty = 0;
  owned = 0;
  first_owned = '0;
  if (tree_view == null) return;
  for (int set = 0; set < int'(tree_view.sets()); set++)
  for (int way = 0; way < 4; way++) begin
    bit line_dirty;
    line_t line;
    ways++;
    if (!tree_view.way_line(set, way, line_dirty, line)) continue;
    valid++;
    dirty += line_dirty;
    if (!stream_metadata(line, first, stream_lines)) continue;
    if (owned++ == 0) first_owned = line;
  end
endfunction

// Cache full, some of it dirty, and nothing of the stream on chip
function void stream_check_cache(int unsigned ways, int unsigned valid, int unsigned dirty,
                                 int unsigned owned, line_t first_owned);
  longint unsigned node;
  int first_level = cfg.level_of(first_owned, node);
  env.check(ways > 0 && valid == ways && dirty > 0 && owned == 0, "cache before the stream",
            $sformatf(
            "%0d of %0d ways valid, %0d dirty, %0d holding the stream's metadata (first %h, level %0d)",
            valid,
            ways,
            dirty,
            owned,
            first_owned,
            first_level
            ));
endfunction

// Tree-node reads during the stream per level, all of them and those of the stream's own nodes
function void stream_node_levels(line_t first, int unsigned stream_lines, output string text,
                                 output int unsigned own_reads);
  int unsigned reads[int];
  int unsigned own  [int];
  int unsigned nodes[int];
  own_reads = 0;
  text = "";
  foreach (stream_node_seen[line]) begin
    longint unsigned node;
    int level = cfg.level_of(line, node);
    if (level < 1) continue;
    reads[level] = (reads.exists(level) ? reads[level] : 0) + stream_node_seen[line];
    nodes[level] = (nodes.exists(level) ? nodes[level] : 0) + 1;
    if (stream_node(level, node, first, stream_lines)) begin
      own[level] = (own.exists(level) ? own[level] : 0) + stream_node_seen[line];
      own_reads += stream_node_seen[line];
    end
  end
  for (int level = 1; level < int'(cfg.depth()); level++) begin
    int unsigned level_reads = reads.exists(level) ? reads[level] : 0;
    int unsigned level_nodes = nodes.exists(level) ? nodes[level] : 0;
    int unsigned level_own = own.exists(level) ? own[level] : 0;
    if (level > 1) text = {text, ", "};
    text = {
      text,
      $sformatf(
          "level %0d: %0d reads of %0d nodes, %0d of the stream's own",
          level,
          level_reads,
          level_nodes,
          level_own
      )
    };
  end
endfunction

function void stream_spread(ref line_t lines[$], input int first_page, input int pages);
  lines.delete();
  for (int p = 0; p < pages; p++)
  for (int j = 0; j < 8; j++) lines.push_back(cfg.page_line(64'(first_page + p), 8 * j));
endfunction

// The measured reads of consecutive lines, in address order on eight IDs with RREADY high. The
// caller sets the memory's latency. The memory returns ready reads of different IDs in any order.
task stream_measure(string name, line_t lines[$]);
  int unsigned stream_lines = lines.size();
  int unsigned stream_pages = stream_lines / 64;
  longint unsigned first_node = cfg.page_of(lines[0]) / 8;
  longint unsigned end_node = (cfg.page_of(lines[0]) + 64'(stream_pages) + 7) / 8;
  int unsigned stream_nodes = int'(end_node - first_node);
  int unsigned level1_nodes = 0;
  int unsigned mac_lines = 0;
  int unsigned ctr_blocks = 0;
  int unsigned own_node_reads;
  string levels;
  real fraction;
  longint cycles;

  env.mem.ready_percent = 100;
  env.mem.valid_percent = 100;
  env.mem.any_order = 1;
  env.master.ready_percent = 100;
  stream_start();
  env.sb.beat_count = 0;
  env.sb.first_beat = -1;
  env.sb.first_ar = -1;
  env.sb.measure_beats = 1;
  foreach (lines[i]) send(read_line(lines[i], 6'(i % 8)), 64);
  env.wait_idle();
  env.sb.measure_beats = 0;
  stream_counting = 0;
  env.mem.any_order = 0;

  cycles = env.sb.last_beat - env.sb.first_ar + 1;
  fraction = env.sb.stream_share();
  // Metadata of the stream fetched at least once, prefetches beyond it aside
  for (int i = 0; i < int'(stream_lines); i += 8)
    if (stream_mac_seen.exists(cfg.mac_line(lines[i]))) mac_lines++;
  for (int i = 0; i < int'(stream_lines); i += 64)
    if (stream_ctr_seen.exists(cfg.ctr_line(lines[i]))) ctr_blocks++;
  for (longint unsigned k = first_node; k < end_node; k++)
    if (stream_node_seen.exists(cfg.tree_line(1, k))) level1_nodes++;
  stream_node_levels(lines[0], stream_lines, levels, own_node_reads);
  $display(
      "cold sequential reads: %0d beats in %0d cycles from the first AR to the last RLAST, %0.1f%% of the upstream peak",
      env.sb.beat_count, cycles, 100.0 * fraction);
  $display(
      "cold sequential reads: downstream %0d data lines, %0d MAC lines, %0d counter blocks, %0d tree nodes (%0d of the stream's own), %0d other, %0d engine writes",
      stream_data_reads, stream_mac_reads, stream_ctr_reads, stream_tree_reads, own_node_reads,
      stream_other_reads, stream_engine_writes);
  $display("cold sequential reads: node reads by level, %s", levels);

  env.check(stream_data_reads == stream_lines && stream_other_reads == 0, "data reads", $sformatf(
            "%0d data lines read for %0d reads, %0d reads outside the map",
            stream_data_reads,
            stream_lines,
            stream_other_reads
            ));
  env.check(
      mac_lines == stream_lines / 8 && ctr_blocks == stream_pages &&
      level1_nodes == stream_nodes,
      "cold start", $sformatf(
      "%0d of %0d MAC lines, %0d of %0d counter blocks and %0d of %0d level-1 nodes of the stream fetched",
      mac_lines,
      stream_lines / 8,
      ctr_blocks,
      stream_pages,
      level1_nodes,
      stream_nodes
      ));
  env.check(stream_near(stream_mac_reads, stream_lines / 8), "MAC line fetches", $sformatf(
            "%0d, expected %0d within 5%% plus 2", stream_mac_reads, stream_lines / 8));
  env.check(stream_near(stream_ctr_reads, stream_pages), "counter block fetches", $sformatf(
            "%0d, expected %0d within 5%% plus 2", stream_ctr_reads, stream_pages));
  env.check(fraction >= 0.80, "cold sequential throughput", $sformatf(
            "%0.3f, target at least 0.800", fraction));
  check_no_fault(name);
endtask

// The clean start: the stream is pushed out of the cache by writes to two other quarters of the
// region and reads of the first of them, which leave the cache full of clean metadata of other
// pages, so the measured reads start with nothing of theirs on chip and cause few write-backs.
task throughput_cold_spread();
  throughput_cold(1'b1);
endtask

// The stream is written first. Reads and writes of other pages then leave the cache full of their
// metadata, dirty lines included, so the measured reads start with nothing of theirs on chip and
// push dirty lines out as they run.
task throughput_cold(bit clean_start = 1'b0);
  line_t lines[$];
  line_t first_spread[$];
  line_t second_spread[$];
  int unsigned stream_lines = 8192;
  int unsigned ways, valid, dirty, owned;
  line_t first_owned;
  int quarters[3] = '{2, 3, 1};

  env.protect();
  for (int i = 0; i < int'(stream_lines); i++) lines.push_back(cfg.region_line(i));
  write_all(lines, 32);

  if (clean_start) begin
    stream_spread(first_spread, int'(cfg.pages() / 2), 256);
    stream_spread(second_spread, int'(cfg.pages() * 3 / 4), 256);
    write_all(first_spread, 32);
    write_all(second_spread, 32);
    read_all(first_spread, 32);
    env.wait_engine_quiet();
  end else begin
    // 768 requests to 384 pages of another quarter of the region. The replacement policy is the
    // design's own, so a line of the stream can stay behind, and we then repeat on another
    // quarter, at most twice.
    for (int round = 0; round < 3 && (round == 0 || owned > 0); round++) begin
      stream_other_traffic(int'(cfg.pages() / 4 * quarters[round]), 384);
      env.wait_engine_quiet();
      stream_cache_census(lines[0], stream_lines, ways, valid, dirty, owned, first_owned);
      $display(
          "cold sequential reads: %0d requests to other pages, %0d of the stream's lines on chip",
          768 * (round + 1), owned);
    end
    stream_check_cache(ways, valid, dirty, owned, first_owned);
  end

  default_latency();
  stream_measure("throughput_cold", lines);
endtask

// A stream of 128 pages in the middle of a region at 1 GiB, started from a cache full of dirty
// metadata of 384 other pages, with no second round to push out what the first left behind.
// Data and metadata traffic before the stream sees a fast memory, and during the stream writes
// are answered sooner than reads.
task throughput_cold_pages();
  line_t lines[$];
  int unsigned stream_lines = 8192;
  int unsigned ways, valid, dirty, owned;
  line_t first_owned;
  int other_pages[3] = '{8192, 12288, 4096};

  cfg.region_log2 = 26;
  cfg.region_base = 40'h00_4000_0000;
  cfg.meta_base = 40'h00_8000_0000;
  env.protect();

  // Stream from 0x4080_0000, pages 2,048 to 2,175
  env.mem.latency_min = 8;
  env.mem.latency_max = 24;
  for (int i = 0; i < int'(stream_lines); i++) lines.push_back(cfg.page_line(2048) + 34'(i));
  write_all(lines, 32);

  // One line on each of 384 pages from 0x4200_0000. The figure starts with nothing of the stream
  // on chip, and the replacement rule keeps dirty lines, so a line or node of the stream that this
  // pass leaves behind is pushed out by the same traffic on other pages, at most twice more.
  for (int round = 0; round < 3 && (round == 0 || owned > 0); round++) begin
    stream_other_traffic(other_pages[round], 384, 24);
    env.wait_engine_quiet();
    stream_cache_census(lines[0], stream_lines, ways, valid, dirty, owned, first_owned);
    $display(
        "cold sequential reads: cache after %0d requests to other pages, %0d of %0d ways valid, %0d dirty, %0d of the stream's lines",
        768 * (round + 1), valid, ways, dirty, owned);
  end
  stream_check_cache(ways, valid, dirty, owned, first_owned);

  default_latency();
  env.mem.write_latency_min = 20;
  env.mem.write_latency_max = 60;
  stream_measure("throughput_cold_pages", lines);
  env.mem.write_latency_max = 0;
endtask

// Wiping

// Rows of the tracker's buffers that are not zero, from the testbench view bound into the
// tracker. A gate-level netlist has no such view, and fails the check.
function bit wipe_view_present();
`ifdef BM_GATE_LEVEL
  return 1'b0;
`else
  return 1'b1;
`endif
endfunction

function int unsigned wipe_nonzero_rows();
`ifdef BM_GATE_LEVEL
  return 0;
`else
  return tb_top.u_dut.u_req_tracker.u_tb_buffer_view.nonzero_rows();
`endif
endfunction

function int unsigned wipe_total_rows();
`ifdef BM_GATE_LEVEL
  return 0;
`else
  return tb_top.u_dut.u_req_tracker.u_tb_buffer_view.total_rows();
`endif
endfunction

// Reads, full writes and partial writes of distinct lines, each with an ID of its own
task wipe_send_batch(line_t lines[$], int unsigned per_kind);
  for (int i = 0; i < int'(per_kind); i++) begin
    bm_tb_txn partial = write_line(lines[3*i+2], 6'(3 * i + 2));
    partial.fill(60);
    env.master.send(read_line(lines[3*i], 6'(3 * i)));
    env.master.send(write_line(lines[3*i+1], 6'(3 * i + 1)));
    env.master.send(partial);
  end
endtask

// Memory holds its responses until every request is accepted, the full writes wait for their
// B and the reads and merge reads for their data
task wipe_hold_traffic(string name, line_t lines[$], int unsigned per_kind);
  env.mem.valid_percent = 0;
  wipe_send_batch(lines, per_kind);
  mode_wait_held(name, 2 * per_kind, per_kind);
endtask

// STATUS polled until the mode change or fail drain is over. CHANGING must not clear while
// WIPING reads 1, and the wipe must take under 200 cycles, from the first poll that shows
// WIPING to the first that shows it clear. A wipe too short to be seen between two polls is
// bounded instead by the last upstream response and the first poll with CHANGING clear.
task wipe_watch(string name, bit [1:0] final_mode);
  bit [31:0] status;
  longint first_set = -1;
  longint first_clear = -1;
  longint changing_clear = -1;
  longint span;
  int unsigned polls = 0;
  int unsigned overlap = 0;
  do begin
    env.read_status(status);
    polls++;
    if (status[5]) begin
      if (first_set < 0) first_set = env.cycle;
      if (!status[3]) overlap++;
    end else if (first_set >= 0 && first_clear < 0) first_clear = env.cycle;
  end while ((status[3] || status[1:0] != final_mode) && polls < 20_000);
  changing_clear = env.cycle;
  if (first_set >= 0) span = (first_clear >= 0 ? first_clear : changing_clear) - first_set;
  else span = changing_clear - env.sb.last_progress;
  $display("%s: WIPING %s, wipe at most %0d cycles, CHANGING clear at cycle %0d after %0d polls",
           name, first_set >= 0 ? "seen" : "not seen", span, changing_clear, polls);
  env.check(!status[3] && status[1:0] == final_mode, {name, ", drain over"}, $sformatf(
            "STATUS %h after %0d polls", status, polls));
  env.check(overlap == 0, {name, ", CHANGING after WIPING"}, $sformatf(
            "%0d polls read WIPING set with CHANGING clear", overlap));
  env.check(span < 200, {name, ", wipe time"}, $sformatf("%0d cycles, under 200 expected", span));
endtask

task wipe_check_buffers(string name, int unsigned rows_before);
  int unsigned nonzero = wipe_nonzero_rows();
  int unsigned total = wipe_total_rows();
  env.check(wipe_view_present(), {name, ", buffer view"},
            wipe_view_present() ? "bound into the tracker" : "no buffer view in a gate-level run");
  env.check(rows_before > 0, {name, ", buffers in use"}, $sformatf(
            "%0d rows not zero when the wipe was started", rows_before));
  env.check(total > 0 && nonzero == 0, {name, ", buffers wiped"}, $sformatf(
            "%0d of %0d rows not zero", nonzero, total));
endtask

// Leaving protected mode with reads, full writes and partial writes in flight
task wipe_buffers();
  string name = "wipe_buffers";
  line_t lines[$];
  line_t plain_lines[$];
  int unsigned rows_before;
  footprint(lines, 4, 12);
  for (int j = 0; j < 4; j++) plain_lines.push_back(pass_line(70 + j));
  for (int round = 0; round < 2; round++) begin
    env.protect();
    write_all(lines);
    wipe_hold_traffic(name, lines, 8);
    rows_before = wipe_nonzero_rows();
    env.apb.write_ok(REG_CTRL, 32'h1);
    env.sb.request_mode(MODE_BYPASS, env.cycle);
    env.mem.valid_percent = 100;
    wipe_watch(name, 2'd0);
    wipe_check_buffers(name, rows_before);
    env.take_event(3, {name, ", MODE_DONE"});
    env.check(!env.mem.engine_busy(), {name, ", engine drained"},
              "no engine transaction outstanding once bypass is reported");
    env.sb.engine_allowed = 0;

    // Bypass traffic over the same lines
    foreach (plain_lines[i]) send(write_line(plain_lines[i], any_id()));
    read_all(plain_lines);
    read_all(lines[0:3]);
  end
endtask

// The fail state entered by fail_i with the same traffic in flight
task wipe_buffers_fail();
  string name = "wipe_buffers_fail";
  line_t lines[$];
  line_t plain_lines[$];
  int unsigned rows_before;
  longint raise_cycle;
  footprint(lines, 4, 12);
  for (int j = 0; j < 4; j++) plain_lines.push_back(pass_line(80 + j));
  env.protect();
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
  write_all(lines);
  env.sb.fail_possible = 1;
  wipe_hold_traffic(name, lines, 8);
  rows_before = wipe_nonzero_rows();
  raise_cycle = env.cycle;
  env.keys.vif.fail = 1;
  fork
    wait_fail_irq(2000);
    begin
      env.wait_cycles(20);
      env.mem.valid_percent = 100;
      wipe_watch(name, 2'd2);
    end
  join
  env.check(fail_irq_seen >= 0 && fail_irq_seen - raise_cycle <= 8, {name, ", fail interrupt"},
            $sformatf(
            "fail_i raised at cycle %0d, interrupt seen at %0d with %0d requests in flight",
            raise_cycle,
            fail_irq_seen,
            fail_in_flight
            ));
  wipe_check_buffers(name, rows_before);
  check_fail_status(name);
  expect_fault_at(name, FAULT_FAIL_INPUT, '0, 1);
  env.keys.vif.fail = 0;
  check_fail_service(name, lines[0:3], plain_lines);
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
  leave_fail(name);
endtask

// Fail state while partial writes wait for their old line

// fail_i raised at a different point of the same traffic in each round: before the merge
// reads return, while they return, and while the writes are downstream
task fail_partial_writes();
  string name;
  line_t lines[$];
  line_t plain_lines[$];
  int unsigned delays[4] = '{5, 60, 130, 250};
  int unsigned merge_rounds = 0;
  int unsigned write_rounds = 0;
  footprint(lines, 4, 12);
  for (int j = 0; j < 4; j++) plain_lines.push_back(pass_line(90 + j));
  foreach (delays[round]) begin
    longint raise_cycle;
    name = $sformatf("fail_partial_writes round %0d", round);
    env.protect();
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
    write_all(lines);
    env.sb.fail_possible = 1;
    for (int i = 0; i < 36; i++) begin
      bm_tb_txn t = write_line(lines[i], any_id());
      if (i % 3 != 1) t.fill(i % 3 == 0 ? 50 : 90);
      t.gap = $urandom_range(2);
      env.master.send(t);
      if (i % 4 == 0) env.master.send(read_line(lines[i], any_id()));
    end
    env.wait_cycles(delays[round]);
    raise_cycle = env.cycle;
    env.keys.vif.fail = 1;
    fail_traffic_in_memory(name, merge_rounds, write_rounds);
    watch_fail(20_000);
    env.check(fail_irq_seen >= 0 && fail_irq_seen - raise_cycle <= 8, {name, ", fail interrupt"},
              $sformatf(
              "fail_i raised at cycle %0d, interrupt seen at %0d with %0d requests in flight",
              raise_cycle,
              fail_irq_seen,
              fail_in_flight
              ));
    if (fail_irq_seen < 0) return;
    env.check(fail_in_flight > 0 || round == 3, {name, ", writes in flight"}, $sformatf(
              "%0d requests outstanding at the fail interrupt", fail_in_flight));
    env.wait_idle();
    check_fail_status(name);
    expect_fault_at(name, FAULT_FAIL_INPUT, '0, 1);
    env.keys.vif.fail = 0;
    check_fail_service(name, lines[0:3], plain_lines);
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
    leave_fail(name);
  end
  env.check(merge_rounds > 0 && write_rounds > 0, "fail_partial_writes, traffic at fail_i",
            $sformatf(
            "%0d rounds with merge reads and %0d with protected data writes outstanding downstream",
            merge_rounds,
            write_rounds
            ));
endtask

// Merge reads of partial writes and protected data writes that memory holds at fail_i
task fail_traffic_in_memory(string name, ref int unsigned merge_rounds,
                            ref int unsigned write_rounds);
  int unsigned merges = 0;
  int unsigned writes = 0;
  foreach (env.mem.reads[k])
    if (env.mem.reads[k].owner != null && env.mem.reads[k].owner.write) merges++;
  foreach (env.mem.b_q[k])
    if (env.mem.b_q[k].owner != null && env.mem.b_q[k].owner.cls == REQ_PROT) writes++;
  $display("%s: fail_i with %0d merge reads and %0d data writes outstanding downstream", name,
           merges, writes);
  if (merges > 0) merge_rounds++;
  if (writes > 0) write_rounds++;
endtask

// Partial writes whose old line fails

// A partial write merges into a line whose tag check fails, or whose merge read memory answers
// with SLVERR or DECERR. Each gets SLVERR and changes nothing. Partial writes then queue behind
// pending full and partial writes to their own lines, with reads between them.
task partial_write_errors();
  string name = "partial_write_errors";
  line_t lines[$];
  line_t flipped[$];
  int unsigned errors_before;
  env.protect();
  footprint(lines, 2, 16);
  write_all(lines);

  // Tampered old line
  for (int i = 0; i < 4; i++) begin
    flipped.push_back(lines[i]);
    env.mem.flip(lines[i], 9'($urandom_range(511)));
    env.sb.mark_bad(lines[i]);
  end
  errors_before = env.sb.error_responses;
  for (int i = 0; i < 4; i++) begin
    bm_tb_txn t = write_line(lines[i], any_id());
    t.fill(70);
    send(t);
  end
  env.wait_idle();
  env.check(env.sb.error_responses - errors_before == 4, {name, ", tampered merge"}, $sformatf(
            "%0d of 4 partial writes answered SLVERR", env.sb.error_responses - errors_before));
  read_all(flipped);

  // Merge reads answered with an error
  errors_before = env.sb.error_responses;
  for (int i = 4; i < 8; i++) begin
    bm_tb_txn t = shaped(1, lines[i], 70);
    env.mem.read_inject[lines[i]] = i % 2 == 0 ? RESP_SLVERR : RESP_DECERR;
    if (t.wstrb.size() == 4 && t.wstrb[0] == '1 && t.wstrb[1] == '1 && t.wstrb[2] == '1 &&
        t.wstrb[3] == '1)
      t.wstrb[0][0] = 1'b0;
    send(t);
  end
  env.wait_idle();
  env.check(env.sb.error_responses - errors_before == 4, {name, ", merge read error"}, $sformatf(
            "%0d of 4 partial writes answered with an error", env.sb.error_responses - errors_before
            ));
  read_all(lines[4:7]);

  // Tampered lines work again once written whole
  foreach (flipped[i]) send(write_line(flipped[i], any_id()));
  env.wait_idle();
  read_all(flipped);

  // Partial writes behind pending writes to their lines
  env.sb.keep_log = 1;
  env.sb.accepted_log.delete();
  for (int round = 0; round < 20; round++) begin
    line_t line = lines[8+$urandom_range(lines.size()-9)];
    bm_tb_txn first = $urandom_range(1) != 0 ? write_line(line, any_id()) : shaped(1, line, 60);
    send(first, 32);
    for (int k = 0; k < 3; k++) begin
      bm_tb_txn t = shaped(1, line, 50);
      t.gap = $urandom_range(3);
      send(t, 32);
      if ($urandom_range(1) != 0) send(read_line(line, any_id()), 32);
    end
  end
  env.wait_idle();
  env.sb.keep_log = 0;
  env.check(partial_behind_write() >= 20, {name, ", held partial writes"}, $sformatf(
            "%0d partial writes accepted while an older write to their line was outstanding",
            partial_behind_write()
            ));
  read_all(lines);
  check_fault_kind(name, 1);
endtask

// First recorded fault of the test, whose lines are known
task check_fault_kind(string name, int unsigned fault_type);
  bit [31:0] info;
  bit [39:0] addr;
  read_fault(info, addr);
  env.check(info[0] && info[4:1] == 4'(fault_type), {name, ", fault record"}, $sformatf(
            "FAULT_INFO %h FAULT_ADDR %h, expected type %0d", info, addr, fault_type));
endtask

function int unsigned partial_behind_write();
  int unsigned count = 0;
  foreach (env.sb.accepted_log[i]) begin
    bm_tb_req q = env.sb.accepted_log[i];
    if (!q.write || q.cls != REQ_PROT || q.full_strobe) continue;
    for (int k = 0; k < i; k++) begin
      bm_tb_req w = env.sb.accepted_log[k];
      if (w.write && w.cls == REQ_PROT && w.line == q.line && w.done_cycle > q.accept_cycle) begin
        count++;
        break;
      end
    end
  end
  return count;
endfunction
