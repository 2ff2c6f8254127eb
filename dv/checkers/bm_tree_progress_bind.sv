// Tree progress checker binding
bind bm_tree_engine bm_tree_progress_checker u_tree_progress_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .cfg_i                    (cfg_i),
    .ctrl_flush_i             (ctrl_flush_i),
    .ctrl_zeroize_i           (ctrl_zeroize_i),
    .cache_tree_verify_wait_i (cache_tree_verify_wait_i),
    .cache_tree_update_wait_i (cache_tree_update_wait_i),
    .cache_tree_verify_valid_i(cache_tree_verify_valid_i),
    .cache_tree_verify_mshr_i (cache_tree_verify_mshr_i),
    .tree_cache_verify_ready_o(tree_cache_verify_ready_o),
    .cache_tree_update_valid_i(cache_tree_update_valid_i),
    .cache_tree_update_entry_i(cache_tree_update_entry_i),
    .tree_cache_update_ready_o(tree_cache_update_ready_o),
    .launch_attempt_i         (launch_attempt)
);
