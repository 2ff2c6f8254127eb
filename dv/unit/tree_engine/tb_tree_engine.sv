// Tree engine unit testbench: metadata cache, tree engine and MAC engine against a memory model
module tb_tree_engine #(
    parameter int unsigned CACHE_KB   = 4,
    parameter bit          NODE_MODEL = 1'b1
);
  import bm_pkg::*;
  import bm_crypto_pkg::*;
  import tree_engine_tb_pkg::*;

  localparam int unsigned SETS = CACHE_KB * 1024 / (LINE_BYTES * META_WAYS);
  localparam int unsigned SWEEP_LINES = 2 * META_WAYS;
  localparam int unsigned SWEEP_LATENCY_MIN = 60;
  localparam int unsigned SWEEP_LATENCY_MAX = 100;
  localparam int unsigned BURST_SETS = 3;
  localparam int unsigned WAIT_LIMIT = 400000;
  localparam int unsigned RANDOM_PAGES = 40;
  localparam int unsigned RANDOM_REQUESTS = 1500;
  localparam int unsigned CLIENTS = 3;
  localparam int unsigned WALKS = bm_tree_pkg::WALK_SLOTS;

  // The test clients use every cache port but the tree engine's own
  function automatic int unsigned slot_of(int unsigned client);
    return (client < META_CLIENT_TREE) ? client : client + 1;
  endfunction

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Design

  cfg_t cfg;
  logic flush;
  logic zeroize;
  logic key_load;
  aes_key_t mac_key;
  logic key_ready;

  logic [NUM_META_CLIENTS-1:0] req_valid;
  meta_req_t req[NUM_META_CLIENTS];
  logic [NUM_META_CLIENTS-1:0] req_ready;
  logic [NUM_META_CLIENTS-1:0] rsp_valid;
  meta_rsp_t rsp[NUM_META_CLIENTS];
  logic [CLIENTS-1:0] client_valid;
  meta_req_t client_req[CLIENTS];

  logic node_req_valid;
  meta_req_t node_req;
  logic node_req_ready;
  logic node_rsp_valid;
  meta_rsp_t node_rsp;
  logic model_ready;
  logic model_rsp_valid;
  meta_rsp_t model_rsp;

  // The tree engine's node requests go to the node model or to the cache under test
  always_comb begin
    req_valid = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      req_valid[slot_of(c)] = client_valid[c];
      req[slot_of(c)] = client_req[c];
    end
    req_valid[META_CLIENT_TREE] = !NODE_MODEL && node_req_valid;
    req[META_CLIENT_TREE] = node_req;
  end

  assign node_req_ready = NODE_MODEL ? model_ready : req_ready[META_CLIENT_TREE];
  assign node_rsp_valid = NODE_MODEL ? model_rsp_valid : rsp_valid[META_CLIENT_TREE];
  assign node_rsp = NODE_MODEL ? model_rsp : rsp[META_CLIENT_TREE];

  logic cache_ar_valid;
  eng_cmd_t cache_ar;
  logic cache_ar_ready;
  logic cache_r_valid;
  eng_r_t cache_r;
  logic cache_aw_valid;
  eng_cmd_t cache_aw;
  logic cache_aw_ready;
  logic cache_w_valid;
  eng_w_t cache_w;
  logic cache_w_ready;
  logic cache_b_valid;
  eng_b_t cache_b;

  logic tree_ar_valid;
  eng_cmd_t tree_ar;
  logic tree_ar_ready;
  logic tree_r_valid;
  eng_r_t tree_r;
  logic tree_aw_valid;
  eng_cmd_t tree_aw;
  logic tree_aw_ready;
  logic tree_w_valid;
  eng_w_t tree_w;
  logic tree_w_ready;
  logic tree_b_valid;
  eng_b_t tree_b;

  logic cache_idle;
  logic cache_fault_valid;
  fault_t cache_fault;
  logic tree_busy;
  logic tree_fault_valid;
  fault_t tree_fault;

  logic cache_tree_verify_valid;
  line_addr_t cache_tree_verify_line;
  logic [2:0] cache_tree_verify_mshr;
  logic tree_cache_verify_ready;
  logic tree_cache_fill_valid;
  eng_r_t tree_cache_fill;
  logic cache_tree_fill_ready;
  logic cache_tree_update_valid;
  line_addr_t cache_tree_update_line;
  logic [TREE_LEVEL_W-1:0] cache_tree_update_level;
  logic [EVICT_ENTRY_W-1:0] cache_tree_update_entry;
  logic [EVICT_ENTRY_W-1:0] tree_cache_update_entry;
  logic cache_tree_evict_free;
  logic tree_cache_verify_pass;
  logic [2:0] tree_cache_verify_pass_mshr;
  logic tree_cache_update_pass;
  logic [EVICT_ENTRY_W-1:0] tree_cache_update_pass_entry;
  logic tree_cache_walk_release;
  logic [NUM_MSHRS-1:0] cache_tree_verify_wait;
  line_addr_t [NUM_MSHRS-1:0] cache_tree_verify_wait_line;
  logic [NUM_EVICT_ENTRIES-1:0] cache_tree_update_wait;
  line_addr_t [NUM_EVICT_ENTRIES-1:0] cache_tree_update_wait_line;
  logic [NUM_EVICT_ENTRIES-1:0][TREE_LEVEL_W-1:0] cache_tree_update_wait_level;
  logic tree_cache_verify_prefer_valid;
  logic [2:0] tree_cache_verify_prefer_mshr;
  logic [NUM_EVICT_ENTRIES-1:0] tree_cache_update_prefer;
  logic tree_cache_update_hold;
  logic [1:0] tree_cache_update_slot;
  logic [META_PIN_SLOTS-1:0] cache_tree_held;
  logic [META_PIN_SLOTS-1:0] tree_cache_slot_release;
  logic tree_cache_update_ready;
  logic cache_tree_line_valid;
  logic [AXI_DATA_W-1:0] cache_tree_line_data;
  logic tree_cache_update_done;
  logic tree_cache_update_drop;

  logic tree_mac_gen_valid;
  mac_gen_beat_t tree_mac_gen_beat;
  logic mac_tree_gen_ready;
  logic mac_tree_gen_valid;
  mac_gen_rsp_t mac_tree_gen_rsp;

  bm_meta_cache #(
      .CACHE_KB(CACHE_KB)
  ) u_cache (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .cli_cache_req_valid_i    (req_valid),
      .cli_cache_req_i          (req),
      .cache_cli_req_ready_o    (req_ready),
      .cache_cli_rsp_valid_o    (rsp_valid),
      .cache_cli_rsp_o          (rsp),
      .cache_mem_ar_valid_o     (cache_ar_valid),
      .cache_mem_ar_o           (cache_ar),
      .mem_cache_ar_ready_i     (cache_ar_ready),
      .mem_cache_r_valid_i      (cache_r_valid),
      .mem_cache_r_i            (cache_r),
      .cache_mem_aw_valid_o     (cache_aw_valid),
      .cache_mem_aw_o           (cache_aw),
      .mem_cache_aw_ready_i     (cache_aw_ready),
      .cache_mem_w_valid_o      (cache_w_valid),
      .cache_mem_w_o            (cache_w),
      .mem_cache_w_ready_i      (cache_w_ready),
      .mem_cache_b_valid_i      (cache_b_valid),
      .mem_cache_b_i            (cache_b),
      .ctrl_flush_i             (flush),
      .ctrl_fail_i              (cfg.fail),
      .cache_ctrl_idle_o        (cache_idle),
      .cache_ctrl_fault_valid_o (cache_fault_valid),
      .cache_ctrl_fault_o       (cache_fault),
      .cache_tree_verify_valid_o(cache_tree_verify_valid),
      .cache_tree_verify_line_o (cache_tree_verify_line),
      .cache_tree_verify_mshr_o (cache_tree_verify_mshr),
      .tree_cache_verify_ready_i(tree_cache_verify_ready),
      .tree_cache_fill_valid_i  (tree_cache_fill_valid),
      .tree_cache_fill_i        (tree_cache_fill),
      .cache_tree_fill_ready_o  (cache_tree_fill_ready),
      .cache_tree_update_valid_o(cache_tree_update_valid),
      .cache_tree_update_line_o (cache_tree_update_line),
      .cache_tree_update_level_o(cache_tree_update_level),
      .cache_tree_update_entry_o(cache_tree_update_entry),
      .tree_cache_update_ready_i(tree_cache_update_ready),
      .cache_tree_line_valid_o  (cache_tree_line_valid),
      .cache_tree_line_data_o   (cache_tree_line_data),
      .tree_cache_update_done_i (tree_cache_update_done),
      .tree_cache_update_drop_i (tree_cache_update_drop),
      .tree_cache_update_entry_i(tree_cache_update_entry),
      .tree_cache_update_hold_i(tree_cache_update_hold),
      .tree_cache_update_slot_i(tree_cache_update_slot),
      .cache_tree_held_o(cache_tree_held),
      .tree_cache_slot_release_i(tree_cache_slot_release),
      .cache_tree_evict_free_o  (cache_tree_evict_free),
      .tree_cache_verify_pass_i (tree_cache_verify_pass),
      .tree_cache_verify_pass_mshr_i(tree_cache_verify_pass_mshr),
      .tree_cache_update_pass_i (tree_cache_update_pass),
      .tree_cache_update_pass_entry_i(tree_cache_update_pass_entry),
      .tree_cache_walk_release_i(tree_cache_walk_release),
      .cache_tree_verify_wait_o(cache_tree_verify_wait),
      .cache_tree_verify_wait_line_o(cache_tree_verify_wait_line),
      .cache_tree_update_wait_o(cache_tree_update_wait),
      .cache_tree_update_wait_line_o(cache_tree_update_wait_line),
      .cache_tree_update_wait_level_o(cache_tree_update_wait_level),
      .tree_cache_verify_prefer_valid_i(tree_cache_verify_prefer_valid),
      .tree_cache_verify_prefer_mshr_i(tree_cache_verify_prefer_mshr),
      .tree_cache_update_prefer_i(tree_cache_update_prefer)
  );

  bm_tree_engine u_tree (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .cfg_i                    (cfg),
      .ctrl_flush_i             (flush),
      .ctrl_zeroize_i           (zeroize),
      .tree_ctrl_busy_o         (tree_busy),
      .tree_ctrl_fault_valid_o  (tree_fault_valid),
      .tree_ctrl_fault_o        (tree_fault),
      .tree_mac_gen_valid_o     (tree_mac_gen_valid),
      .tree_mac_gen_beat_o      (tree_mac_gen_beat),
      .mac_tree_gen_ready_i     (mac_tree_gen_ready),
      .mac_tree_gen_valid_i     (mac_tree_gen_valid),
      .mac_tree_gen_rsp_i       (mac_tree_gen_rsp),
      .tree_mem_ar_valid_o      (tree_ar_valid),
      .tree_mem_ar_o            (tree_ar),
      .mem_tree_ar_ready_i      (tree_ar_ready),
      .mem_tree_r_valid_i       (tree_r_valid),
      .mem_tree_r_i             (tree_r),
      .tree_mem_aw_valid_o      (tree_aw_valid),
      .tree_mem_aw_o            (tree_aw),
      .mem_tree_aw_ready_i      (tree_aw_ready),
      .tree_mem_w_valid_o       (tree_w_valid),
      .tree_mem_w_o             (tree_w),
      .mem_tree_w_ready_i       (tree_w_ready),
      .mem_tree_b_valid_i       (tree_b_valid),
      .mem_tree_b_i             (tree_b),
      .cache_tree_verify_valid_i(cache_tree_verify_valid),
      .cache_tree_verify_line_i (cache_tree_verify_line),
      .cache_tree_verify_mshr_i (cache_tree_verify_mshr),
      .tree_cache_verify_ready_o(tree_cache_verify_ready),
      .tree_cache_fill_valid_o  (tree_cache_fill_valid),
      .tree_cache_fill_o        (tree_cache_fill),
      .cache_tree_fill_ready_i  (cache_tree_fill_ready),
      .cache_tree_update_valid_i(cache_tree_update_valid),
      .cache_tree_update_line_i (cache_tree_update_line),
      .cache_tree_update_level_i(cache_tree_update_level),
      .cache_tree_update_entry_i(cache_tree_update_entry),
      .tree_cache_update_ready_o(tree_cache_update_ready),
      .cache_tree_line_valid_i  (cache_tree_line_valid),
      .cache_tree_line_data_i   (cache_tree_line_data),
      .tree_cache_update_done_o (tree_cache_update_done),
      .tree_cache_update_drop_o (tree_cache_update_drop),
      .tree_cache_update_entry_o(tree_cache_update_entry),
      .tree_cache_update_hold_o(tree_cache_update_hold),
      .tree_cache_update_slot_o(tree_cache_update_slot),
      .cache_tree_held_i(cache_tree_held),
      .tree_cache_slot_release_o(tree_cache_slot_release),
      .cache_tree_evict_free_i  (cache_tree_evict_free),
      .tree_cache_verify_pass_o (tree_cache_verify_pass),
      .tree_cache_verify_pass_mshr_o(tree_cache_verify_pass_mshr),
      .tree_cache_update_pass_o (tree_cache_update_pass),
      .tree_cache_update_pass_entry_o(tree_cache_update_pass_entry),
      .tree_cache_walk_release_o(tree_cache_walk_release),
      .cache_tree_verify_wait_i(cache_tree_verify_wait),
      .cache_tree_verify_wait_line_i(cache_tree_verify_wait_line),
      .cache_tree_update_wait_i(cache_tree_update_wait),
      .cache_tree_update_wait_line_i(cache_tree_update_wait_line),
      .cache_tree_update_wait_level_i(cache_tree_update_wait_level),
      .tree_cache_verify_prefer_valid_o(tree_cache_verify_prefer_valid),
      .tree_cache_verify_prefer_mshr_o(tree_cache_verify_prefer_mshr),
      .tree_cache_update_prefer_o(tree_cache_update_prefer),
      .tree_cache_req_valid_o   (node_req_valid),
      .tree_cache_req_o         (node_req),
      .cache_tree_req_ready_i   (node_req_ready),
      .cache_tree_rsp_valid_i   (node_rsp_valid),
      .cache_tree_rsp_i         (node_rsp)
  );

  logic mac_chk_mask_ready;
  logic mac_chk_result_valid;
  chk_slot_t mac_chk_result_slot;
  logic mac_chk_result_match;
  logic mac_hold;
  logic mac_busy;

  bm_mac_engine u_mac (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .ctrl_mac_key_load_i   (key_load),
      .ctrl_mac_key_i        (mac_key),
      .ctrl_mac_zeroize_i    (zeroize),
      .mac_ctrl_key_ready_o  (key_ready),
      .chk_mac_open_valid_i  (1'b0),
      .chk_mac_open_slot_i   ('0),
      .chk_mac_mask_valid_i  (1'b0),
      .chk_mac_mask_i        ('0),
      .mac_chk_mask_ready_o  (mac_chk_mask_ready),
      .chk_mac_tag_valid_i   (1'b0),
      .chk_mac_tag_slot_i    ('0),
      .chk_mac_tag_i         ('0),
      .mem_mac_rbeat_valid_i (1'b0),
      .mem_mac_rbeat_slot_i  ('0),
      .mem_mac_rbeat_index_i ('0),
      .mem_mac_rbeat_data_i  ('0),
      .mac_chk_result_valid_o(mac_chk_result_valid),
      .mac_chk_result_slot_o (mac_chk_result_slot),
      .mac_chk_result_match_o(mac_chk_result_match),
      .gen_mac_beat_valid_i  (tree_mac_gen_valid),
      .gen_mac_beat_i        (tree_mac_gen_beat),
      .mac_gen_beat_ready_o  (mac_tree_gen_ready),
      .mac_gen_valid_o       (mac_tree_gen_valid),
      .mac_gen_rsp_o         (mac_tree_gen_rsp),
      .mac_mem_rready_hold_o (mac_hold),
      .mac_ctrl_busy_o       (mac_busy)
  );

  // Models

  shared_memory memory;
  engine_port cache_port;
  engine_port tree_port;
  client_driver clients[CLIENTS];
  node_cache nodes;
  layout map;
  reference_tree reference;
  line_data_t contents[line_addr_t];
  bit written[line_addr_t];
  fault_t faults[$];
  int unsigned failed_groups;
  int unsigned group_errors;
  int unsigned verify_walks;
  int unsigned update_walks;
  int unsigned node_updates;
  int unsigned concurrent_cycles;
  int unsigned node_hits;
  int unsigned most_walks;
  int unsigned sweep_rounds[int unsigned];
  bit watch_evict;
  int unsigned evict_peak;

  function automatic logic [AXI_DATA_W-1:0] expected_word(line_addr_t line,
                                                          logic [BEAT_W-1:0] word);
    line_data_t data;
    if (!contents.exists(line)) return '0;
    data = contents[line];
    return data[word];
  endfunction

  function automatic void set_word(line_addr_t line, logic [BEAT_W-1:0] word,
                                   logic [AXI_DATA_W-1:0] value);
    line_data_t data;
    data = contents.exists(line) ? contents[line] : '0;
    data[word] = value;
    contents[line] = data;
  endfunction

  function automatic int unsigned evict_busy();
    int unsigned count;
    count = 0;
    for (int unsigned e = 0; e < NUM_EVICT_ENTRIES; e++) begin
      line_addr_t entry_line;
      count += int'(u_cache.u_tb_meta_view.evict_entry(e, entry_line));
    end
    return count;
  endfunction

  // Stimulus for the next edge, then the handshakes of that edge
  always @(negedge clk) begin
    if (memory != null && rst_n) begin
      memory.cycle++;
      cache_port.plan();
      tree_port.plan();
      foreach (clients[c]) clients[c].plan();
      nodes.plan();
    end
    if (memory != null) begin
      cache_ar_ready = cache_port.ar_ready;
      cache_aw_ready = cache_port.aw_ready;
      cache_w_ready = cache_port.w_ready;
      cache_r_valid = cache_port.r_valid && rst_n;
      cache_r = cache_port.r;
      cache_b_valid = cache_port.b_valid && rst_n;
      cache_b = cache_port.b;
      tree_ar_ready = tree_port.ar_ready;
      tree_aw_ready = tree_port.aw_ready;
      tree_w_ready = tree_port.w_ready;
      tree_r_valid = tree_port.r_valid && rst_n;
      tree_r = tree_port.r;
      tree_b_valid = tree_port.b_valid && rst_n;
      tree_b = tree_port.b;
      foreach (clients[c]) begin
        client_valid[c] = clients[c].valid && rst_n;
        client_req[c]   = clients[c].req;
      end
      model_ready = nodes.ready && rst_n;
      model_rsp_valid = nodes.rsp_valid && rst_n;
      model_rsp = nodes.rsp;
    end
    #1;
    if (memory != null && rst_n) begin
      if (cache_ar_valid && cache_ar_ready) cache_port.on_ar(cache_ar);
      if (cache_aw_valid && cache_aw_ready) cache_port.on_aw(cache_aw);
      if (cache_w_valid && cache_w_ready) cache_port.on_w(cache_w);
      if (tree_ar_valid && tree_ar_ready) tree_port.on_ar(tree_ar);
      if (tree_aw_valid && tree_aw_ready) tree_port.on_aw(tree_aw);
      if (tree_w_valid && tree_w_ready) tree_port.on_w(tree_w);
      foreach (clients[c]) begin
        if (rsp_valid[slot_of(c)]) clients[c].on_response(rsp[slot_of(c)]);
        if (req_valid[slot_of(c)] && req_ready[slot_of(c)]) clients[c].on_accept();
      end
      if (NODE_MODEL && node_req_valid && node_req_ready) nodes.on_request(node_req);
      if (tree_fault_valid) faults.push_back(tree_fault);
      if (cache_fault_valid) begin
        memory.fail($sformatf(
                    "cache fault %s at %h", cache_fault.fault_type.name(), cache_fault.addr));
      end
      verify_walks += int'(cache_tree_verify_valid && tree_cache_verify_ready);
      update_walks += int'(cache_tree_update_valid && tree_cache_update_ready);
      node_updates += int'(cache_tree_update_valid && tree_cache_update_ready
                           && cache_tree_update_level != '0);
      concurrent_cycles += int'($countones(~u_tree.slot_idle) > 2);
      node_hits += int'(node_rsp_valid && !node_rsp.miss);
      if ($countones(~u_tree.slot_idle) > most_walks) most_walks = $countones(~u_tree.slot_idle);
      if (watch_evict && evict_busy() > evict_peak) evict_peak = evict_busy();
    end
  end

  // Helpers

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit clients_done();
    foreach (clients[c]) begin
      if (!clients[c].done()) return 0;
    end
    return 1;
  endfunction

  task automatic wait_for_idle(string what);
    int unsigned waited;
    int unsigned quiet_cycles;
    waited = 0;
    quiet_cycles = 0;
    while (quiet_cycles < 20) begin
      @(negedge clk);
      #2;
      waited++;
      quiet_cycles = (clients_done() && cache_idle && !tree_busy && nodes.quiet() && cache_port.quiet()
                      && tree_port.quiet()) ? quiet_cycles + 1 : 0;
      if (waited > WAIT_LIMIT) begin
        memory.fail($sformatf("%s: never went idle", what));
        return;
      end
    end
  endtask

  task automatic report(string group);
    if (faults.size() != 0) begin
      memory.fail($sformatf(
                  "%s: %0d faults not expected, first %s level %0d at %h",
                  group,
                  faults.size(),
                  faults[0].fault_type.name(),
                  faults[0].level,
                  faults[0].addr
                  ));
      faults.delete();
    end
    if (memory.errors == group_errors) begin
      $display("PASS %s", group);
    end else begin
      $display("FAIL %s (%0d errors)", group, memory.errors - group_errors);
      failed_groups++;
    end
    group_errors = memory.errors;
  endtask

  task automatic expect_fault(string what, fault_type_e fault_type, int unsigned level,
                              line_addr_t line, bit fatal);
    if (faults.size() == 0) begin
      memory.fail($sformatf("%s: no %s fault", what, fault_type.name()));
      return;
    end
    if (faults[0].fault_type != fault_type || faults[0].level != TREE_LEVEL_W'(level)
        || faults[0].addr != {line, LINE_OFFSET_W'(0)} || faults[0].fatal != fatal) begin
      memory.fail($sformatf(
                  "%s: fault %s level %0d at %h fatal %0d, expected %s level %0d at %h",
                  what,
                  faults[0].fault_type.name(),
                  faults[0].level,
                  faults[0].addr,
                  faults[0].fatal,
                  fault_type.name(),
                  level,
                  {
                    line, LINE_OFFSET_W'(0)
                  }
                  ));
    end
    void'(faults.pop_front());
  endtask

  // Reads of one word of each line, expected from the written contents
  task automatic read_line(int unsigned client, line_addr_t line, expect_e outcome);
    for (int w = 0; w < BEATS_PER_LINE; w++) begin
      clients[client].push(META_OP_READ, line, BEAT_W'(w), expected_word(line, BEAT_W'(w)),
                           outcome);
    end
  endtask

  task automatic write_line(int unsigned client, line_addr_t line);
    for (int w = 0; w < BEATS_PER_LINE; w++) begin
      set_word(line, BEAT_W'(w), random_word());
      clients[client].push(META_OP_WRITE, line, BEAT_W'(w), expected_word(line, BEAT_W'(w)),
                           EXPECT_DATA);
    end
    written[line] = 1;
  endtask

  // Sweep blocks sit in the upper half of the region, which no test writes, and every sweep of a
  // set takes the next SWEEP_LINES of them so that each one misses
  function automatic line_addr_t sweep_line(line_addr_t line, int unsigned k);
    longint unsigned offset;
    longint unsigned blocks;
    offset = longint'((line + SETS - map.ctr_base % SETS) % SETS);
    blocks = map.pages() / 2 / longint'(SETS);
    return map.ctr_line(map.pages() / 2 + offset + longint'(SETS) * (longint'(k) % blocks));
  endfunction

  // The dirty lines of a set stay on chip while a clean way is there to take, so the sweep queues
  // all its misses at once. Those in flight own the clean ways, and the dirty lines must leave.
  task automatic queue_sweep(int unsigned client, line_addr_t line, expect_e outcome);
    int unsigned set;
    int unsigned round;
    set = int'(line % SETS);
    round = sweep_rounds.exists(set) ? sweep_rounds[set] : 0;
    sweep_rounds[set] = round + 1;
    for (int unsigned k = 0; k < SWEEP_LINES; k++) begin
      line_addr_t fresh;
      fresh = sweep_line(line, round * SWEEP_LINES + k);
      clients[client].push(META_OP_READ, fresh, 2'd0, expected_word(fresh, 2'd0), outcome);
    end
  endtask

  // Slow node reads keep the first fills in flight until the last miss has taken its way
  task automatic sweep_set(line_addr_t line);
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned outstanding;
    latency_min = tree_port.latency_min;
    latency_max = tree_port.latency_max;
    outstanding = clients[0].max_outstanding;
    tree_port.latency_min = SWEEP_LATENCY_MIN;
    tree_port.latency_max = SWEEP_LATENCY_MAX;
    clients[0].max_outstanding = SWEEP_LINES;

    queue_sweep(0, line, EXPECT_DATA);
    wait_for_idle("sweep");

    tree_port.latency_min = latency_min;
    tree_port.latency_max = latency_max;
    clients[0].max_outstanding = outstanding;
  endtask

  // Nodes of a page's path on levels 1 to upto leave the chip. The cache under test loses them
  // to fresh counter blocks of their sets.
  task automatic drop_levels(longint unsigned page, int unsigned upto);
    for (int unsigned k = 1; k <= upto && k < map.depth; k++) begin
      if (NODE_MODEL) nodes.evict(map.node_line(k, page >> (3 * k)));
      else sweep_set(map.node_line(k, page >> (3 * k)));
    end
  endtask

  // Engine reads and writes of the lines of one path since a mark
  function automatic int unsigned count_lines(line_addr_t lines[$], int unsigned from,
                                              line_addr_t line);
    int unsigned count;
    count = 0;
    for (int unsigned i = from; i < lines.size(); i++) count += int'(lines[i] == line);
    return count;
  endfunction

  // The cache under test holds no dirty line once every set has been swept often enough for
  // dirty nodes to climb to the root, one level a pass
  function automatic bit cache_dirty();
    return |(u_cache.u_lookup.dirty_q & u_cache.u_lookup.valid_q);
  endfunction

  task automatic drain_tree(string what);
    for (int unsigned pass = 0; pass <= map.depth && cache_dirty(); pass++) begin
      for (int unsigned set = 0; set < SETS; set++) begin
        sweep_set(map.ctr_base + line_addr_t'(set));
      end
    end
    if (cache_dirty()) memory.fail($sformatf("%s: dirty lines left after draining", what));
  endtask

  // Newest version of a node: the node model's copy if it holds one, else memory
  function automatic line_data_t newest(int unsigned level, longint unsigned node,
                                        output bit dirty);
    line_addr_t line;
    line  = map.node_line(level, node);
    dirty = 0;
    if (NODE_MODEL && level != 0 && nodes.lines.exists(line)) begin
      dirty = nodes.dirty.exists(line);
      return nodes.lines[line];
    end
    return memory.store.get(line);
  endfunction

  // Every written counter block has left the chip. Its memory copy must hold the written
  // contents, and the newest version of every counter block and node below a written entry must
  // match the entry that the newest version of its parent (or the root) holds for it. A dirty
  // node of the node model is newer than its parent's entry, so only its contents count.
  task automatic check_tree(string what);
    line_data_t levels[TREE_DEPTH_MAX][longint unsigned];
    tag_t root[TREE_ARITY];
    int unsigned compared;
    drain_tree(what);
    reference.blocks.delete();
    foreach (written[line]) begin
      line_data_t data;
      data = contents[line];
      reference.blocks[64'(line-map.ctr_base)] = data;
    end
    reference.build(levels, root);
    compared = 0;
    for (int unsigned k = 0; k < map.depth; k++) begin
      line_data_t level_nodes[longint unsigned];
      level_nodes = levels[k];
      foreach (level_nodes[node]) begin
        line_data_t data;
        line_data_t parent;
        bit dirty;
        bit parent_dirty;
        tag_t held;
        tag_t expected;
        int unsigned slot;
        data = newest(k, node, dirty);
        if (k == 0 && data != level_nodes[node]) begin
          memory.fail($sformatf(
                      "%s: counter block %0d in memory is %h, expected %h",
                      what,
                      node,
                      data,
                      level_nodes[node]
                      ));
        end
        if (dirty) continue;
        compared++;
        slot = int'(node & 7);
        if (k + 1 == map.depth) begin
          held = u_tree.root_q[slot];
        end else begin
          parent = newest(k + 1, node >> 3, parent_dirty);
          held   = parent[slot/2][64*(slot%2)+:64];
        end
        expected = entry_of(reference.tag_of(k, node, data));
        if (held != expected) begin
          memory.fail($sformatf(
                      "%s: level %0d node %0d has entry %h in its parent, expected %h",
                      what,
                      k,
                      node,
                      held,
                      expected
                      ));
        end
      end
    end
    if (!NODE_MODEL) begin
      for (int e = 0; e < TREE_ARITY; e++) begin
        if (u_tree.root_q[e] != root[e]) begin
          memory.fail($sformatf(
                      "%s: root entry %0d is %h, expected %h", what, e, u_tree.root_q[e], root[e]));
        end
      end
    end
    if (compared == 0) memory.fail($sformatf("%s: nothing to compare", what));
  endtask

  task automatic start(int unsigned region_log2, logic [AXI_ADDR_W-1:0] meta_base);
    @(negedge clk);
    rst_n = 1'b0;
    foreach (clients[c]) clients[c].forget();
    nodes.forget();
    memory.engine_written.delete();
    cache_port.forget();
    tree_port.forget();
    faults.delete();
    memory.writes_in_flight.delete();
    contents.delete();
    written.delete();
    sweep_rounds.delete();
    map = new(region_log2, meta_base);
    cfg = map.cfg();
    mac_key = {$urandom(), $urandom(), $urandom(), $urandom()};
    reference = new(map, mac_key);
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
    @(negedge clk);
    key_load = 1'b1;
    @(negedge clk);
    key_load = 1'b0;
    while (!key_ready) @(negedge clk);
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  // Tests

  task automatic run_depth(int unsigned region_log2, logic [AXI_ADDR_W-1:0] meta_base);
    string name;
    longint unsigned page;
    longint unsigned sibling;
    line_addr_t line;
    line_addr_t path[TREE_DEPTH_MAX];
    line_data_t saved;
    int unsigned reads_before;

    start(region_log2, meta_base);
    name = $sformatf("depth %0d", map.depth);
    page = longint'($urandom_range(1000, 8)) * 8 + 3;
    sibling = page ^ 1;
    line = map.ctr_line(page);
    for (int unsigned k = 0; k < map.depth; k++) path[k] = map.node_line(k, page >> (3 * k));

    // A zero root hides whatever memory holds below it
    reads_before = tree_port.reads_done;
    for (int c = 0; c < WALKS; c++) begin
      read_line(c % CLIENTS, map.ctr_line(page + longint'(c) * 8 + 16), EXPECT_DATA);
    end
    wait_for_idle(name);
    if (tree_port.reads_done - reads_before < 4 * map.depth) begin
      memory.fail($sformatf(
                  "%s: %0d node reads for four walks", name, tree_port.reads_done - reads_before));
    end
    report($sformatf("%s: verify walks from a zero root", name));

    // A dirty counter block leaves through an update walk that writes every ancestor, since none
    // is on chip yet
    write_line(0, line);
    wait_for_idle(name);
    sweep_set(line);
    check_tree(name);
    report($sformatf("%s: update walk, ancestors off chip", name));

    // The block comes back through a verify walk over the new path
    read_line(1, line, EXPECT_DATA);
    wait_for_idle(name);
    report($sformatf("%s: verify walk of a written block", name));

    // A modified node at any level fails the walk with that level, and nothing is installed. The
    // levels up to the modified one are dropped from the chip, so that the walk reads them. No
    // node is dirty yet, so the node model can drop every level.
    for (int unsigned k = 0; k < map.depth; k++) begin
      sweep_set(line);
      drop_levels(page, k);
      saved = memory.store.get(path[k]);
      memory.store.put(path[k], saved ^ (line_data_t'(1) << $urandom_range(LINE_W - 1, 0)));
      read_line(2, line, EXPECT_ERROR);
      wait_for_idle(name);
      expect_fault($sformatf("%s: tamper at level %0d", name, k), FAULT_TREE_VERIFY, k, path[k],
                   1'b0);
      memory.store.put(path[k], saved);
      read_line(1, line, EXPECT_DATA);
      wait_for_idle(name);
    end
    report($sformatf("%s: tampered node at every level", name));

    // A read error on a walk fetch fails the walk as a metadata read error
    begin
      int unsigned k;
      k = $urandom_range(map.depth - 1, 0);
      sweep_set(line);
      drop_levels(page, k);
      memory.read_error[path[k]] = 1;
      read_line(0, line, EXPECT_ERROR);
      wait_for_idle(name);
      expect_fault($sformatf("%s: read error at level %0d", name, k), FAULT_META_READ, k, path[k],
                   1'b0);
      read_line(0, line, EXPECT_DATA);
      wait_for_idle(name);
    end
    report($sformatf("%s: read error on a walk fetch", name));

    // Its sibling has a zero entry in a written node and reads as zero
    read_line(2, map.ctr_line(sibling), EXPECT_DATA);
    wait_for_idle(name);
    report($sformatf("%s: zero entry in a written node", name));

    // A second update walk finds the level-1 node on chip and patches it
    write_line(2, map.ctr_line(sibling));
    wait_for_idle(name);
    sweep_set(map.ctr_line(sibling));
    sweep_set(line);
    check_tree(name);
    read_line(0, line, EXPECT_DATA);
    read_line(1, map.ctr_line(sibling), EXPECT_DATA);
    wait_for_idle(name);
    report($sformatf("%s: update walk into written nodes", name));

    // Random reads and writes from four clients on their own pages, then a drain
    begin
      longint unsigned pool[CLIENTS][$];
      bit taken[longint unsigned];
      for (int unsigned n = 0; n < RANDOM_PAGES; n++) begin
        longint unsigned random_page;
        // A third of the pages share nodes, the rest are spread over the lower half
        random_page = (n % 3 == 0) ? (page & ~64'd7) + 64'(n % 8) + 64'd64
            : longint'($urandom_range(int'(map.pages() / 2 - 1), 0));
        if (taken.exists(random_page)) continue;
        taken[random_page] = 1;
        pool[n%CLIENTS].push_back(random_page);
      end
      foreach (clients[c]) begin
        clients[c].max_outstanding = $urandom_range(8, 1);
      end
      tree_port.latency_max = 120;
      for (int unsigned r = 0; r < RANDOM_REQUESTS; r++) begin
        int unsigned c;
        line_addr_t  random_line;
        c = $urandom_range(CLIENTS - 1, 0);
        random_line = map.ctr_line(pool[c][$urandom_range(pool[c].size()-1, 0)]);
        if (chance(30)) begin
          logic [BEAT_W-1:0] word;
          word = BEAT_W'($urandom_range(BEATS_PER_LINE - 1, 0));
          set_word(random_line, word, random_word());
          written[random_line] = 1;
          clients[c].push(META_OP_WRITE, random_line, word, expected_word(random_line, word),
                          EXPECT_DATA);
        end else begin
          logic [BEAT_W-1:0] word;
          word = BEAT_W'($urandom_range(BEATS_PER_LINE - 1, 0));
          clients[c].push(META_OP_READ, random_line, word, expected_word(random_line, word),
                          EXPECT_DATA);
        end
        if (r % 64 == 63) wait_cycles($urandom_range(200, 0));
      end
      wait_for_idle(name);

      // Dirty blocks of one set, written faster than slow update walks can take them, queue up
      // in the eviction buffer
      begin
        longint unsigned base;
        base = longint'($urandom_range(int'(map.pages() / 4), 0)) & ~longint'(SETS - 1);
        tree_port.latency_min = 100;
        tree_port.latency_max = 200;
        for (int unsigned k = 0; k < 24; k++) begin
          line_addr_t burst_line;
          burst_line = map.ctr_line(base + longint'(SETS) * longint'(k));
          set_word(burst_line, 2'd1, random_word());
          written[burst_line] = 1;
          clients[k%CLIENTS].push(META_OP_WRITE, burst_line, 2'd1, expected_word(burst_line, 2'd1),
                                  EXPECT_DATA);
        end
        wait_for_idle(name);
        tree_port.latency_min = 4;
      end
      tree_port.latency_max = 40;
      foreach (clients[c]) begin
        clients[c].max_outstanding = 8;
      end

      for (int unsigned set = 0; set < SETS; set++) begin
        sweep_set(map.ctr_base + line_addr_t'(set));
      end
      check_tree(name);

      // Sweeps of three sets full of dirty blocks, queued together, push out twelve dirty lines
      // at once and fill the eviction buffer past half. The drain before leaves no dirty line
      // whose update walk could push one of the twelve out early.
      begin
        longint unsigned base;
        int unsigned held;
        base = longint'($urandom_range(int'(map.pages() / 4), 0)) & ~longint'(SETS - 1);
        for (int unsigned s = 0; s < BURST_SETS; s++) begin
          for (int unsigned w = 0; w < META_WAYS; w++) begin
            write_line(s, map.ctr_line(base + longint'(s) + longint'(SETS) * longint'(w)));
          end
        end
        wait_for_idle(name);

        held = 0;
        for (int unsigned s = 0; s < BURST_SETS; s++) begin
          for (int unsigned w = 0; w < META_WAYS; w++) begin
            bit dirty;
            line_data_t data;
            if (u_cache.u_tb_meta_view.get_line(
                    map.ctr_line(base + longint'(s) + longint'(SETS) * longint'(w)), dirty, data
                ) && dirty) begin
              held++;
            end
          end
        end

        tree_port.latency_min = SWEEP_LATENCY_MIN;
        tree_port.latency_max = SWEEP_LATENCY_MAX;
        evict_peak = 0;
        watch_evict = 1;
        for (int unsigned s = 0; s < BURST_SETS; s++) begin
          queue_sweep(s, map.ctr_line(base + longint'(s)), EXPECT_DATA);
        end
        wait_for_idle(name);
        watch_evict = 0;
        tree_port.latency_min = 4;
        tree_port.latency_max = 40;
        $display("%s: %0d dirty blocks in %0d sets swept, up to %0d of %0d eviction entries busy",
                 name, held, BURST_SETS, evict_peak, NUM_EVICT_ENTRIES);
        if (evict_peak <= NUM_EVICT_ENTRIES / 2) begin
          memory.fail($sformatf(
                      "%s: %0d dirty blocks in %0d sets swept, only %0d eviction entries busy",
                      name,
                      held,
                      BURST_SETS,
                      evict_peak
                      ));
        end
      end
      check_tree(name);
    end
    report($sformatf("%s: random traffic and drain", name));
  endtask

  // Nodes on chip: verify walks stop at the lowest ancestor on chip and insert what they verified,
  // and update walks rebuild only the levels below it and patch it
  task automatic run_node_cache(int unsigned region_log2, logic [AXI_ADDR_W-1:0] meta_base);
    string name;
    longint unsigned page;
    line_addr_t line;
    line_addr_t path[TREE_DEPTH_MAX];
    int unsigned reads_from;
    int unsigned writes_from;
    int unsigned inserts_from;
    int unsigned patches_from;
    line_data_t saved;

    start(region_log2, meta_base);
    name = $sformatf("node cache, depth %0d", map.depth);
    page = longint'($urandom_range(int'(map.pages() / 2 - 1), 0));
    line = map.ctr_line(page);
    for (int unsigned k = 0; k < map.depth; k++) path[k] = map.node_line(k, page >> (3 * k));

    // The first update walk finds every ancestor off chip, writes it and puts it on chip
    write_line(0, line);
    wait_for_idle(name);
    writes_from = tree_port.write_lines.size();
    sweep_set(line);
    for (int unsigned k = 1; k < map.depth; k++) begin
      if (count_lines(tree_port.write_lines, writes_from, path[k]) != 1) begin
        memory.fail($sformatf(
                    "%s: level %0d written %0d times by one update walk",
                    name,
                    k,
                    count_lines(
                        tree_port.write_lines, writes_from, path[k]
                    )
                    ));
      end
      if (!nodes.holds(path[k])) memory.fail($sformatf("%s: level %0d not inserted", name, k));
    end
    nodes.check_clean(name);
    check_tree(name);
    report($sformatf("%s: update walk inserts the nodes it wrote", name));

    // A verify walk reads only the levels below the lowest ancestor on chip
    for (int unsigned k = 1; k <= map.depth; k++) begin
      sweep_set(line);
      drop_levels(page, k - 1);
      reads_from   = tree_port.read_lines.size();
      inserts_from = nodes.inserted_lines.size();
      read_line(k % CLIENTS, line, EXPECT_DATA);
      wait_for_idle(name);
      if (tree_port.read_lines.size() - reads_from != k) begin
        memory.fail($sformatf(
                    "%s: %0d reads with level %0d on chip, expected %0d",
                    name,
                    tree_port.read_lines.size() - reads_from,
                    k,
                    k
                    ));
      end
      for (int unsigned j = 0; j < k; j++) begin
        if (count_lines(tree_port.read_lines, reads_from, path[j]) != 1) begin
          memory.fail($sformatf("%s: level %0d not read once with level %0d on chip", name, j, k));
        end
      end
      if (nodes.inserted_lines.size() - inserts_from != k - 1) begin
        memory.fail($sformatf(
                    "%s: %0d nodes inserted by a walk that read %0d",
                    name,
                    nodes.inserted_lines.size() - inserts_from,
                    k - 1
                    ));
      end
    end
    report($sformatf("%s: verify walks stop at the lowest ancestor on chip", name));

    // A sibling below a node on chip has a zero entry there, so its levels are never inserted
    for (int unsigned k = 1; k < map.depth; k++) begin
      longint unsigned sibling;
      sibling = page ^ (64'd1 << (3 * (k - 1)));
      reads_from = tree_port.read_lines.size();
      inserts_from = nodes.inserted_lines.size();
      read_line(0, map.ctr_line(sibling), EXPECT_DATA);
      wait_for_idle(name);
      if (tree_port.read_lines.size() - reads_from != k) begin
        memory.fail($sformatf(
                    "%s: sibling below level %0d read %0d lines",
                    name,
                    k,
                    tree_port.read_lines.size() - reads_from
                    ));
      end
      if (nodes.inserted_lines.size() != inserts_from) begin
        memory.fail($sformatf("%s: node below a zero entry inserted", name));
      end
    end
    report($sformatf("%s: zero entry below a node on chip", name));

    // A changed memory copy of a node on chip goes unseen, and is found once the node has left
    begin
      int unsigned k;
      k = $urandom_range(map.depth - 1, 1);
      sweep_set(line);
      drop_levels(page, k - 1);
      saved = memory.store.get(path[k]);
      memory.store.put(path[k], saved ^ (line_data_t'(1) << $urandom_range(LINE_W - 1, 0)));
      reads_from = tree_port.read_lines.size();
      read_line(1, line, EXPECT_DATA);
      wait_for_idle(name);
      if (count_lines(tree_port.read_lines, reads_from, path[k]) != 0) begin
        memory.fail($sformatf("%s: level %0d read while on chip", name, k));
      end
      sweep_set(line);
      drop_levels(page, k);
      read_line(2, line, EXPECT_ERROR);
      wait_for_idle(name);
      expect_fault($sformatf("%s: changed level %0d after leaving the chip", name, k),
                   FAULT_TREE_VERIFY, k, path[k], 1'b0);
      memory.store.put(path[k], saved);
    end
    report($sformatf("%s: node on chip trusted until it leaves", name));

    // An update walk reads and rebuilds the levels below the lowest ancestor on chip, writes them,
    // patches that ancestor and puts the rebuilt levels on chip. With level 1 on chip it costs one
    // patch and no node read or write.
    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned anchor;
      int unsigned node_writes;
      // The patched anchor stays dirty in the node model, so the deeper anchor goes first
      anchor = (round == 0) ? $urandom_range(map.depth, 2) : 1;
      sweep_set(line);
      write_line(1, line);
      wait_for_idle(name);
      for (int unsigned k = 1; k < anchor; k++) nodes.evict(path[k]);
      if (anchor < map.depth && !nodes.holds(path[anchor])) begin
        memory.fail($sformatf("%s: level %0d not on chip before the update walk", name, anchor));
      end
      reads_from   = tree_port.read_lines.size();
      writes_from  = tree_port.write_lines.size();
      patches_from = nodes.patched_lines.size();
      sweep_set(line);
      node_writes = 0;
      for (int unsigned k = 1; k < map.depth; k++) begin
        int unsigned expected;
        expected = int'(k < anchor);
        node_writes += count_lines(tree_port.write_lines, writes_from, path[k]);
        if (count_lines(
                tree_port.write_lines, writes_from, path[k]
            ) != expected || count_lines(
                tree_port.read_lines, reads_from, path[k]
            ) != expected) begin
          memory.fail($sformatf(
                      "%s: level %0d below an anchor at %0d read %0d and written %0d times",
                      name,
                      k,
                      anchor,
                      count_lines(
                          tree_port.read_lines, reads_from, path[k]
                      ),
                      count_lines(
                          tree_port.write_lines, writes_from, path[k]
                      )
                      ));
        end
        if (k < anchor && !nodes.holds(path[k])) begin
          memory.fail($sformatf("%s: rebuilt level %0d not on chip", name, k));
        end
      end
      if (nodes.patched_lines.size() - patches_from != int'(anchor < map.depth)
          || (anchor < map.depth && count_lines(
              nodes.patched_lines, patches_from, path[anchor]
          ) != 1)) begin
        memory.fail($sformatf(
                    "%s: %0d patches with the anchor at level %0d",
                    name,
                    nodes.patched_lines.size() - patches_from,
                    anchor
                    ));
      end
      if (anchor < map.depth && !nodes.dirty.exists(path[anchor])) begin
        memory.fail($sformatf("%s: patched level %0d is not dirty", name, anchor));
      end
      if (anchor == 1 && node_writes != 0) begin
        memory.fail($sformatf("%s: %0d node writes with level 1 on chip", name, node_writes));
      end
      nodes.check_clean(name);
      check_tree(name);
      read_line(2, line, EXPECT_DATA);
      wait_for_idle(name);
    end
    report($sformatf("%s: update walks stop at the lowest ancestor on chip", name));

    // Random traffic while nodes leave the chip at random, probes miss on any word and inserts
    // are refused. Each client keeps to its own pages, because the cache orders requests only
    // within a client.
    begin
      longint unsigned pool[CLIENTS][$];
      bit taken[longint unsigned];
      nodes.drop_percent = 10;
      nodes.probe_miss_percent = 10;
      nodes.insert_drop_percent = 20;
      nodes.latency_max = 20;
      nodes.ready_percent = 70;
      for (int unsigned n = 0; n < 24; n++) begin
        longint unsigned random_page;
        random_page = (n % 2 == 0) ? (page & ~64'd63) + 64'($urandom_range(63, 0)) :
            longint'($urandom_range(int'(map.pages() / 2 - 1), 0));
        if (taken.exists(random_page)) continue;
        taken[random_page] = 1;
        pool[n%CLIENTS].push_back(random_page);
      end
      foreach (clients[c]) clients[c].max_outstanding = $urandom_range(8, 1);
      for (int unsigned r = 0; r < RANDOM_REQUESTS / 2; r++) begin
        int unsigned c;
        line_addr_t random_line;
        logic [BEAT_W-1:0] word;
        c = $urandom_range(CLIENTS - 1, 0);
        random_line = map.ctr_line(pool[c][$urandom_range(pool[c].size()-1, 0)]);
        word = BEAT_W'($urandom_range(BEATS_PER_LINE - 1, 0));
        if (chance(30)) begin
          set_word(random_line, word, random_word());
          written[random_line] = 1;
          clients[c].push(META_OP_WRITE, random_line, word, expected_word(random_line, word),
                          EXPECT_DATA);
        end else begin
          clients[c].push(META_OP_READ, random_line, word, expected_word(random_line, word),
                          EXPECT_DATA);
        end
        if (r % 64 == 63) wait_cycles($urandom_range(200, 0));
      end
      wait_for_idle(name);
      foreach (clients[c]) clients[c].max_outstanding = 8;
      for (int unsigned set = 0; set < SETS; set++) begin
        sweep_set(map.ctr_base + line_addr_t'(set));
      end
      nodes.check_clean(name);
      check_tree(name);
      nodes.drop_percent = 0;
      nodes.probe_miss_percent = 0;
      nodes.insert_drop_percent = 0;
      nodes.latency_max = 6;
      nodes.ready_percent = 100;
    end
    report($sformatf("%s: random traffic with nodes dropped", name));
  endtask

  // Update walks that meet a bad ancestor or a failed write-back are fatal
  task automatic run_update_faults();
    longint unsigned page;
    line_addr_t line;
    line_addr_t parent;
    line_data_t saved;
    line_data_t kept;
    int unsigned writes_before;
    int unsigned cache_writes_before;

    // The parent must leave the chip without taking the dirty block with it, so the two sit in
    // different sets
    start(26, 40'h10_0000_0000);
    do begin
      page   = longint'($urandom_range(500, 8)) * 8;
      line   = map.ctr_line(page);
      parent = map.node_line(1, page >> 3);
    end while (line % SETS == parent % SETS);

    write_line(0, line);
    wait_for_idle("update faults");
    sweep_set(line);
    write_line(1, line);
    wait_for_idle("update faults");
    saved = memory.store.get(parent);
    memory.store.put(parent, saved ^ (line_data_t'(1) << 77));
    drop_levels(page, 1);
    kept = memory.store.get(line);
    sweep_set(line);
    expect_fault("update walk over a modified parent", FAULT_TREE_UPDATE, 1, parent, 1'b1);
    if (memory.store.get(line) != kept) memory.fail("block of a failed update walk written back");
    report("update walk over a modified parent");

    start(26, 40'h10_0000_0000);
    write_line(0, line);
    wait_for_idle("update faults");
    sweep_set(line);
    write_line(1, line);
    wait_for_idle("update faults");
    memory.read_error[parent] = 1;
    drop_levels(page, 1);
    kept = memory.store.get(line);
    sweep_set(line);
    expect_fault("read error in an update walk", FAULT_TREE_UPDATE, 1, parent, 1'b1);
    if (memory.store.get(line) != kept) memory.fail("block of a failed update walk written back");
    report("read error in an update walk");

    start(26, 40'h10_0000_0000);
    write_line(0, line);
    wait_for_idle("update faults");
    memory.write_error[map.node_line(2, page>>6)] = 1;
    sweep_set(line);
    expect_fault("failed write-back of an ancestor", FAULT_META_WRITE, 2, map.node_line(2, page >> 6
                 ), 1'b1);
    report("failed write-back of an ancestor");

    // Zeroization ends the walks in flight with an answer to every request and no fault
    start(26, 40'h10_0000_0000);
    for (int c = 0; c < WALKS; c++) begin
      read_line(c % CLIENTS, map.ctr_line(page + 64 * longint'(c)), EXPECT_ANY);
    end
    wait_cycles($urandom_range(40, 5));
    @(negedge clk);
    zeroize  = 1'b1;
    cfg.fail = 1'b1;
    @(negedge clk);
    zeroize = 1'b0;
    wait_for_idle("zeroize");
    for (int e = 0; e < TREE_ARITY; e++) begin
      if (u_tree.root_q[e] != '0) memory.fail("zeroize left a root entry");
    end
    report("zeroize during walks");

    // The fail state in the middle of an update walk: no more node writes, and the block is
    // dropped instead of written back
    start(26, 40'h10_0000_0000);
    write_line(0, line);
    wait_for_idle("fail during update walk");
    kept = memory.store.get(line);
    tree_port.latency_min = 60;
    tree_port.latency_max = 80;
    queue_sweep(0, line, EXPECT_ANY);
    begin
      int unsigned waited;
      waited = 0;
      while (!(tree_aw_valid && |u_tree.slot_update) && waited < WAIT_LIMIT) begin
        @(negedge clk);
        waited++;
      end
      if (waited == WAIT_LIMIT) memory.fail("update walk never reached its chain");
    end
    writes_before = tree_port.writes_done + tree_port.writes.size()
        + tree_port.responses.size() + 1;
    cache_writes_before = cache_port.writes_done + cache_port.writes.size()
        + cache_port.responses.size() + int'(cache_aw_valid);
    @(negedge clk);
    zeroize  = 1'b1;
    cfg.fail = 1'b1;
    @(negedge clk);
    zeroize = 1'b0;
    wait_for_idle("fail during update walk");
    if (tree_port.writes_done > writes_before) begin
      memory.fail($sformatf(
                  "%0d node writes after the fail state", tree_port.writes_done - writes_before));
    end
    if (memory.store.get(line) != kept) memory.fail("block of an aborted update walk written back");
    if (cache_port.writes_done > cache_writes_before) begin
      memory.fail($sformatf(
                  "%0d cache write-backs started in the fail state",
                  cache_port.writes_done - cache_writes_before
                  ));
    end
    tree_port.latency_min = 4;
    tree_port.latency_max = 40;
    report("fail state during an update walk");
  endtask

  initial begin
    memory = new();
    cache_port = new("cache", memory);
    tree_port = new("tree", memory);
    foreach (clients[c]) clients[c] = new(slot_of(c), memory);
    nodes = new(memory, tree_port);
    rst_n = 1'b0;
    flush = 1'b0;
    zeroize = 1'b0;
    key_load = 1'b0;
    mac_key = '0;
    cfg = '0;
    client_valid = '0;
    model_ready = 1'b0;
    model_rsp_valid = 1'b0;
    model_rsp = '0;
    failed_groups = 0;
    group_errors = 0;
    verify_walks = 0;
    update_walks = 0;
    node_updates = 0;
    concurrent_cycles = 0;
    node_hits = 0;
    most_walks = 0;
    watch_evict = 0;
    evict_peak = 0;
    if (model_self_test() != 0) begin
      $error("libcrypto model self test failed");
      failed_groups++;
    end

    run_depth(26, 40'h00_1000_0000);
    run_depth(34, 40'h80_0000_0000);
    if (NODE_MODEL) begin
      run_node_cache(27, 40'h10_0000_0000);
      run_node_cache(32, 40'h20_0000_0000);
    end
    run_update_faults();

    if (verify_walks == 0 || update_walks == 0 || (!NODE_MODEL && node_updates == 0)
        || concurrent_cycles == 0 || most_walks < WALKS || node_hits == 0 || (NODE_MODEL && (nodes.probe_hits == 0
        || nodes.patch_hits == 0 || nodes.inserts == 0 || nodes.insert_drops == 0
        || nodes.pins == 0))) begin
      memory.fail("a stimulus case was never reached");
    end
    report("stimulus coverage");

    $display("verify walks %0d, update walks %0d (%0d of nodes), node reads %0d, node writes %0d",
             verify_walks, update_walks, node_updates, tree_port.reads_done, tree_port.writes_done);
    $display("cycles with more than two walks running: %0d, most walks at once: %0d",
             concurrent_cycles, most_walks);
    $display("node probes %0d (%0d hits), inserts %0d (%0d refused), pins %0d, unpins %0d, %s %0d",
             nodes.probes, nodes.probe_hits, nodes.inserts, nodes.insert_drops, nodes.pins,
             nodes.unpins, "patches", nodes.patches);
    if (failed_groups == 0) begin
      $display("PASS tb_tree_engine");
    end else begin
      $display("FAIL tb_tree_engine: %0d groups failed", failed_groups);
    end
    $finish;
  end

endmodule
