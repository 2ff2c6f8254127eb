// Request tracker response-time checker binding. The formal bounds (8 to 52 cycles by request
// kind) hold only when every side answers in the next cycle. The testbench's memory and engines
// answer far later, so the bound here is the one the running test sets.
bind bm_req_tracker bm_req_tracker_progress_checker u_req_tracker_progress_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_axi_arvalid_i(s_axi_arvalid_i),
    .s_axi_arready_o(s_axi_arready_o),
    .s_axi_arid_i   (s_axi_arid_i),
    .s_axi_rvalid_o (s_axi_rvalid_o),
    .s_axi_rready_i (s_axi_rready_i),
    .s_axi_rid_o    (s_axi_rid_o),
    .s_axi_rlast_o  (s_axi_rlast_o),
    .s_axi_awvalid_i(s_axi_awvalid_i),
    .s_axi_awready_o(s_axi_awready_o),
    .s_axi_awid_i   (s_axi_awid_i),
    .s_axi_bvalid_o (s_axi_bvalid_o),
    .s_axi_bready_i (s_axi_bready_i),
    .s_axi_bid_o    (s_axi_bid_o)
);
