// Integrity tree engine, which also holds the root. Every counter-block miss of the metadata
// cache is filled through a verify walk, and every dirty counter block or node leaves the
// eviction buffer only after an update walk has put its new entry into the lowest ancestor on
// chip (or the root). Walks of both kinds run side by side in the slots. The launcher gives each
// one exclusive claims on the nodes it reads or rebuilds, so no two walks ever read, rebuild or
// insert the same node, and the ancestor an update walk patches stays pinned in the cache.
module bm_tree_engine
  import bm_pkg::*;
  import bm_tree_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic ctrl_flush_i,
    input logic ctrl_zeroize_i,

    output logic   tree_ctrl_busy_o,
    output logic   tree_ctrl_fault_valid_o,
    output fault_t tree_ctrl_fault_o,

    // Generation port
    output logic          tree_mac_gen_valid_o,
    output mac_gen_beat_t tree_mac_gen_beat_o,
    input  logic          mac_tree_gen_ready_i,
    input  logic          mac_tree_gen_valid_i,
    input  mac_gen_rsp_t  mac_tree_gen_rsp_i,

    // Memory port
    output logic     tree_mem_ar_valid_o,
    output eng_cmd_t tree_mem_ar_o,
    input  logic     mem_tree_ar_ready_i,
    input  logic     mem_tree_r_valid_i,
    input  eng_r_t   mem_tree_r_i,
    output logic     tree_mem_aw_valid_o,
    output eng_cmd_t tree_mem_aw_o,
    input  logic     mem_tree_aw_ready_i,
    output logic     tree_mem_w_valid_o,
    output eng_w_t   tree_mem_w_o,
    input  logic     mem_tree_w_ready_i,
    input  logic     mem_tree_b_valid_i,
    input  eng_b_t   mem_tree_b_i,

    // Verify walks
    input  logic                         cache_tree_verify_valid_i,
    input  line_addr_t                   cache_tree_verify_line_i,
    input  logic       [TREE_MSHR_W-1:0] cache_tree_verify_mshr_i,
    output logic                         tree_cache_verify_ready_o,
    output logic                         tree_cache_fill_valid_o,
    output eng_r_t                       tree_cache_fill_o,
    input  logic                         cache_tree_fill_ready_i,

    // Update walks
    input  logic                           cache_tree_update_valid_i,
    input  line_addr_t                     cache_tree_update_line_i,
    input  tree_level_t                    cache_tree_update_level_i,
    input  logic        [TREE_ENTRY_W-1:0] cache_tree_update_entry_i,
    output logic                           tree_cache_update_ready_o,
    input  logic                           cache_tree_line_valid_i,
    input  logic        [  AXI_DATA_W-1:0] cache_tree_line_data_i,
    output logic                           tree_cache_update_done_o,
    output logic                           tree_cache_update_drop_o,
    output logic        [TREE_ENTRY_W-1:0] tree_cache_update_entry_o,
    output logic                           tree_cache_update_hold_o,
    output logic        [ WALK_SLOT_W-1:0] tree_cache_update_slot_o,
    input  logic        [  WALK_SLOTS-1:0] cache_tree_held_i,
    output logic        [  WALK_SLOTS-1:0] tree_cache_slot_release_o,
    input  logic                           cache_tree_evict_free_i,

    // Requests handed back while they wait, and the releases that retry them
    output logic                    tree_cache_verify_pass_o,
    output logic [ TREE_MSHR_W-1:0] tree_cache_verify_pass_mshr_o,
    output logic                    tree_cache_update_pass_o,
    output logic [TREE_ENTRY_W-1:0] tree_cache_update_pass_entry_o,
    output logic                    tree_cache_walk_release_o,

    // Waiting requests, and the ones the cache should offer first
    input  logic        [        NUM_MSHRS-1:0] cache_tree_verify_wait_i,
    input  line_addr_t  [        NUM_MSHRS-1:0] cache_tree_verify_wait_line_i,
    input  logic        [NUM_EVICT_ENTRIES-1:0] cache_tree_update_wait_i,
    input  line_addr_t  [NUM_EVICT_ENTRIES-1:0] cache_tree_update_wait_line_i,
    input  tree_level_t [NUM_EVICT_ENTRIES-1:0] cache_tree_update_wait_level_i,
    output logic                                tree_cache_verify_prefer_valid_o,
    output logic        [      TREE_MSHR_W-1:0] tree_cache_verify_prefer_mshr_o,
    output logic        [NUM_EVICT_ENTRIES-1:0] tree_cache_update_prefer_o,

    // Node probes, inserts, patches and unpins
    output logic      tree_cache_req_valid_o,
    output meta_req_t tree_cache_req_o,
    input  logic      cache_tree_req_ready_i,
    input  logic      cache_tree_rsp_valid_i,
    input  meta_rsp_t cache_tree_rsp_i
);

  // Unit clock gate

  logic clock_enable;
  logic clk_gated;

  bm_clock_gate u_clock_gate (
      .clk_i        (clk_i),
      .enable_i     (clock_enable),
      .test_enable_i(1'b0),
      .clk_o        (clk_gated)
  );

  // Root

  tree_entry_t [TREE_ARITY-1:0] root_q;
  logic [WALK_SLOTS-1:0] root_write;
  logic [WALK_SLOTS-1:0][ENTRY_POS_W-1:0] root_write_pos;
  tree_entry_t [WALK_SLOTS-1:0] root_write_entry;
  logic root_clear;

  assign root_clear = ctrl_flush_i || ctrl_zeroize_i;

  // Two slots never write one root entry at once, because both would have claimed its node
  for (genvar e = 0; e < TREE_ARITY; e++) begin : g_root
    logic write_here;
    tree_entry_t write_entry;

    always_comb begin
      write_here  = 1'b0;
      write_entry = '0;
      for (int s = 0; s < WALK_SLOTS; s++) begin
        if (root_write[s] && root_write_pos[s] == ENTRY_POS_W'(e)) begin
          write_here  = 1'b1;
          write_entry = root_write_entry[s];
        end
      end
    end

    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        root_q[e] <= '0;
      end else if (root_clear) begin
        root_q[e] <= '0;
      end else if (write_here) begin
        root_q[e] <= write_entry;
      end
    end
  end

  // Walk slots

  logic [WALK_SLOTS-1:0] slot_idle;
  logic [WALK_SLOTS-1:0] slot_update;
  logic [WALK_SLOTS-1:0] slot_pinned;
  logic [WALK_SLOTS-1:0] slot_start;
  walk_start_t start;
  line_addr_t start_line;
  logic [WALK_SLOTS-1:0] define_valid;
  node_index_t define_index[WALK_SLOTS];
  line_addr_t define_line[WALK_SLOTS];
  logic [WALK_SLOTS-1:0][ENTRY_POS_W-1:0] define_entry_pos;
  logic [WALK_SLOTS-1:0] define_read;
  logic [WALK_SLOTS-1:0] define_grant;
  logic [WALK_SLOTS-1:0] entry_write;
  logic [WALK_SLOTS-1:0][WALK_LEVEL_W-1:0] entry_write_level;
  tree_entry_t [WALK_SLOTS-1:0] entry_write_value;
  logic [WALK_SLOTS-1:0] release_slot;

  assign tree_cache_walk_release_o = |release_slot;
  logic [WALK_SLOTS-1:0] check_request;
  logic [WALK_SLOTS-1:0] check_grant;
  logic [WALK_SLOTS-1:0] in_check;
  logic [WALK_SLOTS-1:0] job_valid;
  logic [WALK_SLOTS-1:0] job_offer;
  line_job_t job[WALK_SLOTS];
  logic [WALK_SLOTS-1:0] job_grant;
  logic [WALK_SLOTS-1:0] job_done_slot;
  logic [WALK_SLOTS-1:0] report_valid;
  logic [WALK_SLOTS-1:0] report_drop;
  logic [WALK_SLOTS-1:0] report_hold;
  logic [WALK_SLOTS-1:0][TREE_ENTRY_W-1:0] report_entry;
  logic [WALK_SLOTS-1:0] report_grant;
  logic [WALK_SLOTS-1:0] fault_valid;
  fault_t fault[WALK_SLOTS];
  logic [WALK_SLOTS-1:0] node_req_valid;
  meta_req_t node_req[WALK_SLOTS];
  node_req_owner_t node_req_owner[WALK_SLOTS];
  logic [WALK_SLOTS-1:0] node_req_grant;
  logic [WALK_SLOTS-1:0] node_pending;
  node_req_owner_t owner_head;

  logic [NODE_BUFFERS-1:0] arrived;
  logic [NODE_BUFFERS-1:0] err;
  logic [NODE_BUFFERS-1:0] tag_valid;
  tag_t [NODE_BUFFERS-1:0] tag;
  tree_entry_t [NODE_BUFFERS-1:0] entry;
  line_addr_t [NODE_BUFFERS-1:0] line;

  logic define_ready;
  logic job_ready;
  logic write_room;
  logic job_done;
  logic [WALK_SLOT_W-1:0] job_done_owner;
  logic b_valid;
  node_index_t b_index;
  logic b_err;
  logic abort;
  logic buffers_busy;
  logic stream_busy;
  logic launch_busy;

  assign abort = ctrl_zeroize_i || cfg_i.fail;

  // Launcher and claims

  logic launch_req_valid;
  meta_req_t launch_req;
  node_req_owner_t launch_req_owner;
  logic launch_req_grant;
  logic launch_rsp_valid;
  logic [WALK_SLOTS-1:0] claim_valid;
  logic launch_attempt;
  line_addr_t [WALK_SLOTS-1:0] claim_page;
  tree_level_t [WALK_SLOTS-1:0] claim_low;
  tree_level_t [WALK_SLOTS-1:0] claim_high;

  bm_tree_launch u_launch (
      .clk_i                (clk_gated),
      .rst_ni               (rst_ni),
      .flush_i              (ctrl_flush_i),
      .abort_i              (abort),
      .cfg_i                (cfg_i),
      .verify_valid_i       (cache_tree_verify_valid_i),
      .verify_line_i        (cache_tree_verify_line_i),
      .verify_mshr_i        (cache_tree_verify_mshr_i),
      .verify_ready_o       (tree_cache_verify_ready_o),
      .update_valid_i       (cache_tree_update_valid_i),
      .update_line_i        (cache_tree_update_line_i),
      .update_level_i       (cache_tree_update_level_i),
      .update_entry_i       (cache_tree_update_entry_i),
      .update_ready_o       (tree_cache_update_ready_o),
      .evict_free_i         (cache_tree_evict_free_i),
      .verify_pass_o        (tree_cache_verify_pass_o),
      .verify_pass_mshr_o   (tree_cache_verify_pass_mshr_o),
      .update_pass_o        (tree_cache_update_pass_o),
      .update_pass_entry_o  (tree_cache_update_pass_entry_o),
      .verify_wait_i        (cache_tree_verify_wait_i),
      .verify_wait_line_i   (cache_tree_verify_wait_line_i),
      .update_wait_i        (cache_tree_update_wait_i),
      .update_wait_line_i   (cache_tree_update_wait_line_i),
      .update_wait_level_i  (cache_tree_update_wait_level_i),
      .verify_prefer_valid_o(tree_cache_verify_prefer_valid_o),
      .verify_prefer_mshr_o (tree_cache_verify_prefer_mshr_o),
      .update_prefer_o      (tree_cache_update_prefer_o),
      .attempt_o            (launch_attempt),
      .slot_idle_i          (slot_idle),
      .slot_release_i       (release_slot),
      .start_valid_o        (slot_start),
      .start_o              (start),
      .start_line_o         (start_line),
      .stream_busy_i        (stream_busy),
      .node_req_valid_o     (launch_req_valid),
      .node_req_o           (launch_req),
      .node_req_owner_o     (launch_req_owner),
      .node_req_grant_i     (launch_req_grant),
      .node_rsp_valid_i     (launch_rsp_valid),
      .node_rsp_owner_i     (owner_head),
      .node_rsp_i           (cache_tree_rsp_i),
      .claim_valid_o        (claim_valid),
      .claim_page_o         (claim_page),
      .claim_low_o          (claim_low),
      .claim_high_o         (claim_high),
      .busy_o               (launch_busy)
  );

  // The streamed line of an update walk goes to the buffer of its own level in its slot
  logic stream_define;
  node_index_t stream_index_q;
  logic [WALK_SLOT_W-1:0] start_slot;

  always_comb begin
    start_slot = '0;
    for (int s = WALK_SLOTS - 1; s >= 0; s--) begin
      if (slot_start[s]) start_slot = WALK_SLOT_W'(s);
    end
  end

  assign stream_define = (|slot_start) && start.update;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_index_q <= '0;
    end else if (stream_define) begin
      stream_index_q <= {start_slot, start.bottom[WALK_LEVEL_W-1:0]};
    end
  end

  node_index_t stream_index;
  assign stream_index = stream_define ? {start_slot, start.bottom[WALK_LEVEL_W-1:0]}
      : stream_index_q;

  // Shared resources go to the lowest slot that asks

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_grant
    logic lower_define;
    logic lower_job;
    logic lower_check;
    logic lower_report;
    if (s == 0) begin : g_first
      assign lower_define = 1'b0;
      assign lower_job = 1'b0;
      assign lower_check = 1'b0;
      assign lower_report = 1'b0;
    end else begin : g_other
      assign lower_define = |define_valid[s-1:0];
      assign lower_job = |job_offer[s-1:0];
      assign lower_check = |check_request[s-1:0];
      assign lower_report = |report_valid[s-1:0];
    end
    assign define_grant[s] = define_valid[s] && !lower_define;
    assign job_grant[s] = job_offer[s] && !lower_job;
    // One slot checks at a time, which keeps the fault output to one event a cycle
    assign check_grant[s] = check_request[s] && !lower_check && !(|in_check);
    assign report_grant[s] = report_valid[s] && !lower_report;
    assign job_done_slot[s] = job_done && (job_done_owner == WALK_SLOT_W'(s));
  end

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_walk
    bm_tree_walk #(
        .SLOT(s)
    ) u_slot (
        .clk_i              (clk_gated),
        .rst_ni             (rst_ni),
        .flush_i            (ctrl_flush_i),
        .abort_i            (abort),
        .cfg_i              (cfg_i),
        .start_valid_i      (slot_start[s]),
        .start_i            (start),
        .idle_o             (slot_idle[s]),
        .update_o           (slot_update[s]),
        .define_valid_o     (define_valid[s]),
        .define_index_o     (define_index[s]),
        .define_line_o      (define_line[s]),
        .define_entry_pos_o (define_entry_pos[s]),
        .define_read_o      (define_read[s]),
        .define_ready_i     (define_grant[s] && define_ready),
        .entry_write_o      (entry_write[s]),
        .entry_write_level_o(entry_write_level[s]),
        .entry_write_value_o(entry_write_value[s]),
        .release_o          (release_slot[s]),
        .arrived_i          (arrived[s*WALK_LEVELS+:WALK_LEVELS]),
        .err_i              (err[s*WALK_LEVELS+:WALK_LEVELS]),
        .tag_valid_i        (tag_valid[s*WALK_LEVELS+:WALK_LEVELS]),
        .tag_i              (tag[s*WALK_LEVELS+:WALK_LEVELS]),
        .entry_i            (entry[s*WALK_LEVELS+:WALK_LEVELS]),
        .line_i             (line[s*WALK_LEVELS+:WALK_LEVELS]),
        .node_req_valid_o   (node_req_valid[s]),
        .node_req_o         (node_req[s]),
        .node_req_owner_o   (node_req_owner[s]),
        .node_req_grant_i   (node_req_grant[s]),
        .node_pending_i     (node_pending[s]),
        .check_request_o    (check_request[s]),
        .check_grant_i      (check_grant[s]),
        .in_check_o         (in_check[s]),
        .root_i             (root_q),
        .root_write_o       (root_write[s]),
        .root_write_pos_o   (root_write_pos[s]),
        .root_write_entry_o (root_write_entry[s]),
        .job_valid_o        (job_valid[s]),
        .job_o              (job[s]),
        .job_ready_i        (job_grant[s] && job_ready),
        .job_done_i         (job_done_slot[s]),
        .b_valid_i          (b_valid),
        .b_err_i            (b_err),
        .b_index_i          (b_index),
        .report_valid_o     (report_valid[s]),
        .report_drop_o      (report_drop[s]),
        .report_hold_o      (report_hold[s]),
        .held_i             (cache_tree_held_i[s]),
        .report_entry_o     (report_entry[s]),
        .report_grant_i     (report_grant[s]),
        .pinned_o           (slot_pinned[s]),
        .fault_valid_o      (fault_valid[s]),
        .fault_o            (fault[s])
    );
  end

  // End of update walks, one a cycle

  logic [WALK_SLOT_W-1:0] report_slot;

  always_comb begin
    report_slot = '0;
    for (int s = WALK_SLOTS - 1; s >= 0; s--) begin
      if (report_valid[s]) report_slot = WALK_SLOT_W'(s);
    end
  end

  assign tree_cache_update_done_o  = |report_valid;
  assign tree_cache_update_drop_o  = (|report_valid) && report_drop[report_slot];
  assign tree_cache_update_entry_o = report_entry[report_slot];
  assign tree_cache_update_hold_o  = (|report_valid) && report_hold[report_slot];
  assign tree_cache_update_slot_o  = report_slot;
  assign tree_cache_slot_release_o = release_slot;

  // Node requests to the metadata cache. The line reader's insert beats go first and keep the
  // port for the four words of a node, then the launcher, then the lowest slot that asks.

  logic insert_valid;
  node_index_t insert_index;
  line_addr_t insert_line;
  logic [BEAT_W-1:0] insert_word;
  logic [AXI_DATA_W-1:0] insert_data;
  logic insert_ready;
  logic insert_active;
  logic insert_update;
  logic insert_push;
  logic insert_room;

  logic cache_req_valid_q;
  meta_req_t cache_req_q;
  logic cache_req_free;
  logic insert_fire;
  logic node_req_push;
  meta_req_t node_req_next;
  node_req_owner_t owner_next;

  logic owner_room;
  logic owner_valid;
  logic [$bits(node_req_owner_t)-1:0] owner_head_bits;
  logic [NODE_REQ_COUNT_W-1:0] owner_count;
  logic port_free;

  assign cache_req_free = !cache_req_valid_q || cache_tree_req_ready_i;
  assign port_free = cache_req_free && owner_room;
  assign insert_ready = port_free;
  assign insert_fire = insert_valid && insert_ready;
  assign launch_req_grant = launch_req_valid && !insert_active && port_free;

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_node_grant
    logic lower_node;
    if (s == 0) begin : g_first
      assign lower_node = 1'b0;
    end else begin : g_other
      assign lower_node = |node_req_valid[s-1:0];
    end
    assign node_req_grant[s] = node_req_valid[s] && !lower_node && !insert_active
        && !launch_req_valid && port_free;
  end

  assign node_req_push = insert_fire || launch_req_grant || (|node_req_grant);

  always_comb begin
    node_req_next = '{
        op: META_OP_INSERT,
        cls: META_CLASS_TREE,
        line_addr: insert_line,
        word: insert_word,
        wmask: insert_push ? 2'b01 : insert_update ? 2'b10 : 2'b11,
        wdata: insert_data,
        tag: META_TAG_W'(insert_index[$bits(node_index_t)-1-:WALK_SLOT_W])
    };
    owner_next = '{
        launcher: 1'b0,
        slot: insert_index[$bits(node_index_t)-1-:WALK_SLOT_W],
        kind: NODE_REQ_INSERT,
        level: insert_index[WALK_LEVEL_W-1:0]
    };
    if (!insert_valid) begin
      if (launch_req_valid) begin
        node_req_next = launch_req;
        owner_next = launch_req_owner;
      end else begin
        for (int s = WALK_SLOTS - 1; s >= 0; s--) begin
          if (node_req_valid[s]) begin
            node_req_next = node_req[s];
            owner_next = node_req_owner[s];
          end
        end
      end
    end
  end

  // The cache wants tags that are unique while open. The slot sits in the low bits, and a
  // sequence number above it, which wraps only after as many requests as the owner queue holds.
  localparam int unsigned SEQUENCE_W = META_TAG_W - WALK_SLOT_W;

  logic [SEQUENCE_W-1:0] sequence_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_req_valid_q <= 1'b0;
      sequence_q <= '0;
    end else if (node_req_push || cache_tree_req_ready_i) begin
      cache_req_valid_q <= node_req_push;
      if (node_req_push) begin
        sequence_q <= sequence_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (node_req_push) begin
      cache_req_q <= node_req_next;
      cache_req_q.tag <= {sequence_q, owner_next.slot};
    end
  end

  assign tree_cache_req_valid_o = cache_req_valid_q;
  assign tree_cache_req_o = cache_req_q;

  // Owners of the requests in flight, oldest first. A request takes its place when it enters the
  // output register, so every answer has one.
  bm_fifo #(
      .WIDTH($bits(node_req_owner_t)),
      .DEPTH(NODE_REQS)
  ) u_owners (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .push_valid_i(node_req_push),
      .push_data_i (owner_next),
      .push_ready_o(owner_room),
      .pop_valid_o (owner_valid),
      .pop_data_o  (owner_head_bits),
      .pop_ready_i (cache_tree_rsp_valid_i),
      .count_o     (owner_count)
  );

  assign owner_head = node_req_owner_t'(owner_head_bits);
  assign launch_rsp_valid = cache_tree_rsp_valid_i && owner_head.launcher;

  // An insert job starts only with room for its four words
  assign insert_room = (owner_count <= NODE_REQ_COUNT_W'(NODE_REQS - BEATS_PER_LINE - 1));

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_answer
    logic push_here;
    logic pop_here;
    logic [NODE_REQ_COUNT_W-1:0] pending_q;

    assign push_here = node_req_push && !owner_next.launcher
        && (owner_next.slot == WALK_SLOT_W'(s));
    assign pop_here = cache_tree_rsp_valid_i && !owner_head.launcher
        && (owner_head.slot == WALK_SLOT_W'(s));

    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= '0;
      end else if (push_here || pop_here) begin
        pending_q <= pending_q + NODE_REQ_COUNT_W'(push_here) - NODE_REQ_COUNT_W'(pop_here);
      end
    end

    assign node_pending[s] = (pending_q != '0);
    assign job_offer[s] = job_valid[s] && (job[s].kind != JOB_INSERT || insert_room)
        && (job[s].kind != JOB_WRITE || write_room);
  end

  // Buffer requests of the granted slot

  logic [WALK_SLOT_W-1:0] define_slot;
  logic [WALK_SLOT_W-1:0] job_slot;
  logic [WALK_SLOT_W-1:0] fault_slot;

  always_comb begin
    define_slot = '0;
    job_slot = '0;
    fault_slot = '0;
    for (int s = WALK_SLOTS - 1; s >= 0; s--) begin
      if (define_valid[s]) define_slot = WALK_SLOT_W'(s);
      if (job_offer[s]) job_slot = WALK_SLOT_W'(s);
      if (fault_valid[s]) fault_slot = WALK_SLOT_W'(s);
    end
  end

  bm_tree_buffers u_buffers (
      .clk_i                  (clk_gated),
      .rst_ni                 (rst_ni),
      .flush_i                (ctrl_flush_i),
      .abort_i                (abort),
      .define_valid_i         (|define_valid),
      .define_index_i         (define_index[define_slot]),
      .define_line_i          (define_line[define_slot]),
      .define_entry_pos_i     (define_entry_pos[define_slot]),
      .define_read_i          (define_read[define_slot]),
      .define_ready_o         (define_ready),
      .release_i              (release_slot),
      .entry_write_i          (entry_write),
      .entry_write_level_i    (entry_write_level),
      .entry_write_value_i    (entry_write_value),
      .stream_define_i        (stream_define),
      .stream_line_i          (start_line),
      .line_valid_i           (cache_tree_line_valid_i),
      .line_index_i           (stream_index),
      .line_data_i            (cache_tree_line_data_i),
      .arrived_o              (arrived),
      .err_o                  (err),
      .tag_valid_o            (tag_valid),
      .tag_o                  (tag),
      .entry_o                (entry),
      .line_o                 (line),
      .job_valid_i            (|job_offer),
      .job_i                  (job[job_slot]),
      .job_ready_o            (job_ready),
      .write_room_o           (write_room),
      .job_done_o             (job_done),
      .job_done_slot_o        (job_done_owner),
      .insert_valid_o         (insert_valid),
      .insert_index_o         (insert_index),
      .insert_line_o          (insert_line),
      .insert_word_o          (insert_word),
      .insert_data_o          (insert_data),
      .insert_ready_i         (insert_ready),
      .insert_active_o        (insert_active),
      .insert_update_o        (insert_update),
      .insert_push_o          (insert_push),
      .b_valid_o              (b_valid),
      .b_index_o              (b_index),
      .b_err_o                (b_err),
      .tree_cache_fill_valid_o(tree_cache_fill_valid_o),
      .tree_cache_fill_o      (tree_cache_fill_o),
      .cache_tree_fill_ready_i(cache_tree_fill_ready_i),
      .tree_mac_gen_valid_o   (tree_mac_gen_valid_o),
      .tree_mac_gen_beat_o    (tree_mac_gen_beat_o),
      .mac_tree_gen_ready_i   (mac_tree_gen_ready_i),
      .mac_tree_gen_valid_i   (mac_tree_gen_valid_i),
      .mac_tree_gen_rsp_i     (mac_tree_gen_rsp_i),
      .tree_mem_ar_valid_o    (tree_mem_ar_valid_o),
      .tree_mem_ar_o          (tree_mem_ar_o),
      .mem_tree_ar_ready_i    (mem_tree_ar_ready_i),
      .mem_tree_r_valid_i     (mem_tree_r_valid_i),
      .mem_tree_r_i           (mem_tree_r_i),
      .tree_mem_aw_valid_o    (tree_mem_aw_valid_o),
      .tree_mem_aw_o          (tree_mem_aw_o),
      .mem_tree_aw_ready_i    (mem_tree_aw_ready_i),
      .tree_mem_w_valid_o     (tree_mem_w_valid_o),
      .tree_mem_w_o           (tree_mem_w_o),
      .mem_tree_w_ready_i     (mem_tree_w_ready_i),
      .mem_tree_b_valid_i     (mem_tree_b_valid_i),
      .mem_tree_b_i           (mem_tree_b_i),
      .busy_o                 (buffers_busy),
      .stream_busy_o          (stream_busy)
  );

  // Faults

  logic   fault_valid_q;
  fault_t fault_q;
  logic   fault_load;

  assign fault_load = |fault_valid;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
    end else if (fault_load || fault_valid_q) begin
      fault_valid_q <= fault_load;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (fault_load) begin
      fault_q <= fault[fault_slot];
    end
  end

  assign tree_ctrl_fault_valid_o = fault_valid_q;
  assign tree_ctrl_fault_o = fault_q;

  // Activity

  logic all_idle;
  assign all_idle = &slot_idle;

  assign tree_ctrl_busy_o = !all_idle || buffers_busy || owner_valid || cache_req_valid_q
      || launch_busy;

  assign clock_enable = !all_idle || buffers_busy || cache_tree_verify_valid_i
      || cache_tree_update_valid_i || cache_tree_line_valid_i || mem_tree_r_valid_i
      || mem_tree_b_valid_i || mac_tree_gen_valid_i || root_clear || fault_valid_q
      || cache_tree_rsp_valid_i || owner_valid || cache_req_valid_q || launch_busy
      || (|cache_tree_verify_wait_i) || (|cache_tree_update_wait_i);

  logic unused_signals;
  assign unused_signals = ^{cache_tree_rsp_i.err, cache_tree_rsp_i.tag, owner_valid,
                            slot_update, slot_pinned, claim_valid, claim_page, claim_low,
                            claim_high, launch_attempt};

endmodule
