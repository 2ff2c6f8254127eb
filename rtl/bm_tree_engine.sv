// Integrity tree engine, which also holds the root. Every counter-block miss of the metadata
// cache is filled through a verify walk, and every dirty counter block leaves the eviction buffer
// only after an update walk has put its new tag into the tree. Verify walks run side by side in
// the walk slots, one for every miss register, while an update walk runs alone in slot 0, so no
// walk ever checks against an entry that changes. An update walk goes first once the eviction
// buffer is more than half full.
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
    output logic                        tree_cache_update_drop_o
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
  line_job_t job[WALK_SLOTS];
  logic [WALK_SLOTS-1:0] job_grant;
  logic [WALK_SLOTS-1:0] job_done_slot;
  logic [WALK_SLOTS-1:0] update_done;
  logic [WALK_SLOTS-1:0] update_drop;
  logic [WALK_SLOTS-1:0] fault_valid;
  fault_t fault[WALK_SLOTS];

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

  // Start: verify walks take any free slot unless an update walk is due or running, and an
  // update walk waits until every slot is free

  logic any_update;
  logic all_idle;
  logic update_due;
  logic update_start;
  logic verify_free_found;
  logic [WALK_SLOT_W-1:0] verify_slot;
  logic verify_start;

  assign any_update = |slot_update;
  assign all_idle = &slot_idle;
  assign update_due = cache_tree_update_valid_i
      && (cache_tree_update_urgent_i || !cache_tree_verify_valid_i);
  assign update_start = cache_tree_update_valid_i && all_idle
      && (cache_tree_update_urgent_i || !cache_tree_verify_valid_i);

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
      assign lower_job = |job_valid[s-1:0];
      assign lower_check = |check_request[s-1:0];
    end
    assign define_grant[s] = define_valid[s] && !lower_define;
    assign job_grant[s] = job_valid[s] && !lower_job;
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
      if (job_valid[s]) job_slot = WALK_SLOT_W'(s);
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
      .arrived_o              (arrived),
      .err_o                  (err),
      .tag_valid_o            (tag_valid),
      .tag_o                  (tag),
      .entry_o                (entry),
      .line_o                 (line),
      .job_valid_i            (|job_valid),
      .job_i                  (job[job_slot]),
      .job_ready_o            (job_ready),
      .job_done_o             (job_done),
      .job_done_slot_o        (job_done_owner),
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

  assign tree_ctrl_busy_o = !all_idle || buffers_busy;

  assign clock_enable = !all_idle || buffers_busy || cache_tree_verify_valid_i
      || cache_tree_update_valid_i || cache_tree_line_valid_i || mem_tree_r_valid_i
      || mem_tree_b_valid_i || mac_tree_gen_valid_i || root_clear || fault_valid_q;

  logic unused_updates;
  assign unused_updates = ^update_done[WALK_SLOTS-1:1] ^ (^update_drop[WALK_SLOTS-1:1])
      ^ (^root_write[WALK_SLOTS-1:1])
      ^ (^root_write_pos[WALK_SLOTS-1:1]) ^ (^root_write_entry[WALK_SLOTS-1:1]);

endmodule
