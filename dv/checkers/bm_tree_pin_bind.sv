// Tree pin checker binding
bind bm_meta_cache bm_tree_pin_checker #(
    .SET_W(SET_W)
) u_tree_pin_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctrl_flush_i  (ctrl_flush_i),
    .ctrl_fail_i   (ctrl_fail_i),
    .tree_req_valid(cli_cache_req_valid_i[bm_pkg::META_CLIENT_TREE]),
    .tree_req      (cli_cache_req_i[bm_pkg::META_CLIENT_TREE]),
    .tree_req_ready(cache_cli_req_ready_o[bm_pkg::META_CLIENT_TREE]),
    .tree_rsp_valid(cache_cli_rsp_valid_o[bm_pkg::META_CLIENT_TREE]),
    .tree_rsp      (cache_cli_rsp_o[bm_pkg::META_CLIENT_TREE]),
    .fill_valid    (cache_mem_ar_valid_o),
    .fill          (cache_mem_ar_o),
    .fill_ready    (mem_cache_ar_ready_i),
    .verify_valid  (cache_tree_verify_valid_o),
    .verify_ready  (tree_cache_verify_ready_i),
    .update_valid  (cache_tree_update_valid_o),
    .update_ready  (tree_cache_update_ready_i),
    .verify_pass   (tree_cache_verify_pass_i),
    .update_pass   (tree_cache_update_pass_i)
);
