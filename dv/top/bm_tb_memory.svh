// AXI4 slave model of the DRAM behind m_axi

class bm_tb_mem_read;
  bit [7:0] id;
  bit [39:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit [1:0] resp;
  int error_beat = -1;
  longint offer;
  longint accepted;
  longint ready_at;
  longint last = -1;
  int beat;
  bit started;
  bit [127:0] beats[$];
  bm_tb_req owner;
endclass

class bm_tb_mem_write;
  bit [7:0] id;
  bit [39:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit [1:0] resp;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit lock;
  longint accepted;
  longint ready_at;
  longint done = -1;
  longint last_w = -1;
  bit [127:0] data[$];
  bit [15:0] strb[$];
  bm_tb_req owner;
endclass

class bm_tb_memory;
  virtual bm_tb_axi_if vif;
  bm_tb_scoreboard sb;
  bm_tb_cfg cfg;

  line_data_t store[line_t];
  line_data_t history[line_t][$];
  bit [1:0] read_inject[line_t];
  bit [1:0] write_inject[line_t];

  // A read error injected with a beat here falls on that beat alone, and the others are OKAY
  int unsigned read_inject_beat[line_t];

  // Latency from AR handshake to the first R beat and from the last W beat to B is drawn
  // uniformly from latency_min..latency_max, 110 cycles on average by default.
  int unsigned latency_min = 80;
  int unsigned latency_max = 140;

  // A write latency of its own, drawn from write_latency_min..write_latency_max, applies while
  // write_latency_max is not zero
  int unsigned write_latency_min;
  int unsigned write_latency_max;

  int unsigned engine_write_extra = 0;
  int unsigned engine_read_extra = 0;
  int unsigned line_write_extra[line_t];
  int unsigned line_read_extra[line_t];
  int unsigned ready_percent = 100;
  int unsigned valid_percent = 100;

  // With any_order set, the next burst is drawn from every ready read whose ID has nothing older
  // pending, instead of the oldest of them
  bit any_order;

  // AWREADY stays low while an engine write is offered, so that write-backs queue inside the block
  bit hold_engine_aw;

  // AWREADY stays low while an engine write of one of these lines is offered
  bit hold_aw_line[line_t];

  // Engine reads of these lines get no R beat, and engine writes of those no B, until the test
  // takes the line out of the set
  bit hold_r_line[line_t];
  bit hold_b_line[line_t];

  // With reverse_b_group set, the Bs of engine writes are held until that many are ready, or
  // until the oldest has waited reverse_b_wait cycles, and then offered newest first
  int unsigned reverse_b_group;
  int unsigned reverse_b_wait = 150;
  bm_tb_mem_write b_release[$];
  int unsigned b_groups_reversed;
  int unsigned b_reordered;

  // With cut_off_landing set, every write that a reset cuts off lands whole, lands with the
  // beats already received, or is dropped, drawn at random, as a memory controller reset with
  // the block may do. The counts are those of the last reset, and node writes are those of tree
  // nodes from any engine source.
  bit cut_off_landing;
  int unsigned cut_off_whole;
  int unsigned cut_off_part;
  int unsigned cut_off_dropped;
  int unsigned cut_off_nodes;
  int unsigned cut_off_nodes_landed;

  bm_tb_mem_read reads[$];
  bm_tb_mem_read r_cur;
  bm_tb_mem_write aw_q[$];
  bm_tb_mem_write b_q[$];
  bm_tb_mem_write b_cur;
  bit [127:0] early_data[$];
  bit [15:0] early_strb[$];
  bit early_last[$];
  bm_tb_mem_read engine_reads[$];
  bm_tb_mem_write engine_writes[$];
  int unsigned level_reads[int];
  int unsigned level_writes[int];

  // Tree-engine writes outstanding, and engine writes of a node and of one of its children
  // outstanding together
  int unsigned tree_writes_out;
  int unsigned tree_writes_out_max;
  int unsigned family_overlaps;

  bit eng_rd_busy[bit [7:0]];
  bit eng_wr_busy[bit [7:0]];
  int unsigned meta_wr_out[line_t];
  int unsigned writebacks[line_t];
  int unsigned fills[line_t];
  longint writeback_cycle[line_t];

  longint cycle;
  bit ar_seen;
  longint ar_offer;
  bit ar_fire;
  bit aw_fire;
  bit w_fire;
  bit r_fire;
  bit b_fire;
  int unsigned reads_total;
  int unsigned writes_total;
  int unsigned engine_writes_total;
  int unsigned errors;

  // Engine traffic of one metadata line and of its parent is printed with +TRACE_LINE=<hex>
  line_t trace_line;
  bit tracing;

  function new(virtual bm_tb_axi_if bus);
    vif = bus;
    tracing = $value$plusargs("TRACE_LINE=%h", trace_line);
  endfunction

  function void trace(string what, line_t line, line_data_t data = '0);
    longint unsigned node;
    int level;
    bit parent;
    if (!tracing || cfg == null) return;
    level  = cfg.level_of(trace_line, node);
    parent = level >= 0 && level + 1 < int'(cfg.depth());
    if (parent) parent = line == cfg.path_line(level + 1, node << (3 * level));
    if (line == trace_line || parent) $display("[mem %0d] %s %h %h", cycle, what, line, data);
  endfunction

  function void fail(string msg);
    errors++;
    $error("[mem %0d] %s", cycle, msg);
  endfunction

  function line_data_t peek(line_t line);
    return store.exists(line) ? store[line] : '0;
  endfunction

  function void poke(line_t line, line_data_t data);
    store[line] = data;
  endfunction

  // Tamper commands
  function void flip(line_t line, bit [8:0] bit_index);
    line_data_t d = peek(line);
    d[bit_index] = ~d[bit_index];
    store[line]  = d;
  endfunction

  function void splice(line_t target, line_t source);
    store[target] = peek(source);
  endfunction

  // Put back bytes first..first+count-1 as they were age writes ago
  function bit replay(line_t line, int unsigned age, int unsigned first = 0,
                      int unsigned count = 64);
    line_data_t d, old;
    if (!history.exists(line) || history[line].size() < age) return 0;
    old = history[line][history[line].size()-age];
    d   = peek(line);
    for (int k = first; k < first + count; k++) d[8*k+:8] = old[8*k+:8];
    store[line] = d;
    return 1;
  endfunction

  // Engine traffic per tree level, counter blocks on level 0
  function void count_level(ref int unsigned counts[int], input line_t line);
    longint unsigned node;
    int level;
    if (cfg == null) return;
    level = cfg.level_of(line, node);
    if (level >= 0) counts[level] = counts.exists(level) ? counts[level] + 1 : 1;
  endfunction

  // Tamper commands on the tree path of a page, level 0 being its counter block

  // Old content of a metadata line, whole, when there is one that differs from memory
  function bit replay_node(int level, longint unsigned page, int unsigned age = 1);
    line_t line = cfg.path_line(level, page);
    if (!history.exists(line) || history[line].size() < age) return 0;
    if (history[line][history[line].size()-age] == peek(line)) return 0;
    return replay(line, age);
  endfunction

  function void flip_node(int level, longint unsigned page, bit [8:0] bit_index);
    flip(cfg.path_line(level, page), bit_index);
  endfunction

  // Copy of the node of another page at the same level
  function void splice_node(int level, longint unsigned page, longint unsigned source_page);
    splice(cfg.path_line(level, page), cfg.path_line(level, source_page));
  endfunction

  function void splice_meta(line_t target, line_t source);
    splice(target, source);
  endfunction

  function void land_cut_off();
    bm_tb_mem_write cut[$];
    cut_off_whole = 0;
    cut_off_part = 0;
    cut_off_dropped = 0;
    cut_off_nodes = 0;
    cut_off_nodes_landed = 0;
    foreach (aw_q[i]) cut.push_back(aw_q[i]);
    foreach (b_q[i]) cut.push_back(b_q[i]);
    foreach (cut[i]) begin
      bm_tb_mem_write w = cut[i];
      longint unsigned node;
      int beats = w.data.size();
      bit node_write = w.id[7] && cfg != null && cfg.level_of(line_of(w.addr), node) >= 1;
      cut_off_nodes += node_write;
      if (beats == 0 || w.resp != RESP_OKAY || $urandom_range(2) == 0) begin
        cut_off_dropped++;
        continue;
      end
      if (beats == int'(w.len) + 1 && beats > 1 && $urandom_range(1) == 0)
        beats = $urandom_range(beats - 1, 1);
      if (beats == int'(w.len) + 1) cut_off_whole++;
      else cut_off_part++;
      cut_off_nodes_landed += node_write;
      apply_write(w, beats);
    end
  endfunction

  function void reset();
    if (cut_off_landing) land_cut_off();
    reads.delete();
    aw_q.delete();
    b_q.delete();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    r_cur = null;
    b_cur = null;
    eng_rd_busy.delete();
    eng_wr_busy.delete();
    meta_wr_out.delete();
    b_release.delete();
    tree_writes_out = 0;
    ar_seen = 0;
    vif.arready = 0;
    vif.awready = 0;
    vif.wready = 0;
    vif.rvalid = 0;
    vif.bvalid = 0;
    vif.rid = 0;
    vif.rdata = 0;
    vif.rresp = 0;
    vif.rlast = 0;
    vif.bid = 0;
    vif.bresp = 0;
  endfunction

  function int unsigned draw_latency();
    return $urandom_range(latency_max, latency_min);
  endfunction

  function int unsigned draw_write_latency();
    if (write_latency_max == 0) return draw_latency();
    return $urandom_range(write_latency_max, write_latency_min);
  endfunction

  function bit draw(int unsigned percent);
    return percent >= 100 || $urandom_range(99) < percent;
  endfunction

  // Handshakes of the coming edge, sampled mid-cycle. Responses are taken before the upstream
  // monitor runs and requests after it, so that a same-cycle path through the engine is seen in order.
  function void sample_responses(longint now);
    cycle  = now;
    r_fire = vif.rvalid && vif.rready;
    b_fire = vif.bvalid && vif.bready;
    if (r_fire) finish_beat();
    if (b_fire) finish_write();
  endfunction

  function void sample_requests(longint now);
    cycle = now;
    if (vif.arvalid && !ar_seen) begin
      ar_seen  = 1;
      ar_offer = now;
    end
    ar_fire = vif.arvalid && vif.arready;
    aw_fire = vif.awvalid && vif.awready;
    w_fire  = vif.wvalid && vif.wready;
    if (ar_fire) accept_ar();
    if (aw_fire) accept_aw();
    if (w_fire) accept_w();
  endfunction

  function void accept_ar();
    bm_tb_mem_read r = new();
    r.id = vif.arid;
    r.addr = vif.araddr;
    r.len = vif.arlen;
    r.size = vif.arsize;
    r.burst = vif.arburst;
    r.lock = vif.arlock;
    r.cache = vif.arcache;
    r.prot = vif.arprot;
    r.qos = vif.arqos;
    r.offer = ar_offer;
    r.accepted = cycle;
    r.ready_at = cycle + longint'(draw_latency()) + (r.id[7] ? longint'(engine_read_extra) : 0);
    ar_seen = 0;
    if (read_inject.exists(line_of(r.addr))) begin
      r.resp = read_inject[line_of(r.addr)];
      read_inject.delete(line_of(r.addr));
      if (read_inject_beat.exists(line_of(r.addr))) begin
        r.error_beat = int'(read_inject_beat[line_of(r.addr)]);
        read_inject_beat.delete(line_of(r.addr));
      end
    end
    if (r.id[7]) begin
      if (eng_rd_busy.exists(r.id))
        fail($sformatf("engine read ID %h reused while outstanding", r.id));
      if (meta_wr_out.exists(line_of(r.addr)) && meta_wr_out[line_of(r.addr)] > 0)
        fail($sformatf(
             "engine read of line %h while its engine write is outstanding", line_of(r.addr)));
      eng_rd_busy[r.id] = 1;
      if (line_read_extra.exists(line_of(r.addr)))
        r.ready_at += longint'(line_read_extra[line_of(r.addr)]);
      check_on_chip_read(line_of(r.addr));
      trace("engine read", line_of(r.addr));
      fills[line_of(r.addr)] = fills.exists(line_of(r.addr)) ? fills[line_of(r.addr)] + 1 : 1;
      engine_reads.push_back(r);
      if (engine_reads.size() > 4096) void'(engine_reads.pop_front());
      count_level(level_reads, line_of(r.addr));
    end
    reads_total++;
    reads.push_back(r);
    if (sb != null) sb.dn_read(r);
  endfunction

  function void accept_aw();
    bm_tb_mem_write w = new();
    w.id = vif.awid;
    w.addr = vif.awaddr;
    w.len = vif.awlen;
    w.size = vif.awsize;
    w.burst = vif.awburst;
    w.lock = vif.awlock;
    w.cache = vif.awcache;
    w.prot = vif.awprot;
    w.qos = vif.awqos;
    w.accepted = cycle;
    if (w.id[7]) begin
      if (eng_wr_busy.exists(w.id))
        fail($sformatf("engine write ID %h reused while outstanding", w.id));
      eng_wr_busy[w.id] = 1;
      if (meta_wr_out.exists(line_of(w.addr)) && meta_wr_out[line_of(w.addr)] > 0)
        fail($sformatf("second engine write to line %h while one is outstanding", line_of(w.addr)));
      if (family_out(line_of(w.addr))) family_overlaps++;
      meta_wr_out[line_of(w.addr)]++;
      if (w.id[6:4] == 3'd1) begin
        tree_writes_out++;
        if (tree_writes_out > tree_writes_out_max) tree_writes_out_max = tree_writes_out;
      end
      trace("engine write", line_of(w.addr));
      engine_writes_total++;
      engine_writes.push_back(w);
      if (engine_writes.size() > 4096) void'(engine_writes.pop_front());
      count_level(level_writes, line_of(w.addr));
    end
    aw_q.push_back(w);
    // Beats that came ahead of their AW
    while (early_data.size() > 0 && aw_q.size() > 0) begin
      take_beat(early_data.pop_front(), early_strb.pop_front(), early_last.pop_front());
    end
  endfunction

  function void accept_w();
    if (aw_q.size() == 0) begin
      early_data.push_back(vif.wdata);
      early_strb.push_back(vif.wstrb);
      early_last.push_back(vif.wlast);
    end else take_beat(vif.wdata, vif.wstrb, vif.wlast);
  endfunction

  function void take_beat(bit [127:0] data, bit [15:0] strb, bit last);
    bm_tb_mem_write w = aw_q[0];
    w.data.push_back(data);
    w.strb.push_back(strb);
    if (last != (w.data.size() == int'(w.len) + 1))
      fail($sformatf(
           "WLAST %0d on beat %0d of a %0d-beat write to %h",
           last,
           w.data.size() - 1,
           w.len + 1,
           w.addr
           ));
    if (last || w.data.size() == int'(w.len) + 1) begin
      void'(aw_q.pop_front());
      w.last_w = cycle;
      w.ready_at = cycle + longint'(draw_write_latency());
      if (w.id[7]) begin
        w.ready_at += longint'(engine_write_extra);
        if (line_write_extra.exists(line_of(w.addr)))
          w.ready_at += longint'(line_write_extra[line_of(w.addr)]);
      end
      if (write_inject.exists(line_of(w.addr))) begin
        w.resp = write_inject[line_of(w.addr)];
        write_inject.delete(line_of(w.addr));
      end
      writes_total++;
      b_q.push_back(w);
      if (sb != null) sb.dn_write(w);
    end
  endfunction

  function void finish_beat();
    r_cur.beat++;
    if (r_cur.beat > int'(r_cur.len)) begin
      r_cur.last = cycle;
      if (r_cur.id[7]) eng_rd_busy.delete(r_cur.id);
      foreach (reads[i])
      if (reads[i] == r_cur) begin
        reads.delete(i);
        break;
      end
      if (sb != null) sb.dn_read_done(r_cur);
      r_cur = null;
    end
  endfunction

  function void finish_write();
    line_t line = line_of(b_cur.addr);
    if (b_cur.id[7]) begin
      eng_wr_busy.delete(b_cur.id);
      if (b_cur.id[6:4] == 3'd1 && tree_writes_out > 0) tree_writes_out--;
      if (meta_wr_out.exists(line) && meta_wr_out[line] > 0) meta_wr_out[line]--;
      if (meta_wr_out.exists(line) && meta_wr_out[line] == 0) meta_wr_out.delete(line);
      writebacks[line] = writebacks.exists(line) ? writebacks[line] + 1 : 1;
      trace("engine write done", line, peek(line));
      writeback_cycle[line] = cycle;
      write_done_cycle[line] = cycle;
      b_cur.done = cycle;
    end
    if (sb != null) sb.dn_write_done(b_cur);
    b_cur = null;
  endfunction

  // The first beats of a write, all of them unless told
  function void apply_write(bm_tb_mem_write w, int beats = -1);
    bit touched[line_t];
    if (beats < 0) beats = int'(w.len) + 1;
    for (int b = 0; b < beats; b++)
    touched[line_of(beat_addr(w.addr, w.size, w.len, w.burst, b))] = 1;
    foreach (touched[line]) begin
      history[line].push_back(peek(line));
      if (history[line].size() > 4) void'(history[line].pop_front());
    end
    for (int b = 0; b < beats; b++) begin
      bit [39:0] a = beat_addr(w.addr, w.size, w.len, w.burst, b);
      line_data_t d = peek(line_of(a));
      for (int k = 0; k < 16; k++) if (w.strb[b][k]) d[128*a[5:4]+8*k+:8] = w.data[b][8*k+:8];
      store[line_of(a)] = d;
    end
  endfunction

  // The memory copy of a counter block or node is never read while the line has a copy on chip
  // or waits in the eviction buffer. A write answered in this cycle or the one before may still
  // show in the buffer, because the view is one register behind the B.
  int unsigned stale_reads;
  longint write_done_cycle[line_t];

  function void check_on_chip_read(line_t line);
    longint unsigned node;
    bit dirty;
    line_data_t data;
    bit recent;
    if (tree_view == null || cfg == null || cfg.level_of(line, node) < 0) return;
    recent = write_done_cycle.exists(line) && cycle - write_done_cycle[line] <= 2;
    if (tree_view.in_evict(line) && !write_out(line) && !recent) begin
      stale_reads++;
      fail($sformatf(
           "engine read of line %h while its newer copy waits in the eviction buffer", line));
    end
    if (tree_view.get_line(line, dirty, data)) begin
      stale_reads++;
      fail($sformatf("engine read of line %h while a copy of it is on chip, dirty %0d", line, dirty
           ));
    end
  endfunction

  // Oldest ready entry whose ID has nothing older pending, or any such entry with any_order
  function int pick_read();
    bit seen[bit [7:0]];
    int ready[$];
    foreach (reads[i]) begin
      bit held = reads[i].id[7] && hold_r_line.exists(line_of(reads[i].addr));
      if (!seen.exists(reads[i].id) && reads[i].ready_at <= cycle && !held) begin
        if (!any_order) return i;
        ready.push_back(i);
      end
      seen[reads[i].id] = 1;
    end
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  function int pick_write();
    bit seen[bit [7:0]];
    if (reverse_b_group > 0) begin
      if (b_release.size() == 0) gather_engine_bs();
      if (b_release.size() > 0) begin
        foreach (b_q[i])
        if (b_q[i] == b_release[0]) begin
          void'(b_release.pop_front());
          return i;
        end
      end
    end
    foreach (b_q[i]) begin
      bit held = b_q[i].id[7] && (reverse_b_group > 0 || hold_b_line.exists(line_of(b_q[i].addr)));
      if (!seen.exists(b_q[i].id) && b_q[i].ready_at <= cycle && !held) return i;
      seen[b_q[i].id] = 1;
    end
    return -1;
  endfunction

  // Ready engine writes, newest first, once enough are waiting or the oldest has waited too long
  function void gather_engine_bs();
    bm_tb_mem_write ready[$];
    longint oldest = cycle;
    foreach (b_q[i])
    if (b_q[i].id[7] && b_q[i].ready_at <= cycle) begin
      ready.push_back(b_q[i]);
      if (b_q[i].ready_at < oldest) oldest = b_q[i].ready_at;
    end
    if (ready.size() == 0) return;
    if (ready.size() < int'(reverse_b_group) && cycle - oldest < longint'(reverse_b_wait)) return;
    ready.rsort(w) with (w.accepted);
    b_release = ready;
    if (ready.size() > 1) begin
      b_groups_reversed++;
      b_reordered += ready.size() - 1;
    end
  endfunction

  // Engine write of the parent or of a child of a metadata line outstanding
  function bit family_out(line_t line);
    longint unsigned node;
    int level;
    if (cfg == null) return 0;
    level = cfg.level_of(line, node);
    if (level < 0) return 0;
    if (level + 1 < int'(cfg.depth()) && write_out(cfg.tree_line(level + 1, node >> 3))) return 1;
    if (level > 0)
      for (int c = 0; c < 8; c++) if (write_out(cfg.child_line(level, node, c))) return 1;
    return 0;
  endfunction

  function bit write_out(line_t line);
    return meta_wr_out.exists(line) && meta_wr_out[line] > 0;
  endfunction

  // Engine writes of tree nodes (level 1 and up) and of counter blocks so far
  function int unsigned node_writes();
    int unsigned total = 0;
    foreach (level_writes[level]) if (level >= 1) total += level_writes[level];
    return total;
  endfunction

  function int unsigned counter_block_writes();
    return level_writes.exists(0) ? level_writes[0] : 0;
  endfunction

  function void start_read(bm_tb_mem_read r);
    r.started = 1;
    for (int b = 0; b <= r.len; b++) begin
      bit [39:0] a = beat_addr(r.addr, r.size, r.len, r.burst, b);
      r.beats.push_back(peek(line_of(a)) [128*a[5:4]+:128]);
    end
  endfunction

  // Outputs for the next cycle, driven just after the edge
  function void drive();
    vif.arready = draw(ready_percent);
    vif.awready = draw(ready_percent);
    vif.wready  = draw(ready_percent);
    if (hold_engine_aw && vif.awvalid && vif.awid[7]) vif.awready = 0;
    if (vif.awvalid && vif.awid[7] && hold_aw_line.exists(line_of(vif.awaddr))) vif.awready = 0;

    if (!(vif.rvalid && !r_fire)) begin
      vif.rvalid = 0;
      if (r_cur == null) begin
        int i = pick_read();
        if (i >= 0) begin
          r_cur = reads[i];
          start_read(r_cur);
        end
      end
      if (r_cur != null && draw(valid_percent)) begin
        vif.rvalid = 1;
        vif.rid = r_cur.id;
        vif.rdata = r_cur.beats[r_cur.beat];
        vif.rresp = r_cur.resp;
        if (r_cur.error_beat >= 0 && r_cur.beat != r_cur.error_beat) vif.rresp = RESP_OKAY;
        vif.rlast = r_cur.beat == int'(r_cur.len);
      end
    end

    if (!(vif.bvalid && !b_fire)) begin
      vif.bvalid = 0;
      if (b_cur == null) begin
        int i = pick_write();
        if (i >= 0 && draw(valid_percent)) begin
          b_cur = b_q[i];
          b_q.delete(i);
          if (b_cur.resp == RESP_OKAY) apply_write(b_cur);
        end
      end
      if (b_cur != null) begin
        vif.bvalid = 1;
        vif.bid = b_cur.id;
        vif.bresp = b_cur.resp;
      end
    end
  endfunction

  // An engine read of this line overlapping cycles first..last
  function bit engine_read_between(line_t line, longint first, longint last);
    foreach (engine_reads[i]) begin
      bm_tb_mem_read r = engine_reads[i];
      if (line_of(r.addr) == line && r.offer <= last && (r.last < 0 || r.last >= first)) return 1;
    end
    return 0;
  endfunction

  function bit idle();
    return reads.size() == 0 && aw_q.size() == 0 && b_q.size() == 0 && b_cur == null && r_cur == null;
  endfunction

  function bit engine_busy();
    return eng_rd_busy.size() > 0 || eng_wr_busy.size() > 0;
  endfunction

  // re-encryption support

  // Reads of a line that have not started wait this many cycles from now, or start at once
  // with zero
  function int unsigned hold_reads(line_t line, int unsigned cycles);
    int unsigned held = 0;
    foreach (reads[i])
    if (!reads[i].started && line_of(reads[i].addr) == line) begin
      reads[i].ready_at = cycle + longint'(cycles);
      held++;
    end
    return held;
  endfunction
endclass
