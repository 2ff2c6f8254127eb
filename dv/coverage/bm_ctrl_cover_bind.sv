// Binds the register-port cover points into every bm_ctrl
bind bm_ctrl bm_ctrl_cover u_bm_ctrl_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .psel_i   (psel_i),
    .penable_i(penable_i),
    .pwrite_i (pwrite_i),
    .pready_o (pready_o),
    .pslverr_o(pslverr_o)
);
