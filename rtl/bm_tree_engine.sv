// Integrity tree engine, which also holds the root. Every counter-block miss of the metadata
// cache is filled through a verify walk, and every dirty counter block leaves the eviction buffer
// only after an update walk has put its new tag into the tree. Verified nodes are kept in the
// metadata cache as clean lines, and updated nodes are written through to memory. Verify walks
// run side by side in the walk slots, while an update walk runs alone in slot 0, so no walk ever
// checks against an entry or a cached node that changes.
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
    input  logic                        cache_tree_update_valid_i,
    input  line_addr_t                  cache_tree_update_line_i,
    input  logic                        cache_tree_update_urgent_i,
    output logic                        tree_cache_update_ready_o,
    input  logic                        cache_tree_line_valid_i,
    input  logic       [AXI_DATA_W-1:0] cache_tree_line_data_i,
    output logic                        tree_cache_update_done_o,
    output logic                        tree_cache_update_drop_o,

    // Node probes, inserts and patches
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

  // Only slot 0 runs update walks, so only slot 0 writes the root
  for (genvar e = 0; e < TREE_ARITY; e++) begin : g_root
    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        root_q[e] <= '0;
      end else if (root_clear) begin
        root_q[e] <= '0;
      end else if (root_write[0] && root_write_pos[0] == ENTRY_POS_W'(e)) begin
        root_q[e] <= root_write_entry[0];
      end
    end
  end

  // Walk slots

  logic [WALK_SLOTS-1:0] slot_idle;
  logic [WALK_SLOTS-1:0] slot_update;
  logic [WALK_SLOTS-1:0] slot_start;
  logic [WALK_SLOTS-1:0] define_valid;
  node_index_t define_index[WALK_SLOTS];
  line_addr_t define_line[WALK_SLOTS];
  logic [WALK_SLOTS-1:0][ENTRY_POS_W-1:0] define_entry_pos;
  logic [WALK_SLOTS-1:0] define_read;
  logic [WALK_SLOTS-1:0] define_grant;
  logic [WALK_SLOTS-1:0] release_slot;
  logic [WALK_SLOTS-1:0] check_request;
  logic [WALK_SLOTS-1:0] check_grant;
  logic [WALK_SLOTS-1:0] in_check;
  logic [WALK_SLOTS-1:0] job_valid;
  logic [WALK_SLOTS-1:0] job_offer;
  line_job_t job[WALK_SLOTS];
  logic [WALK_SLOTS-1:0] job_grant;
  logic [WALK_SLOTS-1:0] job_done_slot;
  logic [WALK_SLOTS-1:0] update_done;
  logic [WALK_SLOTS-1:0] update_drop;
  logic [WALK_SLOTS-1:0] fault_valid;
  fault_t fault[WALK_SLOTS];
  logic [WALK_SLOTS-1:0] node_req_valid;
  meta_req_t node_req[WALK_SLOTS];
  node_req_owner_t node_req_owner[WALK_SLOTS];
  logic [WALK_SLOTS-1:0] node_req_grant;
  logic [WALK_SLOTS-1:0] node_rsp_valid;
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
  logic job_done;
  logic [WALK_SLOT_W-1:0] job_done_owner;
  logic b_valid;
  node_index_t b_index;
  logic b_err;
  logic abort;
  logic buffers_busy;

  assign abort = ctrl_zeroize_i || cfg_i.fail;

  localparam int unsigned VERIFY_WAIT_W = 10;

  // Start: verify walks take any free slot unless an update walk is due or running, and an
  // update walk waits until every slot is free. A verify walk that has waited 1,023 cycles goes
  // first even when the eviction buffer is more than half full. Without that turn, slow node
  // writes let urgent update walks run back to back while every read that needs a fill waits.

  logic any_update;
  logic all_idle;
  logic update_due;
  logic update_start;
  logic verify_free_found;
  logic [WALK_SLOT_W-1:0] verify_slot;
  logic verify_start;
  logic verify_turn;
  logic [VERIFY_WAIT_W-1:0] verify_wait_q;

  assign any_update = |slot_update;
  assign all_idle = &slot_idle;
  assign update_due = cache_tree_update_valid_i
      && ((cache_tree_update_urgent_i && !verify_turn) || !cache_tree_verify_valid_i);
  assign update_start = update_due && all_idle;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_wait_q <= '0;
    end else if ((verify_start || !cache_tree_verify_valid_i) && verify_wait_q != '0) begin
      verify_wait_q <= '0;
    end else if (cache_tree_verify_valid_i && !verify_start && !verify_turn) begin
      verify_wait_q <= verify_wait_q + 1'b1;
    end
  end

  assign verify_turn = &verify_wait_q;

  always_comb begin
    verify_free_found = 1'b0;
    verify_slot = '0;
    for (int s = WALK_SLOTS - 1; s >= 0; s--) begin
      if (slot_idle[s]) begin
        verify_free_found = 1'b1;
        verify_slot = WALK_SLOT_W'(s);
      end
    end
  end

  assign verify_start = cache_tree_verify_valid_i && verify_free_found && !any_update
      && !update_due;

  assign tree_cache_verify_ready_o = verify_start;
  assign tree_cache_update_ready_o = update_start;

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_start
    assign slot_start[s] = (s == 0 && update_start)
        || (verify_start && verify_slot == WALK_SLOT_W'(s));
  end

  // Shared resources go to the lowest slot that asks

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_grant
    logic lower_define;
    logic lower_job;
    logic lower_check;
    if (s == 0) begin : g_first
      assign lower_define = 1'b0;
      assign lower_job = 1'b0;
      assign lower_check = 1'b0;
    end else begin : g_other
      assign lower_define = |define_valid[s-1:0];
      assign lower_job = |job_offer[s-1:0];
      assign lower_check = |check_request[s-1:0];
    end
    assign define_grant[s] = define_valid[s] && !lower_define;
    assign job_grant[s] = job_offer[s] && !lower_job;
    // One slot checks at a time, which keeps the fault output to one event a cycle
    assign check_grant[s] = check_request[s] && !lower_check && !(|in_check);
    assign job_done_slot[s] = job_done && (job_done_owner == WALK_SLOT_W'(s));
  end

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_walk
    bm_tree_walk #(
        .SLOT(s)
    ) u_slot (
        .clk_i             (clk_gated),
        .rst_ni            (rst_ni),
        .flush_i           (ctrl_flush_i),
        .abort_i           (abort),
        .cfg_i             (cfg_i),
        .start_valid_i     (slot_start[s]),
        .start_update_i    (update_start),
        .start_line_i      (update_start ? cache_tree_update_line_i : cache_tree_verify_line_i),
        .start_mshr_i      (cache_tree_verify_mshr_i),
        .idle_o            (slot_idle[s]),
        .update_o          (slot_update[s]),
        .define_valid_o    (define_valid[s]),
        .define_index_o    (define_index[s]),
        .define_line_o     (define_line[s]),
        .define_entry_pos_o(define_entry_pos[s]),
        .define_read_o     (define_read[s]),
        .define_ready_i    (define_grant[s] && define_ready),
        .release_o         (release_slot[s]),
        .node_req_valid_o  (node_req_valid[s]),
        .node_req_o        (node_req[s]),
        .node_req_owner_o  (node_req_owner[s]),
        .node_req_grant_i  (node_req_grant[s]),
        .node_rsp_valid_i  (node_rsp_valid[s]),
        .node_rsp_owner_i  (owner_head),
        .node_rsp_i        (cache_tree_rsp_i),
        .node_pending_i    (node_pending[s]),
        .arrived_i         (arrived[s*WALK_LEVELS+:WALK_LEVELS]),
        .err_i             (err[s*WALK_LEVELS+:WALK_LEVELS]),
        .tag_valid_i       (tag_valid[s*WALK_LEVELS+:WALK_LEVELS]),
        .tag_i             (tag[s*WALK_LEVELS+:WALK_LEVELS]),
        .entry_i           (entry[s*WALK_LEVELS+:WALK_LEVELS]),
        .line_i            (line[s*WALK_LEVELS+:WALK_LEVELS]),
        .check_request_o   (check_request[s]),
        .check_grant_i     (check_grant[s]),
        .in_check_o        (in_check[s]),
        .root_i            (root_q),
        .root_write_o      (root_write[s]),
        .root_write_pos_o  (root_write_pos[s]),
        .root_write_entry_o(root_write_entry[s]),
        .job_valid_o       (job_valid[s]),
        .job_o             (job[s]),
        .job_ready_i       (job_grant[s] && job_ready),
        .job_done_i        (job_done_slot[s]),
        .b_valid_i         (b_valid),
        .b_err_i           (b_err),
        .b_index_i         (b_index),
        .update_done_o     (update_done[s]),
        .update_drop_o     (update_drop[s]),
        .fault_valid_o     (fault_valid[s]),
        .fault_o           (fault[s])
    );
  end

  // Node requests to the metadata cache. The line reader's insert beats go first and keep the
  // port for the four words of a node, and otherwise the lowest slot that asks gets it. Only
  // slot 0 runs update walks, so only its requests carry patch data.

  logic insert_valid;
  node_index_t insert_index;
  line_addr_t insert_line;
  logic [BEAT_W-1:0] insert_word;
  logic [AXI_DATA_W-1:0] insert_data;
  logic insert_ready;
  logic insert_active;
  logic insert_room;

  logic cache_req_valid_q;
  meta_req_t cache_req_q;
  logic [META_TAG_W-1:0] cache_tag_q;
  logic cache_req_free;
  logic insert_fire;
  logic node_req_push;
  meta_req_t node_req_next;
  node_req_owner_t owner_next;

  logic owner_room;
  logic owner_valid;
  logic [$bits(node_req_owner_t)-1:0] owner_head_bits;
  logic [NODE_REQ_COUNT_W-1:0] owner_count;
  logic [WALK_SLOT_W-1:0] request_slot;
  logic [WALK_SLOT_W-1:0] answer_slot;
  logic probe_write;

  assign cache_req_free = !cache_req_valid_q || cache_tree_req_ready_i;
  assign insert_ready = cache_req_free && owner_room;
  assign insert_fire = insert_valid && insert_ready;

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_node_grant
    logic lower_node;
    if (s == 0) begin : g_first
      assign lower_node = 1'b0;
    end else begin : g_other
      assign lower_node = |node_req_valid[s-1:0];
    end
    assign node_req_grant[s] = node_req_valid[s] && !lower_node && !insert_active
        && cache_req_free && owner_room;
  end

  assign node_req_push = insert_fire || (|node_req_grant);

  always_comb begin
    node_req_next = '{
        op: META_OP_INSERT,
        cls: META_CLASS_TREE,
        line_addr: insert_line,
        word: insert_word,
        wmask: 2'b11,
        wdata: insert_data,
        tag: cache_tag_q
    };
    owner_next = '{kind: NODE_REQ_INSERT, index: insert_index, word: insert_word};
    if (!insert_valid) begin
      for (int s = WALK_SLOTS - 1; s >= 0; s--) begin
        if (node_req_valid[s]) begin
          node_req_next = node_req[s];
          owner_next = node_req_owner[s];
        end
      end
      node_req_next.tag   = cache_tag_q;
      node_req_next.wdata = node_req[0].wdata;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_req_valid_q <= 1'b0;
      cache_tag_q <= '0;
    end else if (node_req_push || cache_tree_req_ready_i) begin
      cache_req_valid_q <= node_req_push;
      if (node_req_push) begin
        cache_tag_q <= cache_tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (node_req_push) begin
      cache_req_q <= node_req_next;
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

  assign owner_head   = node_req_owner_t'(owner_head_bits);
  assign request_slot = owner_next.index[$bits(node_index_t)-1-:WALK_SLOT_W];
  assign answer_slot  = owner_head.index[$bits(node_index_t)-1-:WALK_SLOT_W];

  // An insert job starts only with room for its four words and one probe granted beside it
  assign insert_room  = (owner_count <= NODE_REQ_COUNT_W'(NODE_REQS - BEATS_PER_LINE - 1));

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_answer
    logic push_here;
    logic pop_here;
    logic [NODE_REQ_COUNT_W-1:0] pending_q;

    assign push_here = node_req_push && (request_slot == WALK_SLOT_W'(s));
    assign pop_here  = cache_tree_rsp_valid_i && (answer_slot == WALK_SLOT_W'(s));

    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= '0;
      end else if (push_here || pop_here) begin
        pending_q <= pending_q + NODE_REQ_COUNT_W'(push_here) - NODE_REQ_COUNT_W'(pop_here);
      end
    end

    assign node_pending[s] = (pending_q != '0);
    assign node_rsp_valid[s] = pop_here && (owner_head.kind == NODE_REQ_PROBE);
    assign job_offer[s] = job_valid[s] && (job[s].kind != JOB_INSERT || insert_room);
  end

  // Words probed by an update walk go into its node buffers
  assign probe_write = cache_tree_rsp_valid_i && (owner_head.kind == NODE_REQ_PROBE)
      && !cache_tree_rsp_i.miss && slot_update[answer_slot];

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
      .line_valid_i           (cache_tree_line_valid_i),
      .line_index_i           ('0),
      .line_data_i            (cache_tree_line_data_i),
      .probe_write_i          (probe_write),
      .probe_index_i          (owner_head.index),
      .probe_word_i           (owner_head.word),
      .probe_data_i           (cache_tree_rsp_i.rdata),
      .arrived_o              (arrived),
      .err_o                  (err),
      .tag_valid_o            (tag_valid),
      .tag_o                  (tag),
      .entry_o                (entry),
      .line_o                 (line),
      .job_valid_i            (|job_offer),
      .job_i                  (job[job_slot]),
      .job_ready_o            (job_ready),
      .job_done_o             (job_done),
      .job_done_slot_o        (job_done_owner),
      .insert_valid_o         (insert_valid),
      .insert_index_o         (insert_index),
      .insert_line_o          (insert_line),
      .insert_word_o          (insert_word),
      .insert_data_o          (insert_data),
      .insert_ready_i         (insert_ready),
      .insert_active_o        (insert_active),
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
      .busy_o                 (buffers_busy)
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
  assign tree_cache_update_done_o = update_done[0];
  assign tree_cache_update_drop_o = update_drop[0];

  // Activity

  assign tree_ctrl_busy_o = !all_idle || buffers_busy || owner_valid || cache_req_valid_q;

  assign clock_enable = !all_idle || buffers_busy || cache_tree_verify_valid_i
      || cache_tree_update_valid_i || cache_tree_line_valid_i || mem_tree_r_valid_i
      || mem_tree_b_valid_i || mac_tree_gen_valid_i || root_clear || fault_valid_q
      || cache_tree_rsp_valid_i || owner_valid || cache_req_valid_q;

  logic unused_updates;
  assign unused_updates = ^update_done[WALK_SLOTS-1:1] ^ (^update_drop[WALK_SLOTS-1:1])
      ^ (^root_write[WALK_SLOTS-1:1])
      ^ (^root_write_pos[WALK_SLOTS-1:1]) ^ (^root_write_entry[WALK_SLOTS-1:1])
      ^ cache_tree_rsp_i.err ^ (^cache_tree_rsp_i.tag) ^ owner_valid;

endmodule
