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
    if (env.dn.awvalid === 1'b1 && env.dn.awready === 1'b1 && env.dn.awid[7]) stream_engine_writes++;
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

// Writes of a footprint, eight lines a page at a stride of one MAC line, so that its MAC
// lines fill every set of the cache
function void stream_spread(ref line_t lines[$], input int first_page, input int pages);
  lines.delete();
  for (int p = 0; p < pages; p++)
  for (int j = 0; j < 8; j++) lines.push_back(cfg.page_line(longint'(first_page + p), 8 * j));
endfunction

// The stream is written first, then pushed out of the cache by writes to two other quarters of
// the region and reads of the first of them. The reads leave the cache full of clean metadata
// of other pages, so the measured reads start with nothing of theirs on chip and cause few
// write-backs.
task throughput_cold();
  line_t lines[$];
  line_t first_spread[$];
  line_t second_spread[$];
  int unsigned stream_lines = 8192;
  int unsigned stream_pages = stream_lines / 64;
  int unsigned level1_nodes = 0;
  int unsigned mac_lines = 0;
  int unsigned ctr_blocks = 0;
  real fraction;
  longint cycles;

  env.protect();
  for (int i = 0; i < int'(stream_lines); i++) lines.push_back(cfg.region_line(i));
  write_all(lines, 32);

  stream_spread(first_spread, int'(cfg.pages() / 2), 256);
  stream_spread(second_spread, int'(cfg.pages() * 3 / 4), 256);
  write_all(first_spread, 32);
  write_all(second_spread, 32);
  read_all(first_spread, 32);
  env.wait_engine_quiet();

  // Measured stream
  stream_start();
  env.sb.beat_count = 0;
  env.sb.first_beat = -1;
  env.sb.measure_beats = 1;
  foreach (lines[i]) send(read_line(lines[i], 6'(i % 8)), 64);
  env.wait_idle();
  env.sb.measure_beats = 0;
  stream_counting = 0;

  cycles = env.sb.last_beat - env.sb.first_beat + 1;
  fraction = real'(env.sb.beat_count) / real'(cycles);
  // Metadata of the stream fetched at least once, prefetches beyond it aside
  for (int i = 0; i < int'(stream_lines); i += 8) if (stream_mac_seen.exists(cfg.mac_line(lines[i]))) mac_lines++;
  for (int i = 0; i < int'(stream_lines); i += 64) if (stream_ctr_seen.exists(cfg.ctr_line(lines[i]))) ctr_blocks++;
  for (int k = 0; k < int'(stream_pages) / 8; k++) if (stream_node_seen.exists(cfg.tree_line(1, k))) level1_nodes++;
  $display("cold sequential reads: %0d beats in %0d cycles, %0.1f%% of the upstream peak",
           env.sb.beat_count, cycles, 100.0 * fraction);
  $display(
      "cold sequential reads: downstream %0d data lines, %0d MAC lines, %0d counter blocks, %0d tree nodes, %0d other, %0d engine writes",
      stream_data_reads, stream_mac_reads, stream_ctr_reads, stream_tree_reads, stream_other_reads,
      stream_engine_writes);

  env.check(stream_data_reads == stream_lines && stream_other_reads == 0, "data reads", $sformatf(
            "%0d data lines read for %0d reads, %0d reads outside the map", stream_data_reads,
            stream_lines, stream_other_reads));
  env.check(mac_lines == stream_lines / 8 && ctr_blocks == stream_pages && level1_nodes == stream_pages / 8,
            "cold start", $sformatf(
            "%0d of %0d MAC lines, %0d of %0d counter blocks and %0d of %0d level-1 nodes of the stream fetched",
            mac_lines, stream_lines / 8, ctr_blocks, stream_pages, level1_nodes, stream_pages / 8));
  env.check(stream_near(stream_mac_reads, stream_lines / 8), "MAC line fetches", $sformatf(
            "%0d, expected %0d within 5%% plus 2", stream_mac_reads, stream_lines / 8));
  env.check(stream_near(stream_ctr_reads, stream_pages), "counter block fetches", $sformatf(
            "%0d, expected %0d within 5%% plus 2", stream_ctr_reads, stream_pages));
  env.check(fraction >= 0.80, "cold sequential throughput", $sformatf(
            "%0.3f, target at least 0.800", fraction));
  check_no_fault("throughput_cold");
endtask
