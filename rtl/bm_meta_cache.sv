// Metadata cache: 4-way, 64-byte lines, write-back, with 8 miss registers and an 8-line eviction
// buffer. Requests from the four clients, replays of merged requests and line installs enter one
// decision stage, which looks up the tags, the miss registers and the eviction buffer and updates
// all of them in the same cycle, so later requests always see the tables as they are. Hits go on
// to the data RAMs in bm_meta_lookup. A request that must wait for a resource goes back to its
// client queue and sleeps there until a miss register, buffer entry, replay slot or pin frees.
// Counter blocks come in only through verify walks of the tree engine, and dirty counter blocks
// and tree nodes leave only after its update walks. The tree engine's node operations never wait
// and are answered in order through S2 and S3, with miss set when they had no effect.
module bm_meta_cache
  import bm_pkg::*;
#(
    parameter int unsigned CACHE_KB = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      [NUM_META_CLIENTS-1:0] cli_cache_req_valid_i,
    input  meta_req_t                        cli_cache_req_i      [NUM_META_CLIENTS],
    output logic      [NUM_META_CLIENTS-1:0] cache_cli_req_ready_o,
    output logic      [NUM_META_CLIENTS-1:0] cache_cli_rsp_valid_o,
    output meta_rsp_t                        cache_cli_rsp_o      [NUM_META_CLIENTS],

    output logic     cache_mem_ar_valid_o,
    output eng_cmd_t cache_mem_ar_o,
    input  logic     mem_cache_ar_ready_i,
    input  logic     mem_cache_r_valid_i,
    input  eng_r_t   mem_cache_r_i,
    output logic     cache_mem_aw_valid_o,
    output eng_cmd_t cache_mem_aw_o,
    input  logic     mem_cache_aw_ready_i,
    output logic     cache_mem_w_valid_o,
    output eng_w_t   cache_mem_w_o,
    input  logic     mem_cache_w_ready_i,
    input  logic     mem_cache_b_valid_i,
    input  eng_b_t   mem_cache_b_i,

    input  logic   ctrl_flush_i,
    input  logic   ctrl_fail_i,
    output logic   cache_ctrl_idle_o,
    output logic   cache_ctrl_fault_valid_o,
    output fault_t cache_ctrl_fault_o,

    // Tree engine
    output logic                                                 cache_tree_verify_valid_o,
    output line_addr_t                                           cache_tree_verify_line_o,
    output logic       [                  2:0]                   cache_tree_verify_mshr_o,
    input  logic                                                 tree_cache_verify_ready_i,
    input  logic                                                 tree_cache_fill_valid_i,
    input  eng_r_t                                               tree_cache_fill_i,
    output logic                                                 cache_tree_fill_ready_o,
    output logic                                                 cache_tree_update_valid_o,
    output line_addr_t                                           cache_tree_update_line_o,
    output logic       [     TREE_LEVEL_W-1:0]                   cache_tree_update_level_o,
    output logic       [    EVICT_ENTRY_W-1:0]                   cache_tree_update_entry_o,
    input  logic                                                 tree_cache_update_ready_i,
    output logic                                                 cache_tree_line_valid_o,
    output logic       [       AXI_DATA_W-1:0]                   cache_tree_line_data_o,
    input  logic                                                 tree_cache_update_done_i,
    input  logic                                                 tree_cache_update_drop_i,
    input  logic       [    EVICT_ENTRY_W-1:0]                   tree_cache_update_entry_i,
    input  logic                                                 tree_cache_update_hold_i,
    input  logic       [                  1:0]                   tree_cache_update_slot_i,
    output logic       [   META_PIN_SLOTS-1:0]                   cache_tree_held_o,
    input  logic       [   META_PIN_SLOTS-1:0]                   tree_cache_slot_release_i,
    output logic                                                 cache_tree_evict_free_o,
    input  logic                                                 tree_cache_verify_pass_i,
    input  logic       [                  2:0]                   tree_cache_verify_pass_mshr_i,
    input  logic                                                 tree_cache_update_pass_i,
    input  logic       [    EVICT_ENTRY_W-1:0]                   tree_cache_update_pass_entry_i,
    input  logic                                                 tree_cache_walk_release_i,
    output logic       [        NUM_MSHRS-1:0]                   cache_tree_verify_wait_o,
    output line_addr_t [        NUM_MSHRS-1:0]                   cache_tree_verify_wait_line_o,
    output logic       [NUM_EVICT_ENTRIES-1:0]                   cache_tree_update_wait_o,
    output line_addr_t [NUM_EVICT_ENTRIES-1:0]                   cache_tree_update_wait_line_o,
    output logic       [NUM_EVICT_ENTRIES-1:0][TREE_LEVEL_W-1:0] cache_tree_update_wait_level_o,
    input  logic                                                 tree_cache_verify_prefer_valid_i,
    input  logic       [                  2:0]                   tree_cache_verify_prefer_mshr_i,
    input  logic       [NUM_EVICT_ENTRIES-1:0]                   tree_cache_update_prefer_i
);

  localparam int unsigned SETS = CACHE_KB * 1024 / (LINE_BYTES * META_WAYS);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned LINE_TAG_W = LINE_ADDR_W - SET_W;
  localparam int unsigned ROW_W = SET_W + BEAT_W;
  localparam int unsigned WAY_W = $clog2(META_WAYS);
  localparam int unsigned MSHR_W = $clog2(NUM_MSHRS);
  localparam int unsigned ENTRY_W = $clog2(NUM_EVICT_ENTRIES);
  localparam int unsigned CLIENT_W = $clog2(NUM_META_CLIENTS);
  localparam int unsigned POOL_DEPTH = 16;
  localparam int unsigned POOL_W = $clog2(POOL_DEPTH);
  localparam int unsigned SLOT_W = $clog2(META_PIN_SLOTS);

  // Unit clock gate

  logic clock_enable;
  logic clk_gated;

  bm_clock_gate u_clock_gate (
      .clk_i        (clk_i),
      .enable_i     (clock_enable),
      .test_enable_i(1'b0),
      .clk_o        (clk_gated)
  );

  // Decision stage register

  logic s1_valid_q;
  meta_kind_e s1_kind_q;
  logic [CLIENT_W-1:0] s1_client_q;
  logic [POOL_W-1:0] s1_pool_q;
  logic [MSHR_W-1:0] s1_mshr_q;
  meta_req_t s1_req_q;
  logic s1_leave;

  // Replay pool
  logic pool_free_found;
  logic pool_busy;
  logic has_waiters;
  logic last_waiter;
  logic replay_found;
  logic [POOL_W-1:0] replay_index;
  logic [CLIENT_W-1:0] replay_client;
  logic [MSHR_W-1:0] replay_mshr;
  meta_req_t replay_req;

  // Lookup, miss registers and eviction buffer

  line_addr_t query_line;
  logic [SET_W-1:0] query_set;
  logic [META_WAYS-1:0] way_valid;
  logic [META_WAYS-1:0] way_dirty;
  logic [META_WAYS-1:0][LINE_TAG_W-1:0] way_tag;
  logic [META_WAYS-1:0][TREE_LEVEL_W-1:0] way_level;
  meta_class_e way_cls[META_WAYS];
  logic hit;
  logic [WAY_W-1:0] hit_way;
  logic victim_found;
  logic [WAY_W-1:0] victim_way;
  logic victim_dirty;
  logic node_found;
  logic [WAY_W-1:0] node_way;

  logic mshr_match;
  logic [MSHR_W-1:0] mshr_match_index;
  logic [NUM_MSHRS-1:0] mshr_replay;
  logic [NUM_MSHRS-1:0] mshr_err;
  logic [NUM_MSHRS-1:0] mshr_take;
  logic [NUM_MSHRS-1:0] mshr_walk;
  logic [NUM_MSHRS-1:0][WAY_W-1:0] mshr_way;
  line_addr_t [NUM_MSHRS-1:0] mshr_line;
  logic [NUM_MSHRS-1:0] mshr_done;
  logic mshr_free_found;
  logic [MSHR_W-1:0] mshr_free_index;
  logic mshr_freed;

  logic evict_match;
  logic [ENTRY_W-1:0] evict_match_index;
  logic evict_match_queued;
  logic evict_free_found;
  logic [ENTRY_W-1:0] evict_free_index;
  logic [META_PIN_SLOTS-1:0] held_valid;
  logic [META_PIN_SLOTS-1:0][ENTRY_W-1:0] held_entry;
  logic held_release;
  logic alloc_held;
  logic evict_freed;
  logic copy_done_valid;
  logic [ENTRY_W-1:0] copy_done_entry;
  logic evict_fault_valid;
  line_addr_t evict_fault_line;

  assign query_line = s1_req_q.line_addr;
  assign query_set = query_line[SET_W-1:0];

  // Decision

  logic s2_ready;
  logic op_node;
  logic op_prefetch;
  logic commit_replay;
  logic commit_install;
  logic commit_alloc;
  logic commit_take;
  logic commit_merge;
  logic commit_bounce;
  logic commit_answer;
  logic commit_unpin;
  logic commit_evict;
  logic update_valid;
  logic [WAY_W-1:0] update_way;
  logic update_line_valid;
  logic update_dirty;
  logic update_owned;
  logic update_touch;
  logic update_tag;
  meta_class_e update_cls;
  logic [TREE_LEVEL_W-1:0] update_level;
  logic s2_load;
  logic [WAY_W-1:0] s2_way;
  logic s2_write;
  logic [1:0] s2_wmask;
  logic reserve_valid;
  logic [WAY_W-1:0] reserve_way;
  logic [META_WAYS-1:0] set_pinned;
  line_addr_t [META_PIN_SLOTS-1:0] pin_line;
  logic pin_set;
  logic [SLOT_W-1:0] pin_slot;
  logic pin_release;

  bm_meta_decide #(
      .SET_W(SET_W)
  ) u_decide (
      .clk_i               (clk_gated),
      .rst_ni              (rst_ni),
      .flush_i             (ctrl_flush_i),
      .valid_i             (s1_valid_q),
      .kind_i              (s1_kind_q),
      .req_i               (s1_req_q),
      .way_valid_i         (way_valid),
      .way_dirty_i         (way_dirty),
      .way_cls_i           (way_cls),
      .hit_i               (hit),
      .hit_way_i           (hit_way),
      .victim_found_i      (victim_found),
      .victim_way_i        (victim_way),
      .victim_dirty_i      (victim_dirty),
      .node_found_i        (node_found),
      .node_way_i          (node_way),
      .mshr_match_i        (mshr_match),
      .mshr_match_failed_i (mshr_replay[mshr_match_index] && mshr_err[mshr_match_index]),
      .mshr_free_found_i   (mshr_free_found),
      .mshr_way_i          (mshr_way[s1_mshr_q]),
      .mshr_err_i          (mshr_err[s1_mshr_q]),
      .mshr_take_i         (mshr_take[s1_mshr_q]),
      .evict_match_i       (evict_match),
      .evict_match_queued_i(evict_match_queued),
      .evict_free_found_i  (evict_free_found),
      .evict_free_index_i  (evict_free_index),
      .held_valid_i        (held_valid),
      .held_entry_i        (held_entry),
      .copy_done_valid_i   (copy_done_valid),
      .copy_done_entry_i   (copy_done_entry),
      .pool_free_found_i   (pool_free_found),
      .has_waiters_i       (has_waiters),
      .last_waiter_i       (last_waiter),
      .s2_ready_i          (s2_ready),
      .leave_o             (s1_leave),
      .commit_replay_o     (commit_replay),
      .commit_install_o    (commit_install),
      .commit_alloc_o      (commit_alloc),
      .commit_take_o       (commit_take),
      .commit_merge_o      (commit_merge),
      .commit_bounce_o     (commit_bounce),
      .commit_answer_o     (commit_answer),
      .commit_unpin_o      (commit_unpin),
      .commit_evict_o      (commit_evict),
      .held_release_o      (held_release),
      .alloc_held_o        (alloc_held),
      .op_node_o           (op_node),
      .op_prefetch_o       (op_prefetch),
      .update_valid_o      (update_valid),
      .update_way_o        (update_way),
      .update_line_valid_o (update_line_valid),
      .update_dirty_o      (update_dirty),
      .update_owned_o      (update_owned),
      .update_touch_o      (update_touch),
      .update_tag_o        (update_tag),
      .update_cls_o        (update_cls),
      .update_level_o      (update_level),
      .s2_load_o           (s2_load),
      .s2_way_o            (s2_way),
      .s2_write_o          (s2_write),
      .s2_wmask_o          (s2_wmask),
      .reserve_valid_o     (reserve_valid),
      .reserve_way_o       (reserve_way),
      .set_pinned_o        (set_pinned),
      .pin_line_o          (pin_line),
      .pin_set_o           (pin_set),
      .pin_slot_o          (pin_slot),
      .pin_release_o       (pin_release)
  );

  // Lookup and data path. Only client requests look at the tags, so only they read the tag RAM.

  logic take_client;
  logic [SET_W-1:0] load_set;
  logic s2_valid;
  logic [WAY_W-1:0] s2_way_busy;
  logic [SET_W-1:0] s2_set_busy;
  logic s3_valid;
  logic [WAY_W-1:0] s3_way_busy;
  logic [SET_W-1:0] s3_set_busy;
  logic fill_valid;
  logic [WAY_W-1:0] fill_way;
  logic [ROW_W-1:0] fill_row;
  logic [AXI_DATA_W-1:0] fill_data;
  logic move_valid;
  logic [WAY_W-1:0] move_way;
  logic [ROW_W-1:0] move_row;
  logic [AXI_DATA_W-1:0] move_data;
  logic move_grant;
  logic copy_valid;
  logic [WAY_W-1:0] copy_way;
  logic [ROW_W-1:0] copy_row;
  logic copy_grant;
  logic [META_WAYS-1:0][AXI_DATA_W-1:0] ram_rdata;
  logic lookup_busy;

  bm_meta_lookup #(
      .CACHE_KB(CACHE_KB)
  ) u_lookup (
      .clk_i                (clk_gated),
      .rst_ni               (rst_ni),
      .flush_i              (ctrl_flush_i),
      .load_valid_i         (take_client),
      .load_set_i           (load_set),
      .query_line_i         (query_line),
      .query_valid_o        (way_valid),
      .query_dirty_o        (way_dirty),
      .query_tag_o          (way_tag),
      .query_level_o        (way_level),
      .query_cls_o          (way_cls),
      .query_hit_o          (hit),
      .query_hit_way_o      (hit_way),
      .victim_found_o       (victim_found),
      .victim_way_o         (victim_way),
      .victim_dirty_o       (victim_dirty),
      .node_found_o         (node_found),
      .node_way_o           (node_way),
      .reserve_valid_i      (reserve_valid),
      .reserve_way_i        (reserve_way),
      .pinned_i             (set_pinned),
      .dirty_room_i         (evict_free_found),
      .update_valid_i       (update_valid),
      .update_way_i         (update_way),
      .update_line_valid_i  (update_line_valid),
      .update_dirty_i       (update_dirty),
      .update_owned_i       (update_owned),
      .update_tag_i         (update_tag),
      .update_cls_i         (update_cls),
      .update_level_i       (update_level),
      .update_touch_i       (update_touch),
      .s2_load_i            (s2_load),
      .s2_client_i          (s1_client_q),
      .s2_tag_i             (s1_req_q.tag),
      .s2_write_i           (s2_write),
      .s2_word_i            (s1_req_q.word),
      .s2_wmask_i           (s2_wmask),
      .s2_wdata_i           (s1_req_q.wdata),
      .s2_way_i             (s2_way),
      .s2_err_i             (commit_replay && mshr_err[s1_mshr_q]),
      .s2_miss_i            (commit_answer),
      .s2_quiet_i           (commit_unpin),
      .s2_outstanding_i     (op_node && evict_match),
      .s2_ready_o           (s2_ready),
      .s2_valid_o           (s2_valid),
      .s2_way_o             (s2_way_busy),
      .s2_set_o             (s2_set_busy),
      .s3_valid_o           (s3_valid),
      .s3_way_o             (s3_way_busy),
      .s3_set_o             (s3_set_busy),
      .fill_valid_i         (fill_valid),
      .fill_way_i           (fill_way),
      .fill_row_i           (fill_row),
      .fill_data_i          (fill_data),
      .move_valid_i         (move_valid),
      .move_way_i           (move_way),
      .move_row_i           (move_row),
      .move_data_i          (move_data),
      .move_grant_o         (move_grant),
      .copy_valid_i         (copy_valid),
      .copy_way_i           (copy_way),
      .copy_row_i           (copy_row),
      .copy_grant_o         (copy_grant),
      .ram_rdata_o          (ram_rdata),
      .cache_cli_rsp_valid_o(cache_cli_rsp_valid_o),
      .cache_cli_rsp_o      (cache_cli_rsp_o),
      .busy_o               (lookup_busy)
  );

  // Miss registers

  logic move_busy;
  logic move_start;
  logic [ENTRY_W-1:0] move_entry;
  logic [WAY_W-1:0] move_start_way;
  logic [SET_W-1:0] move_start_set;
  logic [MSHR_W-1:0] move_mshr;
  logic move_done_valid;
  logic [MSHR_W-1:0] move_done_mshr;
  logic mshr_busy;

  bm_meta_mshr #(
      .SET_W(SET_W)
  ) u_mshr (
      .clk_i                           (clk_gated),
      .rst_ni                          (rst_ni),
      .flush_i                         (ctrl_flush_i),
      .query_line_i                    (query_line),
      .match_o                         (mshr_match),
      .match_index_o                   (mshr_match_index),
      .replay_o                        (mshr_replay),
      .err_o                           (mshr_err),
      .take_o                          (mshr_take),
      .walk_o                          (mshr_walk),
      .way_o                           (mshr_way),
      .line_o                          (mshr_line),
      .done_o                          (mshr_done),
      .free_found_o                    (mshr_free_found),
      .free_index_o                    (mshr_free_index),
      .alloc_valid_i                   (commit_alloc),
      .alloc_line_i                    (query_line),
      .alloc_way_i                     (victim_way),
      .alloc_take_i                    (commit_take),
      .alloc_walk_i                    (s1_req_q.cls == META_CLASS_CTR),
      .alloc_entry_i                   (evict_match_index),
      .alloc_copy_i                    (victim_dirty),
      .alloc_copy_entry_i              (evict_free_index),
      .install_valid_i                 (commit_install),
      .install_index_i                 (s1_mshr_q),
      .install_free_i                  (!has_waiters),
      .release_valid_i                 (commit_replay && last_waiter),
      .release_index_i                 (s1_mshr_q),
      .freed_o                         (mshr_freed),
      .copy_done_valid_i               (copy_done_valid),
      .copy_done_entry_i               (copy_done_entry),
      .move_busy_i                     (move_busy),
      .move_start_o                    (move_start),
      .move_entry_o                    (move_entry),
      .move_way_o                      (move_start_way),
      .move_set_o                      (move_start_set),
      .move_mshr_o                     (move_mshr),
      .move_done_valid_i               (move_done_valid),
      .move_done_mshr_i                (move_done_mshr),
      .s2_valid_i                      (s2_valid),
      .s2_way_i                        (s2_way_busy),
      .s2_set_i                        (s2_set_busy),
      .s3_valid_i                      (s3_valid),
      .s3_way_i                        (s3_way_busy),
      .s3_set_i                        (s3_set_busy),
      .cache_mem_ar_valid_o            (cache_mem_ar_valid_o),
      .cache_mem_ar_o                  (cache_mem_ar_o),
      .mem_cache_ar_ready_i            (mem_cache_ar_ready_i),
      .mem_cache_r_valid_i             (mem_cache_r_valid_i),
      .mem_cache_r_i                   (mem_cache_r_i),
      .tree_cache_verify_pass_i        (tree_cache_verify_pass_i),
      .tree_cache_verify_pass_mshr_i   (tree_cache_verify_pass_mshr_i),
      .tree_cache_walk_release_i       (tree_cache_walk_release_i),
      .evict_free_i                    (cache_tree_evict_free_o),
      .cache_tree_verify_wait_o        (cache_tree_verify_wait_o),
      .tree_cache_verify_prefer_valid_i(tree_cache_verify_prefer_valid_i),
      .tree_cache_verify_prefer_mshr_i (tree_cache_verify_prefer_mshr_i),
      .cache_tree_verify_valid_o       (cache_tree_verify_valid_o),
      .cache_tree_verify_line_o        (cache_tree_verify_line_o),
      .cache_tree_verify_mshr_o        (cache_tree_verify_mshr_o),
      .tree_cache_verify_ready_i       (tree_cache_verify_ready_i),
      .tree_cache_fill_valid_i         (tree_cache_fill_valid_i),
      .tree_cache_fill_i               (tree_cache_fill_i),
      .cache_tree_fill_ready_o         (cache_tree_fill_ready_o),
      .fill_valid_o                    (fill_valid),
      .fill_way_o                      (fill_way),
      .fill_row_o                      (fill_row),
      .fill_data_o                     (fill_data),
      .busy_o                          (mshr_busy)
  );

  assign cache_tree_verify_wait_line_o = mshr_line;
  assign cache_tree_held_o = held_valid;

  // Eviction buffer

  logic evict_busy;

  bm_meta_evict #(
      .SET_W(SET_W)
  ) u_evict (
      .clk_i                         (clk_gated),
      .rst_ni                        (rst_ni),
      .flush_i                       (ctrl_flush_i),
      .fail_i                        (ctrl_fail_i),
      .query_valid_i                 (s1_valid_q && !op_node),
      .query_line_i                  (query_line),
      .match_o                       (evict_match),
      .match_index_o                 (evict_match_index),
      .match_queued_o                (evict_match_queued),
      .free_found_o                  (evict_free_found),
      .free_index_o                  (evict_free_index),
      .alloc_valid_i                 ((commit_alloc && victim_dirty) || commit_evict),
      .alloc_line_i                  ({way_tag[victim_way], query_set}),
      .alloc_cls_i                   (way_cls[victim_way]),
      .alloc_level_i                 (way_level[victim_way]),
      .alloc_way_i                   (victim_way),
      .take_valid_i                  (commit_take),
      .take_index_i                  (evict_match_index),
      .freed_o                       (evict_freed),
      .copy_valid_o                  (copy_valid),
      .copy_way_o                    (copy_way),
      .copy_row_o                    (copy_row),
      .copy_grant_i                  (copy_grant),
      .ram_rdata_i                   (ram_rdata),
      .copy_done_valid_o             (copy_done_valid),
      .copy_done_entry_o             (copy_done_entry),
      .move_start_i                  (move_start),
      .move_entry_i                  (move_entry),
      .move_way_i                    (move_start_way),
      .move_set_i                    (move_start_set),
      .move_mshr_i                   (move_mshr),
      .move_busy_o                   (move_busy),
      .move_valid_o                  (move_valid),
      .move_way_o                    (move_way),
      .move_row_o                    (move_row),
      .move_data_o                   (move_data),
      .move_grant_i                  (move_grant),
      .move_done_valid_o             (move_done_valid),
      .move_done_mshr_o              (move_done_mshr),
      .cache_tree_update_valid_o     (cache_tree_update_valid_o),
      .cache_tree_update_line_o      (cache_tree_update_line_o),
      .cache_tree_update_level_o     (cache_tree_update_level_o),
      .cache_tree_update_entry_o     (cache_tree_update_entry_o),
      .tree_cache_update_ready_i     (tree_cache_update_ready_i),
      .cache_tree_line_valid_o       (cache_tree_line_valid_o),
      .cache_tree_line_data_o        (cache_tree_line_data_o),
      .tree_cache_update_done_i      (tree_cache_update_done_i),
      .tree_cache_update_drop_i      (tree_cache_update_drop_i),
      .tree_cache_update_entry_i     (tree_cache_update_entry_i),
      .tree_cache_update_hold_i      (tree_cache_update_hold_i),
      .tree_cache_update_slot_i      (tree_cache_update_slot_i),
      .tree_cache_slot_release_i     (tree_cache_slot_release_i),
      .held_valid_o                  (held_valid),
      .held_entry_o                  (held_entry),
      .alloc_held_i                  (alloc_held),
      .alloc_slot_i                  (pin_slot),
      .held_release_i                (held_release),
      .held_release_slot_i           (pin_slot),
      .cache_tree_evict_free_o       (cache_tree_evict_free_o),
      .tree_cache_update_pass_i      (tree_cache_update_pass_i),
      .tree_cache_update_pass_entry_i(tree_cache_update_pass_entry_i),
      .tree_cache_walk_release_i     (tree_cache_walk_release_i),
      .cache_tree_update_wait_o      (cache_tree_update_wait_o),
      .cache_tree_update_wait_line_o (cache_tree_update_wait_line_o),
      .cache_tree_update_wait_level_o(cache_tree_update_wait_level_o),
      .tree_cache_update_prefer_i    (tree_cache_update_prefer_i),
      .cache_mem_aw_valid_o          (cache_mem_aw_valid_o),
      .cache_mem_aw_o                (cache_mem_aw_o),
      .mem_cache_aw_ready_i          (mem_cache_aw_ready_i),
      .cache_mem_w_valid_o           (cache_mem_w_valid_o),
      .cache_mem_w_o                 (cache_mem_w_o),
      .mem_cache_w_ready_i           (mem_cache_w_ready_i),
      .mem_cache_b_valid_i           (mem_cache_b_valid_i),
      .mem_cache_b_i                 (mem_cache_b_i),
      .fault_valid_o                 (evict_fault_valid),
      .fault_line_o                  (evict_fault_line),
      .busy_o                        (evict_busy)
  );

  // Client queues and the decision stage register

  logic wake;
  logic intake_busy;

  assign wake = mshr_freed || evict_freed || copy_done_valid || commit_replay || pin_release;

  bm_meta_intake #(
      .SET_W (SET_W),
      .POOL_W(POOL_W)
  ) u_intake (
      .clk_i                (clk_gated),
      .rst_ni               (rst_ni),
      .flush_i              (ctrl_flush_i),
      .cli_cache_req_valid_i(cli_cache_req_valid_i),
      .cli_cache_req_i      (cli_cache_req_i),
      .cache_cli_req_ready_o(cache_cli_req_ready_o),
      .mshr_done_i          (mshr_done),
      .mshr_line_i          (mshr_line),
      .replay_found_i       (replay_found),
      .replay_index_i       (replay_index),
      .replay_client_i      (replay_client),
      .replay_mshr_i        (replay_mshr),
      .replay_req_i         (replay_req),
      .pin_line_i           (pin_line),
      .pin_set_valid_i      (pin_set),
      .pin_set_slot_i       (pin_slot),
      .leave_i              (s1_leave),
      .bounce_i             (commit_bounce),
      .wake_i               (wake),
      .s1_valid_o           (s1_valid_q),
      .s1_kind_o            (s1_kind_q),
      .s1_client_o          (s1_client_q),
      .s1_pool_o            (s1_pool_q),
      .s1_mshr_o            (s1_mshr_q),
      .s1_req_o             (s1_req_q),
      .load_client_o        (take_client),
      .load_set_o           (load_set),
      .busy_o               (intake_busy)
  );

  // Requests waiting on a miss register
  bm_meta_replay #(
      .DEPTH(POOL_DEPTH)
  ) u_replay (
      .clk_i          (clk_gated),
      .rst_ni         (rst_ni),
      .flush_i        (ctrl_flush_i),
      .mshr_i         (s1_mshr_q),
      .current_i      (s1_pool_q),
      .has_waiters_o  (has_waiters),
      .last_waiter_o  (last_waiter),
      .free_found_o   (pool_free_found),
      .alloc_valid_i  (commit_merge || (commit_alloc && !op_prefetch)),
      .alloc_client_i (s1_client_q),
      .alloc_mshr_i   (commit_merge ? mshr_match_index : mshr_free_index),
      .alloc_ready_i  (commit_merge && mshr_replay[mshr_match_index]),
      .alloc_req_i    (s1_req_q),
      .free_valid_i   (commit_replay),
      .wake_valid_i   (commit_install),
      .exclude_valid_i(s1_valid_q && s1_kind_q == META_KIND_REPLAY),
      .replay_found_o (replay_found),
      .replay_index_o (replay_index),
      .replay_client_o(replay_client),
      .replay_mshr_o  (replay_mshr),
      .replay_req_o   (replay_req),
      .busy_o         (pool_busy)
  );

  // Faults: a failed fill when it is installed, a failed write-back at its B. The tree engine
  // reports the failed fills of counter blocks itself, with the level.

  logic fault_valid_q;
  fault_t fault_q;
  logic read_fault;
  logic read_fault_pending_q;
  line_addr_t read_fault_line_q;
  logic fault_load;

  assign read_fault = commit_install && mshr_err[s1_mshr_q] && !mshr_walk[s1_mshr_q];
  assign fault_load = evict_fault_valid || read_fault || read_fault_pending_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
    end else if (fault_load || fault_valid_q) begin
      fault_valid_q <= fault_load;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (fault_load) begin
      fault_q.addr <= {
        evict_fault_valid ? evict_fault_line : read_fault_pending_q ? read_fault_line_q : query_line,
        LINE_OFFSET_W'(0)
      };
      fault_q.fault_type <= evict_fault_valid ? FAULT_META_WRITE : FAULT_META_READ;
      fault_q.fatal <= evict_fault_valid;
      fault_q.write <= 1'b0;
      fault_q.id <= '0;
      fault_q.level <= '0;
    end
  end

  // A read fault that meets a write fault waits one turn
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      read_fault_pending_q <= 1'b0;
    end else if (read_fault || read_fault_pending_q) begin
      read_fault_pending_q <= evict_fault_valid ? 1'b1 : (read_fault_pending_q && read_fault);
    end
  end

  always_ff @(posedge clk_gated) begin
    if (read_fault && (evict_fault_valid ^ read_fault_pending_q)) begin
      read_fault_line_q <= query_line;
    end
  end

  assign cache_ctrl_fault_valid_o = fault_valid_q;
  assign cache_ctrl_fault_o = fault_q;

  assign cache_ctrl_idle_o = !intake_busy && !pool_busy && !s1_valid_q && !lookup_busy
      && !mshr_busy && !evict_busy && !read_fault_pending_q;

  // Miss registers and write-backs waiting on memory keep the clock running
  assign clock_enable = (|cli_cache_req_valid_i) || mem_cache_r_valid_i || mem_cache_b_valid_i
      || tree_cache_fill_valid_i || tree_cache_update_done_i || ctrl_flush_i || intake_busy
      || s1_valid_q || pool_busy || lookup_busy || mshr_busy || evict_busy
      || read_fault_pending_q || fault_valid_q;

endmodule
