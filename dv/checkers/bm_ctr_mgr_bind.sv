// Counter manager checker binding
bind bm_ctr_mgr bm_ctr_mgr_checker u_ctr_mgr_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .trk_ctr_valid_i      (trk_ctr_valid_i),
    .trk_ctr_req_i        (trk_ctr_req_i),
    .ctr_trk_ready_o      (ctr_trk_ready_o),
    .ctr_trk_valid_o      (ctr_trk_valid_o),
    .ctr_trk_rsp_o        (ctr_trk_rsp_o),
    .ctr_cache_req_valid_o(ctr_cache_req_valid_o),
    .ctr_cache_req_o      (ctr_cache_req_o),
    .cache_ctr_req_ready_i(cache_ctr_req_ready_i),
    .cache_ctr_rsp_valid_i(cache_ctr_rsp_valid_i),
    .cache_ctr_rsp_i      (cache_ctr_rsp_i),
    .ctr_ctrl_busy_o      (ctr_ctrl_busy_o),
    .cache_req_issue      (write_issue || in_issue || prefetch_issue),
    .eval_valid_q         (eval_valid_q),
    .respond_found        (respond_found),
    .clock_enable         (clock_enable)
);
