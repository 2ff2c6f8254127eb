// Metadata cache unit testbench
module tb_meta_cache #(
    parameter int unsigned CACHE_KB = 16
);
  import bm_pkg::*;
  import meta_cache_tb_pkg::*;

  localparam int unsigned SETS = CACHE_KB * 1024 / (LINE_BYTES * META_WAYS);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;
  localparam int unsigned HOT_SETS = 3;
  localparam int unsigned HOT_TAGS = 8;
  localparam int unsigned COLD_LINES = 12;
  localparam int unsigned SWEEP_LINES = 2 * META_WAYS;
  localparam int unsigned SWEEP_TAG = 40;
  localparam int unsigned NODE_TAG = 40;
  localparam int unsigned HOT_NODES = 3;
  localparam int unsigned COLD_NODES = 4;
  localparam int unsigned DIRECTED_NODE_TAG = 60;
  localparam int unsigned DIRECTED_DATA_TAG = 80;
  localparam int unsigned NODE_PERCENT = 40;
  localparam int unsigned RANDOM_REQUESTS = 1200;
  localparam int unsigned WAIT_LIMIT = 200000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  meta_cache_if vif (.clk(clk));

  bm_meta_cache #(
      .CACHE_KB(CACHE_KB)
  ) dut (
      .clk_i                    (clk),
      .rst_ni                   (vif.rst_n),
      .cli_cache_req_valid_i    (vif.req_valid),
      .cli_cache_req_i          (vif.req),
      .cache_cli_req_ready_o    (vif.req_ready),
      .cache_cli_rsp_valid_o    (vif.rsp_valid),
      .cache_cli_rsp_o          (vif.rsp),
      .cache_mem_ar_valid_o     (vif.ar_valid),
      .cache_mem_ar_o           (vif.ar),
      .mem_cache_ar_ready_i     (vif.ar_ready),
      .mem_cache_r_valid_i      (vif.r_valid),
      .mem_cache_r_i            (vif.r),
      .cache_mem_aw_valid_o     (vif.aw_valid),
      .cache_mem_aw_o           (vif.aw),
      .mem_cache_aw_ready_i     (vif.aw_ready),
      .cache_mem_w_valid_o      (vif.w_valid),
      .cache_mem_w_o            (vif.w),
      .mem_cache_w_ready_i      (vif.w_ready),
      .mem_cache_b_valid_i      (vif.b_valid),
      .mem_cache_b_i            (vif.b),
      .ctrl_flush_i             (vif.flush),
      .ctrl_fail_i              (vif.fail),
      .cache_ctrl_idle_o        (vif.idle),
      .cache_ctrl_fault_valid_o (vif.fault_valid),
      .cache_ctrl_fault_o       (vif.fault),
      .cache_tree_verify_valid_o(vif.verify_valid),
      .cache_tree_verify_line_o (vif.verify_line),
      .cache_tree_verify_mshr_o (vif.verify_mshr),
      .tree_cache_verify_ready_i(vif.verify_ready),
      .tree_cache_fill_valid_i  (vif.tree_fill_valid),
      .tree_cache_fill_i        (vif.tree_fill),
      .cache_tree_fill_ready_o  (vif.tree_fill_ready),
      .cache_tree_update_valid_o(vif.update_valid),
      .cache_tree_update_line_o (vif.update_line),
      .cache_tree_update_level_o(vif.update_level),
      .cache_tree_update_entry_o(vif.update_entry),
      .tree_cache_update_ready_i(vif.update_ready),
      .cache_tree_line_valid_o  (vif.line_valid),
      .cache_tree_line_data_o   (vif.line_data),
      .tree_cache_update_done_i (vif.update_done),
      .tree_cache_update_drop_i (1'b0),
      .tree_cache_update_entry_i(vif.update_done_entry),
      .cache_tree_evict_free_o  (vif.evict_free),
      .tree_cache_verify_pass_i (1'b0),
      .tree_cache_verify_pass_mshr_i('0),
      .tree_cache_update_pass_i (1'b0),
      .tree_cache_update_pass_entry_i('0),
      .tree_cache_walk_release_i(1'b0),
      .cache_tree_verify_wait_o(),
      .cache_tree_verify_wait_line_o(),
      .cache_tree_update_wait_o(),
      .cache_tree_update_wait_line_o(),
      .cache_tree_update_wait_level_o(),
      .tree_cache_verify_prefer_valid_i(1'b0),
      .tree_cache_verify_prefer_mshr_i(3'd0),
      .tree_cache_update_prefer_i('0),
      .tree_cache_update_hold_i(vif.update_keep),
      .tree_cache_update_slot_i(2'd0),
      .cache_tree_held_o(vif.held),
      .tree_cache_slot_release_i('0)
  );

  meta_env env;

  // Stimulus for the next edge
  always @(negedge clk) begin
    if (env != null) begin
      env.plan();
      for (int c = 0; c < NUM_META_CLIENTS; c++) begin
        vif.req_valid[c] = env.clients[c].valid;
        vif.req[c] = env.clients[c].req;
      end
      vif.ar_ready = env.memory.ar_ready;
      vif.aw_ready = env.memory.aw_ready;
      vif.w_ready = env.memory.w_ready;
      vif.r_valid = env.memory.r_valid;
      vif.r = env.memory.r;
      vif.b_valid = env.memory.b_valid;
      vif.b = env.memory.b;
      vif.verify_ready = env.memory.verify_ready;
      vif.tree_fill_valid = env.memory.tree_fill_valid;
      vif.tree_fill = env.memory.tree_fill;
      vif.update_ready = env.memory.update_ready;
      vif.update_done = env.memory.update_done;
      vif.update_done_entry = env.memory.update_entry;
      vif.update_keep = env.memory.update_keep;
      env.resolve();
    end
  end

  // Stimulus coverage, read from the decision stage
  int unsigned seen_miss;
  int unsigned seen_merge;
  int unsigned seen_dirty_victim;
  int unsigned seen_take_back;
  int unsigned seen_writeback_wait;
  int unsigned seen_resource_wait;
  int unsigned seen_replay;
  int unsigned writebacks_started;
  int unsigned seen_node_insert;
  int unsigned seen_node_drop_dirty;
  int unsigned seen_node_drop_present;
  int unsigned seen_probe_hit;
  int unsigned seen_probe_miss;
  int unsigned seen_patch_hit;
  int unsigned seen_node_evicted;
  int unsigned seen_pin;
  int unsigned seen_unpin;
  int unsigned seen_pin_wait;
  int unsigned seen_pin_spared;
  int unsigned seen_dirty_node_evicted;
  int unsigned seen_insert_evict;

  always @(negedge clk) begin
    if (vif.rst_n) begin
      seen_miss += int'(dut.commit_alloc);
      seen_merge += int'(dut.commit_merge);
      seen_dirty_victim += int'(dut.commit_alloc && dut.victim_dirty);
      seen_take_back += int'(dut.commit_take);
      seen_writeback_wait += int'(dut.commit_bounce && dut.evict_match && !dut.evict_match_queued);
      seen_resource_wait += int'(dut.commit_bounce && !dut.evict_match);
      seen_replay += int'(dut.commit_replay);
      writebacks_started += int'(vif.aw_valid && vif.aw_ready);
      seen_node_insert += int'(dut.u_decide.commit_insert);
      seen_node_drop_dirty += int'(dut.commit_answer && dut.u_decide.op_insert &&
                                   dut.s1_req_q.word == 0 && !dut.hit && !dut.mshr_match && !dut.evict_match &&
                                   dut.victim_found && dut.victim_dirty);
      seen_node_drop_present += int'(dut.commit_answer && dut.u_decide.op_insert &&
                                     dut.s1_req_q.word == 0 && dut.hit);
      seen_probe_hit += int'(dut.u_decide.commit_hit && dut.s1_req_q.op == META_OP_PROBE);
      seen_probe_miss += int'(dut.commit_answer && dut.s1_req_q.op == META_OP_PROBE);
      seen_patch_hit += int'(dut.u_decide.commit_patch);
      seen_node_evicted += int'((dut.commit_alloc || dut.u_decide.commit_insert) &&
                                dut.way_valid[dut.victim_way] &&
                                dut.way_cls[dut.victim_way] == META_CLASS_TREE);
      seen_pin += int'(dut.pin_set);
      seen_unpin += int'(dut.commit_unpin && dut.u_decide.s1_pinned);
      seen_pin_wait += int'(dut.commit_bounce && !dut.victim_found && dut.set_pinned != '0);
      seen_pin_spared += int'(dut.commit_alloc && dut.set_pinned != '0);
      seen_dirty_node_evicted += int'(dut.commit_alloc && dut.victim_dirty &&
                                      dut.way_cls[dut.victim_way] == META_CLASS_TREE);
      seen_insert_evict += int'(dut.commit_evict);
    end
  end

  // Victim model, fed with every request that leaves the decision stage. An update insert that
  // moves a dirty line out commits the move while it still waits in the stage.
  always @(negedge clk) begin
    if (vif.rst_n && env != null && dut.s1_valid_q && (dut.s1_leave || dut.commit_evict)) begin
      decision_t decision;
      decision.kind = dut.s1_kind_q;
      decision.req = dut.s1_req_q;
      decision.install = dut.commit_install;
      decision.alloc = dut.commit_alloc;
      decision.take = dut.commit_take;
      decision.hit = dut.u_decide.commit_hit;
      decision.replay = dut.commit_replay;
      decision.merge = dut.commit_merge;
      decision.bounce = dut.commit_bounce;
      decision.insert = dut.u_decide.commit_insert || dut.commit_evict;
      decision.evict = dut.commit_evict;
      decision.patch = dut.u_decide.commit_patch;
      decision.pin = dut.pin_set;
      decision.victim_way = int'(dut.victim_way);
      decision.insert_way = int'(dut.u_decide.insert_way);
      env.memory.victims.decide(decision, env.cycle);
    end
  end

  line_addr_t lines[$];
  line_addr_t node_lines[$];
  logic [SET_W-1:0] sets_used[$];
  int unsigned group_errors;
  int unsigned failed_groups;

  function automatic line_addr_t make_line(logic [TAG_W-1:0] tag, logic [SET_W-1:0] set);
    return {tag, set};
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_for_clients(string what);
    int unsigned waited;
    waited = 0;
    while (!env.clients_done()) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        env.sb.fail($sformatf("%s: %0d requests still open", what, env.outstanding()));
        return;
      end
    end
  endtask

  // Idle is sampled between edges, after the testbench has resolved the edge before, and must
  // hold for a few cycles so that a request taken at the last edge is seen
  task automatic wait_for_idle(string what);
    int unsigned waited;
    int unsigned quiet_cycles;
    waited = 0;
    quiet_cycles = 0;
    // Twenty quiet cycles let the checker see the clock gate close after its sixteen
    while (quiet_cycles < 20) begin
      @(negedge clk);
      #1;
      waited++;
      quiet_cycles = (vif.idle && env.memory.quiet() && env.clients_done()) ? quiet_cycles + 1 : 0;
      if (waited > WAIT_LIMIT) begin
        env.sb.fail($sformatf("%s: cache never went idle", what));
        return;
      end
    end
    wait_cycles(4);
    if (!vif.idle) env.sb.fail($sformatf("%s: idle dropped without a request", what));
  endtask

  task automatic random_traffic(int unsigned requests, bit reads_only);
    foreach (env.clients[c]) begin
      env.clients[c].pool = lines;
      if (c == META_CLIENT_TREE) begin
        env.clients[c].node_pool = node_lines;
        env.clients[c].node_percent = NODE_PERCENT;
      end
      env.clients[c].reads_only = reads_only;
      env.clients[c].issue_percent = $urandom_range(90, 20);
      env.clients[c].max_outstanding = $urandom_range(12, 1);
      env.clients[c].to_issue = requests;
    end
  endtask

  task automatic memory_knobs(bit slow);
    env.memory.ar_percent = $urandom_range(100, slow ? 10 : 50);
    env.memory.aw_percent = $urandom_range(100, slow ? 10 : 50);
    env.memory.w_percent = $urandom_range(100, slow ? 10 : 50);
    env.memory.beat_percent = $urandom_range(100, slow ? 30 : 70);
    env.memory.latency_min = slow ? 20 : 1;
    env.memory.latency_max = slow ? 120 : 24;
  endtask

  task automatic directed(int unsigned client, line_addr_t line, meta_op_e op,
                          logic [BEAT_W-1:0] word, logic [AXI_DATA_W-1:0] wdata);
    meta_req_t request;
    request = env.clients[client].make(line, op);
    request.word = word;
    request.wmask = 2'b11;
    request.wdata = wdata;
    env.clients[client].directed.push_back(request);
  endtask

  // Reads of one set, a batch of four at a time from the four clients. Dirty lines stay while a
  // clean spare way is left, so the misses of a batch must all be in flight before the first fill
  // is installed: they then own every way and the last of them has to take a dirty line. Slow
  // memory keeps them in flight.
  task automatic reads_together(line_addr_t batch[$], string what);
    int unsigned saved_min;
    int unsigned saved_max;
    saved_min = env.memory.latency_min;
    saved_max = env.memory.latency_max;
    env.memory.latency_min = 60;
    env.memory.latency_max = 80;
    for (int unsigned first = 0; first < batch.size(); first += NUM_META_CLIENTS) begin
      for (int unsigned k = first; k < first + NUM_META_CLIENTS && k < batch.size(); k++) begin
        directed(k % NUM_META_CLIENTS, batch[k], META_OP_READ, 2'd0, '0);
      end
      wait_for_clients(what);
    end
    env.memory.latency_min = saved_min;
    env.memory.latency_max = saved_max;
  endtask

  function automatic line_addr_t node_line(logic [TAG_W-1:0] tag, logic [SET_W-1:0] set);
    line_addr_t line;
    line = make_line(tag, set);
    env.sb.node_lines[line] = 1;
    return line;
  endfunction

  task automatic node(line_addr_t line, meta_op_e op, int unsigned word, logic [1:0] wmask,
                      logic [AXI_DATA_W-1:0] wdata, int expect_miss, int unsigned slot = 0);
    meta_client client;
    client = env.clients[META_CLIENT_TREE];
    client.queue_node(client.make_node(line, op, BEAT_W'(word), wmask, wdata, slot), expect_miss);
  endtask

  task automatic pin(line_addr_t line, int unsigned slot, int expect_miss);
    node(line, META_OP_PIN_PROBE, slot % BEATS_PER_LINE, 2'b00, random_word(), expect_miss, slot);
  endtask

  task automatic patch(line_addr_t line, int unsigned slot, int unsigned word, logic [1:0] wmask,
                       int expect_miss);
    node(line, META_OP_PATCH, word, wmask, random_word(), expect_miss, slot);
  endtask

  task automatic unpin(int unsigned slot);
    node('0, META_OP_UNPIN, 0, 2'b00, '0, 0, slot);
  endtask

  // A dirty node: inserted, pinned and patched
  task automatic dirty_node(line_addr_t line, int unsigned slot);
    insert(line, 0);
    pin(line, slot, 0);
    patch(line, slot, slot % BEATS_PER_LINE, 2'b11, 0);
  endtask

  function automatic int unsigned dirty_ways(logic [SET_W-1:0] set);
    return $countones(dut.u_lookup.dirty_q[set] & dut.u_lookup.valid_q[set]);
  endfunction

  // Node lines of one set whose levels are all different
  function automatic void level_nodes(logic [TAG_W-1:0] first, logic [SET_W-1:0] set,
                                      int unsigned count, ref line_addr_t picked[$]);
    logic [TAG_W-1:0] tag;
    bit used[int unsigned];
    tag = first;
    while (picked.size() < count) begin
      if (!used.exists(int'(node_level(make_line(tag, set))))) begin
        used[int'(node_level(make_line(tag, set)))] = 1;
        picked.push_back(node_line(tag, set));
      end
      tag++;
    end
  endfunction

  task automatic insert(line_addr_t line, int expect_miss);
    for (int unsigned w = 0; w < BEATS_PER_LINE; w++) begin
      node(line, META_OP_INSERT, w, 2'b11, random_word(), expect_miss);
    end
  endtask

  // An update walk's insert clears wmask[1]
  task automatic update_insert(line_addr_t line, int expect_miss);
    for (int unsigned w = 0; w < BEATS_PER_LINE; w++) begin
      node(line, META_OP_INSERT, w, 2'b01, random_word(), expect_miss);
    end
  endtask

  task automatic probe(line_addr_t line, int unsigned word, int expect_miss);
    node(line, META_OP_PROBE, word, 2'b00, '0, expect_miss);
  endtask

  // Lines of one set and class, from a first tag upwards. Only counter blocks evict every way of
  // a set, because the victim choice spares everything else while the set holds a MAC line.
  function automatic void class_lines(logic [TAG_W-1:0] first, logic [SET_W-1:0] set,
                                      int unsigned count, bit counter, ref line_addr_t picked[$]);
    logic [TAG_W-1:0] tag;
    tag = first;
    while (picked.size() < count) begin
      if ((make_line(tag, set) % 3 == 1) == counter) picked.push_back(make_line(tag, set));
      tag++;
    end
  endfunction

  task automatic flush_cache();
    @(negedge clk);
    vif.flush = 1'b1;
    env.sb.node_forget();
    env.memory.victims.forget();
    @(negedge clk);
    vif.flush = 1'b0;
  endtask

  task automatic report(string group);
    if (env.sb.errors == group_errors) begin
      $display("PASS %s", group);
    end else begin
      $display("FAIL %s (%0d errors)", group, env.sb.errors - group_errors);
      failed_groups++;
    end
    group_errors = env.sb.errors;
  endtask

  // Reset is applied between edges so that no edge sees the models half cleared
  task automatic reset_cycles(int unsigned count);
    @(negedge clk);
    vif.rst_n = 1'b0;
    env.forget();
    wait_cycles(count);
    @(negedge clk);
    vif.rst_n = 1'b1;
  endtask

  function automatic bit set_used(logic [SET_W-1:0] set);
    foreach (sets_used[s]) begin
      if (sets_used[s] == set) return 1;
    end
    return 0;
  endfunction

  initial begin
    logic [TAG_W-1:0] base_tag;
    logic [SET_W-1:0] set;
    line_data_t memory_line;

    env = new(vif);
    env.memory.victims = new(env.sb, SET_W);
    vif.rst_n = 1'b0;
    vif.flush = 1'b0;
    vif.fail = 1'b0;
    vif.req_valid = '0;
    vif.ar_ready = 1'b0;
    vif.aw_ready = 1'b0;
    vif.w_ready = 1'b0;
    vif.r_valid = 1'b0;
    vif.b_valid = 1'b0;
    vif.verify_ready = 1'b0;
    vif.tree_fill_valid = 1'b0;
    vif.update_ready = 1'b0;
    vif.update_done = 1'b0;
    vif.update_keep = 1'b0;
    group_errors = 0;
    failed_groups = 0;

    // Lines: a few crowded sets force misses, merges and evictions, the rest are spread out
    base_tag = TAG_W'({$urandom(), $urandom()});
    while (sets_used.size() < HOT_SETS) begin
      set = SET_W'($urandom_range(SETS - 1, 0));
      if (!set_used(set)) sets_used.push_back(set);
    end
    foreach (sets_used[s]) begin
      for (int unsigned t = 0; t < HOT_TAGS; t++) begin
        lines.push_back(make_line(base_tag + TAG_W'(t), sets_used[s]));
      end
      for (int unsigned t = 0; t < HOT_NODES; t++) begin
        node_lines.push_back(node_line(base_tag + TAG_W'(NODE_TAG + t), sets_used[s]));
      end
    end
    for (int unsigned k = 0; k < COLD_NODES; k++) begin
      set = SET_W'($urandom_range(SETS - 1, 0));
      node_lines.push_back(node_line(base_tag + TAG_W'(NODE_TAG + HOT_NODES + k), set));
    end
    for (int unsigned k = 0; k < COLD_LINES; k++) begin
      set = SET_W'($urandom_range(SETS - 1, 0));
      lines.push_back(make_line(base_tag + TAG_W'(HOT_TAGS + k), set));
      if (!set_used(set)) sets_used.push_back(set);
    end

    wait_cycles(5);
    @(negedge clk);
    vif.rst_n = 1'b1;
    wait_cycles(2);

    // Random traffic, memory fast and then slow
    memory_knobs(0);
    random_traffic(RANDOM_REQUESTS, 0);
    wait_for_clients("random traffic, fast memory");
    wait_for_idle("random traffic, fast memory");
    report("random traffic, fast memory");

    memory_knobs(1);
    random_traffic(RANDOM_REQUESTS / 2, 0);
    wait_for_clients("random traffic, slow memory");
    wait_for_idle("random traffic, slow memory");
    report("random traffic, slow memory");

    // Reset in mid-traffic, then an access in the first cycle after it
    memory_knobs(0);
    random_traffic(RANDOM_REQUESTS, 0);
    wait_cycles($urandom_range(3000, 500));
    reset_cycles(3);
    directed(0, lines[0], META_OP_READ, 2'd1, '0);
    memory_knobs(0);
    random_traffic(RANDOM_REQUESTS / 2, 0);
    wait_for_clients("reset under traffic");
    wait_for_idle("reset under traffic");
    report("reset under traffic");

    // Fill and write-back errors under read-only traffic
    env.sb.read_errors_allowed = 1;
    env.memory.read_error_percent = 20;
    env.memory.write_error_percent = 30;
    random_traffic(RANDOM_REQUESTS / 2, 1);
    wait_for_clients("metadata read and write errors");
    wait_for_idle("metadata read and write errors");
    wait_cycles(8);
    env.memory.read_error_percent = 0;
    env.memory.write_error_percent = 0;
    env.sb.read_errors_allowed = 0;
    if (env.memory.faults.size() != 0) begin
      env.sb.fail($sformatf("%0d faults never reported", env.memory.faults.size()));
    end
    report("metadata read and write errors");

    // Eight new counter blocks through every set in use push every written line back to memory
    foreach (sets_used[s]) begin
      line_addr_t sweep[$];
      sweep.delete();
      class_lines(~base_tag - TAG_W'(SWEEP_TAG), sets_used[s], SWEEP_LINES, 1, sweep);
      reads_together(sweep, "drain by eviction");
    end
    wait_for_idle("drain by eviction");
    foreach (lines[i]) begin
      if (env.memory.mem.get(lines[i]) != env.sb.expected.get(lines[i])) begin
        env.sb.fail($sformatf(
                    "memory holds %h for line %h, expected %h",
                    env.memory.mem.get(
                        lines[i]
                    ),
                    lines[i],
                    env.sb.expected.get(
                        lines[i]
                    )
                    ));
      end
    end
    report("memory consistent after drain");

    // Every word of every line reads back
    foreach (lines[i]) begin
      for (int unsigned w = 0; w < BEATS_PER_LINE; w++) begin
        directed(i % NUM_META_CLIENTS, lines[i], META_OP_READ, BEAT_W'(w), '0);
      end
    end
    wait_for_clients("final read-back");
    wait_for_idle("final read-back");
    report("final read-back");

    // The testbench view of the top level shows the lines on chip as the model expects them
    begin
      int unsigned shown;
      bit dirty;
      bit [511:0] data;
      shown = 0;
      foreach (lines[i]) begin
        if (dut.u_tb_meta_view.in_evict(lines[i]))
          env.sb.fail("idle cache with a line in eviction");
        if (dut.u_tb_meta_view.get_line(lines[i], dirty, data)) begin
          shown++;
          if (data != env.sb.expected.get(lines[i])) begin
            env.sb.fail($sformatf(
                        "view shows %h for line %h, expected %h",
                        data,
                        lines[i],
                        env.sb.expected.get(
                            lines[i]
                        )
                        ));
          end
          if (dirty != (env.memory.mem.get(lines[i]) != data)) begin
            env.sb.fail($sformatf("view shows dirty %0d for line %h", dirty, lines[i]));
          end
        end
      end
      if (shown == 0) env.sb.fail("view shows no line on chip");
      report("testbench view");
    end

    // Node operations on one set of an empty cache. Every line is clean here, so the flush
    // loses nothing.
    env.clients[META_CLIENT_TREE].node_pool.delete();
    begin
      line_addr_t nodes[$];
      line_addr_t counters[$];
      logic [SET_W-1:0] node_set;
      int unsigned writebacks_before;
      int unsigned evicted_before;
      int unsigned node_walks_before;
      line_addr_t counters_batch[$];

      flush_cache();
      node_set = sets_used[0];
      for (int unsigned k = 0; k < 8; k++) begin
        nodes.push_back(
            node_line(base_tag + TAG_W'(DIRECTED_NODE_TAG + k), (k < 5) ? node_set : sets_used[1]));
      end
      class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG), node_set, 12, 1, counters);

      // Probe miss, insert into a free way, then every word hits
      probe(nodes[0], 1, 1);
      insert(nodes[0], 0);
      for (int unsigned w = 0; w < BEATS_PER_LINE; w++) probe(nodes[0], w, 0);

      // A half-inserted node is invisible, and words out of order drop the insert
      node(nodes[1], META_OP_INSERT, 0, 2'b11, random_word(), 0);
      node(nodes[1], META_OP_INSERT, 1, 2'b11, random_word(), 0);
      probe(nodes[1], 0, 1);
      node(nodes[1], META_OP_INSERT, 2, 2'b11, random_word(), 0);
      node(nodes[1], META_OP_INSERT, 3, 2'b11, random_word(), 0);
      probe(nodes[1], 3, 0);
      node(nodes[2], META_OP_INSERT, 0, 2'b11, random_word(), 0);
      node(nodes[2], META_OP_INSERT, 2, 2'b11, random_word(), 1);
      node(nodes[2], META_OP_INSERT, 3, 2'b11, random_word(), 1);
      probe(nodes[2], 0, 1);

      // A node on chip is not inserted again. A patch needs its slot's pin, writes only its
      // halves into the pinned node whatever line it names, and releases the pin.
      insert(nodes[0], 1);
      probe(nodes[0], 1, 0);
      patch(nodes[0], 0, 2, 2'b01, 1);
      pin(nodes[3], 2, 1);
      patch(nodes[3], 2, 0, 2'b11, 1);
      pin(nodes[0], 0, 0);
      patch(nodes[0], 0, 2, 2'b01, 0);
      probe(nodes[0], 2, 0);
      patch(nodes[0], 0, 2, 2'b01, 1);
      pin(nodes[0], 1, 0);
      patch(nodes[1], 1, 3, 2'b10, 0);
      probe(nodes[0], 3, 0);
      probe(nodes[1], 3, 0);

      // An unpin releases a pin and changes nothing
      pin(nodes[1], 3, 0);
      unpin(3);
      patch(nodes[1], 3, 0, 2'b11, 1);
      unpin(3);
      probe(nodes[1], 0, 0);
      wait_for_clients("node operations");
      wait_for_idle("node operations");
      if (dirty_ways(node_set) != 1) begin
        env.sb.fail($sformatf("%0d dirty ways after patches of one node", dirty_ways(node_set)));
      end
      report("node probe, pin, patch and unpin");

      // Reads of eight new counter blocks push both nodes out. The patched one goes through an
      // update walk and is written back, the clean one is dropped.
      writebacks_before = writebacks_started;
      evicted_before = seen_node_evicted;
      node_walks_before = env.memory.node_walks;
      counters_batch.delete();
      for (int unsigned k = 0; k < 8; k++) counters_batch.push_back(counters[k]);
      reads_together(counters_batch, "node eviction");
      probe(nodes[0], 0, 1);
      probe(nodes[1], 0, 1);
      wait_for_clients("node eviction");
      wait_for_idle("node eviction");
      if (seen_node_evicted - evicted_before != 2) begin
        env.sb.fail($sformatf("%0d nodes evicted, expected 2", seen_node_evicted - evicted_before));
      end
      if (writebacks_started - writebacks_before != 1) begin
        env.sb.fail($sformatf(
                    "%0d write-backs, expected the dirty node's only",
                    writebacks_started - writebacks_before
                    ));
      end
      if (env.memory.node_walks - node_walks_before != 1) env.sb.fail("no update walk of the node");
      if (env.memory.mem.get(nodes[0]) != env.sb.node_data[nodes[0]]) begin
        env.sb.fail("memory does not hold the patched node");
      end
      report("dirty node written back after its update walk, clean node dropped");

      // An insert replaces a clean line, and is dropped once all four ways are dirty
      insert(nodes[4], 0);
      probe(nodes[4], 2, 0);
      wait_for_clients("insert over clean and dirty victims");
      for (int unsigned k = 8; k < 12; k++) begin
        directed(0, counters[k], META_OP_WRITE, 2'(k), random_word());
      end
      wait_for_clients("insert over clean and dirty victims");
      insert(nodes[3], 1);
      probe(nodes[3], 0, 1);
      probe(nodes[4], 2, 1);
      wait_for_clients("insert over clean and dirty victims");
      wait_for_idle("insert over clean and dirty victims");
      report("insert over clean and dirty victims");

      // A line that a miss register is fetching is not inserted
      env.memory.latency_min = 60;
      env.memory.latency_max = 80;
      directed(0, nodes[6], META_OP_READ, 2'd0, '0);
      env.clients[0].directed[0].cls = META_CLASS_TREE;
      wait_cycles(10);
      insert(nodes[6], 1);
      wait_for_clients("insert during a fill");
      wait_for_idle("insert during a fill");
      memory_knobs(0);
      report("insert during a fill");

      // A flush drops nodes, pins and an insert in progress
      insert(nodes[5], 0);
      probe(nodes[5], 0, 0);
      pin(nodes[5], 3, 0);
      node(nodes[7], META_OP_INSERT, 0, 2'b11, random_word(), 0);
      node(nodes[7], META_OP_INSERT, 1, 2'b11, random_word(), 0);
      wait_for_clients("node flush");
      wait_for_idle("node flush");
      flush_cache();
      node(nodes[7], META_OP_INSERT, 2, 2'b11, random_word(), 1);
      node(nodes[7], META_OP_INSERT, 3, 2'b11, random_word(), 1);
      probe(nodes[5], 0, 1);
      probe(nodes[7], 0, 1);
      patch(nodes[5], 3, 0, 2'b11, 1);
      wait_for_clients("node flush");
      wait_for_idle("node flush");
      report("node flush");

      // Counter blocks written above were dropped by the flush
      env.sb.expected.lines = env.memory.mem.lines;
    end

    // Pins: a pinned way is never a victim, and a miss whose set has every way pinned waits
    // until one is released
    begin
      line_addr_t pinned[$];
      line_addr_t counters[$];
      logic [SET_W-1:0] pin_set;
      int unsigned spared_before;

      pin_set = sets_used[2];
      for (int unsigned k = 0; k < META_WAYS; k++) begin
        pinned.push_back(node_line(base_tag + TAG_W'(DIRECTED_NODE_TAG + 8 + k), pin_set));
      end
      class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG + 40), pin_set, 9, 1, counters);

      insert(pinned[0], 0);
      pin(pinned[0], 0, 0);
      wait_for_clients("pinned way spared");
      spared_before = seen_pin_spared;
      for (int unsigned k = 0; k < 8; k++) directed(0, counters[k], META_OP_READ, 2'd1, '0);
      wait_for_clients("pinned way spared");
      probe(pinned[0], 2, 0);
      unpin(0);
      wait_for_clients("pinned way spared");
      wait_for_idle("pinned way spared");
      if (seen_pin_spared == spared_before) env.sb.fail("no miss met the pinned way");
      report("pinned way spared by misses");

      flush_cache();
      foreach (pinned[k]) insert(pinned[k], 0);
      foreach (pinned[k]) pin(pinned[k], k, 0);
      wait_for_clients("miss waits for a pin");
      directed(0, counters[8], META_OP_READ, 2'd0, '0);
      wait_cycles(300);
      if (env.clients[0].outstanding + env.clients[0].directed.size() == 0) begin
        env.sb.fail("miss went ahead in a set whose every way is pinned");
      end
      unpin(2);
      wait_for_clients("miss waits for a pin");
      probe(pinned[2], 0, 1);
      probe(pinned[0], 0, 0);
      probe(pinned[1], 0, 0);
      probe(pinned[3], 0, 0);
      unpin(0);
      unpin(1);
      unpin(3);
      wait_for_clients("miss waits for a pin");
      wait_for_idle("miss waits for a pin");
      report("miss waits while every way is pinned");
    end

    // Outstanding lines: a dirty node in the eviction buffer answers probes with miss and
    // outstanding until its B, and the free pulse follows its B
    begin
      line_addr_t dirty[$];
      line_addr_t counters[$];
      logic [SET_W-1:0] out_set;
      int unsigned outstanding_before;
      int unsigned pulses_before;

      flush_cache();
      out_set = sets_used[2];
      dirty.push_back(node_line(base_tag + TAG_W'(DIRECTED_NODE_TAG + 12), out_set));
      class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG + 60), out_set, 8, 1, counters);
      dirty_node(dirty[0], 1);
      wait_for_clients("outstanding line");
      wait_for_idle("outstanding line");

      env.memory.update_hold = 1;
      env.memory.aw_percent = 0;
      outstanding_before = env.sb.outstanding_answers;
      reads_together(counters, "outstanding line");
      wait_cycles(20);
      probe(dirty[0], 0, 1);
      pin(dirty[0], 2, 1);
      insert(dirty[0], 1);
      wait_for_clients("outstanding line");
      // The probe, the pinning probe and all four insert words
      if (env.sb.outstanding_answers - outstanding_before != 6) begin
        env.sb.fail("a node waiting for its walk was not outstanding");
      end
      env.memory.update_hold = 0;
      wait_cycles(100);
      probe(dirty[0], 1, 1);
      wait_for_clients("outstanding line");
      pulses_before = env.memory.free_pulses;
      outstanding_before = env.sb.outstanding_answers;
      env.memory.aw_percent = 100;
      wait_for_idle("outstanding line");
      probe(dirty[0], 1, 1);
      wait_for_clients("outstanding line");
      wait_for_idle("outstanding line");
      if (env.sb.outstanding_answers != outstanding_before) begin
        env.sb.fail("a node was outstanding after its B");
      end
      if (env.memory.free_pulses == pulses_before) env.sb.fail("no free pulse after the B");
      memory_knobs(0);
      report("outstanding node in the eviction buffer");
    end

    // Update walks: the waiting entry highest in the tree goes first, counter blocks last
    begin
      line_addr_t dirty[$];
      line_addr_t written[$];
      line_addr_t counters[$];
      logic [SET_W-1:0] walk_set;
      int unsigned first;

      flush_cache();
      walk_set = sets_used[1];
      level_nodes(base_tag + TAG_W'(DIRECTED_NODE_TAG + 20), walk_set, 3, dirty);
      class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG + 80), walk_set, 10, 1, counters);
      env.memory.update_hold = 1;
      directed(0, counters[0], META_OP_WRITE, 2'd0, random_word());
      foreach (dirty[k]) dirty_node(dirty[k], k);
      wait_for_clients("update walk order");
      directed(0, counters[1], META_OP_WRITE, 2'd1, random_word());
      wait_for_clients("update walk order");
      reads_together(counters[2:9], "update walk order");
      wait_cycles(40);
      first = env.memory.update_levels.size();
      env.memory.update_hold = 0;
      wait_for_idle("update walk order");
      if (env.memory.update_levels.size() - first != 5) begin
        env.sb.fail($sformatf(
                    "%0d update walks, expected 5", env.memory.update_levels.size() - first));
      end
      for (int unsigned k = first + 1; k < env.memory.update_levels.size(); k++) begin
        if (env.memory.update_levels[k] > env.memory.update_levels[k-1]) begin
          env.sb.fail($sformatf(
                      "update walk at level %0d after one at level %0d",
                      env.memory.update_levels[k],
                      env.memory.update_levels[k-1]
                      ));
        end
      end
      foreach (dirty[k]) begin
        if (env.memory.mem.get(dirty[k]) != env.sb.node_data[dirty[k]]) begin
          env.sb.fail($sformatf("memory does not hold dirty node %h", dirty[k]));
        end
      end
      report("update walks highest in the tree first");
    end

    // Inserts into a set of dirty lines: a verify walk's insert is dropped, and an update walk's
    // insert sends the victim to the eviction buffer and stays
    begin
      line_addr_t nodes[$];
      line_addr_t written[$];
      logic [SET_W-1:0] full_set;
      int unsigned writebacks_before;
      int unsigned evicts_before;

      flush_cache();
      full_set = sets_used[1];
      nodes.push_back(node_line(base_tag + TAG_W'(DIRECTED_NODE_TAG + 30), full_set));
      nodes.push_back(node_line(base_tag + TAG_W'(DIRECTED_NODE_TAG + 31), full_set));
      class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG + 100), full_set, META_WAYS, 0, written);
      foreach (written[k]) directed(0, written[k], META_OP_WRITE, 2'd0, random_word());
      wait_for_clients("update insert");
      wait_for_idle("update insert");
      if (dirty_ways(full_set) != META_WAYS) begin
        env.sb.fail($sformatf("%0d dirty ways before the inserts", dirty_ways(full_set)));
      end

      // The victim goes into the entry held for slot 0, which the update walk of a dirty counter
      // block leaves behind at its write's B
      begin
        line_addr_t counter[$];
        line_addr_t sweep[$];
        class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG + 120), sets_used[2], 1, 1, counter);
        class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG + 130), sets_used[2], META_WAYS, 1, sweep);
        directed(0, counter[0], META_OP_WRITE, 2'd0, random_word());
        wait_for_clients("update insert");
        env.memory.keep_next = 1;
        reads_together(sweep, "update insert");
        for (int c = 0; c < 20_000 && !vif.held[0]; c++) @(negedge clk);
        if (!vif.held[0]) env.sb.fail("no eviction entry held for slot 0");
      end
      insert(nodes[0], 1);
      wait_for_clients("update insert");
      writebacks_before = env.memory.writebacks_done;
      evicts_before = seen_insert_evict;
      update_insert(nodes[1], 0);
      wait_for_clients("update insert");
      probe(nodes[1], 2, 0);
      probe(nodes[0], 0, 1);
      wait_for_clients("update insert");
      wait_for_idle("update insert");
      if (seen_insert_evict - evicts_before != 1) begin
        env.sb.fail($sformatf(
                    "%0d victim moves for one update insert", seen_insert_evict - evicts_before));
      end
      if (env.memory.writebacks_done - writebacks_before != 1) begin
        env.sb.fail(
            $sformatf(
            "%0d write-backs for one dirty victim", env.memory.writebacks_done - writebacks_before
            ));
      end
      if (dirty_ways(full_set) != META_WAYS - 1) begin
        env.sb.fail($sformatf("%0d dirty ways after the update insert", dirty_ways(full_set)));
      end
      flush_cache();
      env.sb.expected.lines = env.memory.mem.lines;
      report("update insert moves a dirty victim out");
    end

    // Victim choice while the eviction buffer is full: a dirty choice gives way to any clean line,
    // and a miss whose set holds only dirty lines waits for an entry
    begin
      line_addr_t counters[$];
      line_addr_t macs[$];
      line_addr_t spares[$];
      logic [SET_W-1:0] test_set;
      logic [SET_W-1:0] spare_set;
      bit dirty;
      bit [511:0] data;

      flush_cache();
      test_set  = sets_used[0];
      spare_set = sets_used[3];
      class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG + 140), test_set, 7, 1, counters);
      class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG + 160), spare_set, 2, 0, macs);
      class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG + 160), spare_set, 3, 1, spares);

      // Three dirty counter blocks and a clean one, read last
      for (int unsigned k = 0; k < 3; k++) begin
        directed(0, counters[k], META_OP_WRITE, 2'(k), random_word());
      end
      directed(0, counters[3], META_OP_READ, 2'd0, '0);

      // Two dirty MAC lines and two clean counter blocks
      foreach (macs[k]) directed(1, macs[k], META_OP_WRITE, 2'd1, random_word());
      directed(1, spares[0], META_OP_READ, 2'd0, '0);
      directed(1, spares[1], META_OP_READ, 2'd0, '0);
      wait_for_clients("no free entry");

      // Eight dirty MAC lines fill the buffer while memory takes no AW. They are written before
      // the AW stops, because no fill was seen to start while a write-back waited for its AW, and
      // the sweep reads counter blocks, which come through the tree port.
      for (int unsigned s = 1; s <= 2; s++) begin
        line_addr_t written[$];
        written.delete();
        class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG + 180), sets_used[s], META_WAYS, 0,
                    written);
        foreach (written[k]) directed(2, written[k], META_OP_WRITE, 2'd0, random_word());
      end
      wait_for_clients("no free entry");
      env.memory.aw_percent = 0;
      env.memory.update_hold = 1;
      for (int unsigned s = 1; s <= 2; s++) begin
        line_addr_t sweep[$];
        sweep.delete();
        class_lines(base_tag + TAG_W'(DIRECTED_DATA_TAG + 200), sets_used[s], META_WAYS, 1, sweep);
        foreach (sweep[k]) directed(2, sweep[k], META_OP_READ, 2'd0, '0);
      end
      wait_for_clients("no free entry");
      wait_cycles(20);
      if (env.memory.victims.room(env.cycle) != ROOM_NONE) begin
        env.sb.fail("the eviction buffer did not fill");
      end

      // The clean line goes although it is the most recently used
      directed(0, counters[4], META_OP_READ, 2'd0, '0);
      wait_for_clients("no free entry");
      if (dut.u_tb_meta_view.get_line(counters[3], dirty, data)) begin
        env.sb.fail("the clean counter block stayed while the buffer was full");
      end
      if (dirty_ways(test_set) != 3) begin
        env.sb.fail($sformatf("%0d dirty ways after a miss with no free entry",
                              dirty_ways(test_set)));
      end

      // A dirty MAC line stays, and the spare way goes instead
      directed(1, spares[2], META_OP_READ, 2'd0, '0);
      wait_for_clients("no free entry");
      if (dut.u_tb_meta_view.get_line(spares[0], dirty, data)) begin
        env.sb.fail("the spare way stayed while the buffer was full");
      end
      foreach (macs[k]) begin
        if (!dut.u_tb_meta_view.get_line(macs[k], dirty, data) || !dirty) begin
          env.sb.fail($sformatf("dirty MAC line %h left while the buffer was full", macs[k]));
        end
      end

      // With every way dirty the miss waits for a free entry
      directed(0, counters[5], META_OP_WRITE, 2'd1, random_word());
      wait_for_clients("no free entry");
      directed(0, counters[6], META_OP_READ, 2'd0, '0);
      wait_cycles(300);
      if (env.clients[0].outstanding + env.clients[0].directed.size() == 0) begin
        env.sb.fail("a miss went ahead with every way dirty and no free entry");
      end
      if (dirty_ways(test_set) != META_WAYS) begin
        env.sb.fail($sformatf("%0d dirty ways before the entries free", dirty_ways(test_set)));
      end
      env.memory.aw_percent = 100;
      env.memory.update_hold = 0;
      wait_for_clients("no free entry");
      wait_for_idle("no free entry");
      if (dirty_ways(test_set) != META_WAYS - 1) begin
        env.sb.fail($sformatf("%0d dirty ways after the waiting miss", dirty_ways(test_set)));
      end
      memory_knobs(0);
      flush_cache();
      env.sb.expected.lines = env.memory.mem.lines;
      report("victim choice with the eviction buffer full");
    end

    // A flush drops a dirty line without writing it back
    directed(1, lines[1], META_OP_WRITE, 2'd2, random_word());
    wait_for_clients("flush");
    wait_for_idle("flush");
    memory_line = env.memory.mem.get(lines[1]);
    flush_cache();
    @(negedge clk);
    if (!vif.idle) env.sb.fail("flush left the cache busy");
    env.sb.expected.put(lines[1], memory_line);
    directed(2, lines[1], META_OP_READ, 2'd2, '0);
    wait_for_clients("flush");
    wait_for_idle("flush");
    if (env.memory.mem.get(lines[1]) != memory_line) env.sb.fail("flush wrote a line back");
    report("flush");

    // The fail state starts no write-back and drops the queued ones, and a reset follows it. Two
    // empty sets give eight dirty victims, which the eviction buffer holds while memory takes no
    // AW at all.
    begin
      int unsigned started;
      int unsigned dropped;
      env.memory.aw_percent = 0;
      for (int unsigned s = 1; s <= 2; s++) begin
        line_addr_t written[$];
        line_addr_t sweep  [$];
        written.delete();
        sweep.delete();
        class_lines(base_tag + TAG_W'(HOT_TAGS + COLD_LINES), sets_used[s], META_WAYS, 0, written);
        class_lines(~base_tag - TAG_W'(2 * SWEEP_TAG), sets_used[s], META_WAYS, 1, sweep);
        foreach (written[k]) begin
          directed(k % NUM_META_CLIENTS, written[k], META_OP_WRITE, 2'd0, random_word());
        end
        foreach (sweep[k]) directed(0, sweep[k], META_OP_READ, 2'd0, '0);
      end
      wait_for_clients("fail state");
      @(negedge clk);
      vif.fail = 1'b1;
      env.memory.victims.lose_all();
      #1;
      started = writebacks_started + int'(vif.aw_valid);
      dropped = 0;
      for (int e = 0; e < NUM_EVICT_ENTRIES; e++) begin
        dropped += int'(dut.u_evict.busy[e] && dut.u_evict.state_q[e] != EVICT_WRITE
                        && dut.u_evict.state_q[e] != EVICT_TAKE);
      end
      env.memory.aw_percent = 100;
      wait_for_idle("fail state");
      if (writebacks_started > started) begin
        env.sb.fail($sformatf(
                    "%0d write-backs started in the fail state", writebacks_started - started));
      end
      if (dropped == 0) env.sb.fail("fail state found no queued write-back to drop");
      @(negedge clk);
      vif.fail = 1'b0;
      reset_cycles(3);
      report("fail state drops queued write-backs");
    end

    // The stimulus must have reached the cases it is built for
    if (seen_miss == 0 || seen_merge == 0 || seen_dirty_victim == 0 || seen_take_back == 0 ||
        seen_writeback_wait == 0 || seen_resource_wait == 0 || seen_replay == 0 ||
        env.memory.verify_walks == 0 || env.memory.update_walks == 0 || seen_node_insert == 0 ||
        seen_node_drop_dirty == 0 || seen_node_drop_present == 0 || seen_probe_hit == 0 ||
        seen_probe_miss == 0 || seen_patch_hit == 0 || seen_node_evicted == 0 || seen_pin == 0 ||
        seen_unpin == 0 || seen_pin_wait == 0 || seen_pin_spared == 0 ||
        seen_dirty_node_evicted == 0 || seen_insert_evict == 0 || env.memory.node_walks == 0 ||
        env.sb.outstanding_answers == 0 || env.memory.free_pulses == 0) begin
      env.sb.fail("a stimulus case was never reached");
    end
    for (int k = 0; k < NUM_STEPS; k++) begin
      if (env.memory.victims.steps[k] == 0) begin
        env.sb.fail($sformatf("no exact victim choice by %s", step_name(k)));
      end
    end
    report("stimulus coverage");

    $display("cache %0d KiB: %0d checks, %0d fills, %0d write-backs", CACHE_KB, env.sb.checks,
             env.memory.fills_done, env.memory.writebacks_done);
    $display("misses %0d, merges %0d, dirty victims %0d, take-backs %0d, write-back waits %0d,",
             seen_miss, seen_merge, seen_dirty_victim, seen_take_back, seen_writeback_wait);
    $display("resource waits %0d, replays %0d", seen_resource_wait, seen_replay);
    $display("verify walks %0d, update walks %0d", env.memory.verify_walks,
             env.memory.update_walks);
    $display("node inserts %0d, dropped on a dirty victim %0d, dropped as present %0d,",
             seen_node_insert, seen_node_drop_dirty, seen_node_drop_present);
    $display("probe hits %0d, probe misses %0d, patches %0d, nodes evicted %0d", seen_probe_hit,
             seen_probe_miss, seen_patch_hit, seen_node_evicted);
    $display(
        "pins %0d, unpins %0d, pin waits %0d, misses beside a pin %0d, dirty nodes evicted %0d",
        seen_pin, seen_unpin, seen_pin_wait, seen_pin_spared, seen_dirty_node_evicted);
    $display("node update walks %0d, outstanding answers %0d, free pulses %0d",
             env.memory.node_walks, env.sb.outstanding_answers, env.memory.free_pulses);
    $display("fastest read, request offered to response: %0d cycles", env.clients[0].fastest_read);
    $display("victim choices %0d, exact ones by step:", env.memory.victims.predicted);
    for (int k = 0; k < NUM_STEPS; k++) begin
      $display("  %s %0d", step_name(k), env.memory.victims.steps[k]);
    end
    if (failed_groups == 0) begin
      $display("PASS tb_meta_cache");
    end else begin
      $display("FAIL tb_meta_cache: %0d groups failed", failed_groups);
    end
    $finish;
  end

endmodule
