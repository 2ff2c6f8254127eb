// Merged-request checker binding
bind bm_meta_cache bm_meta_merge_checker #(
    .POOL_DEPTH(POOL_DEPTH)
) u_meta_merge_checker (
    .clk_i           (clk_gated),
    .rst_ni          (rst_ni),
    .flush_i         (ctrl_flush_i),
    .query_line      (query_line),
    .op_prefetch     (op_prefetch),
    .commit_install  (commit_install),
    .commit_replay   (commit_replay),
    .commit_merge    (commit_merge),
    .commit_alloc    (commit_alloc),
    .has_waiters     (has_waiters),
    .last_waiter     (last_waiter),
    .s1_mshr_q       (s1_mshr_q),
    .s1_pool_q       (s1_pool_q),
    .mshr_match_index(mshr_match_index),
    .mshr_free_index (mshr_free_index),
    .pool_free_index (u_replay.free_index),
    .replay_found    (replay_found),
    .replay_index    (replay_index),
    .replay_mshr     (replay_mshr)
);
