// Sequencer pick checker binding
bind bm_reenc_seq_pick bm_reenc_seq_pick_checker #(
    .NUM_REQS(NUM_REQS),
    .INDEX_W (INDEX_W)
) u_reenc_seq_pick_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear_i),
    .want_i (want_i),
    .take_i (take_i),
    .valid_o(valid_o),
    .index_o(index_o),
    .held_q (held_q)
);
