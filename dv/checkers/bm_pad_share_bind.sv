// Pad share checker binding
bind bm_pad_share bm_pad_share_checker u_pad_share_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .trk_pad_valid_i(trk_pad_valid_i),
    .trk_pad_req_i  (trk_pad_req_i),
    .pad_trk_ready_o(pad_trk_ready_o),
    .seq_pad_valid_i(seq_pad_valid_i),
    .seq_pad_req_i  (seq_pad_req_i),
    .pad_seq_ready_o(pad_seq_ready_o),
    .req_pad_valid_o(req_pad_valid_o),
    .req_pad_req_o  (req_pad_req_o),
    .pad_req_ready_i(pad_req_ready_i)
);
