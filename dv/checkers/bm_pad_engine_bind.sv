// Pad engine checker binding
bind bm_pad_engine bm_pad_engine_checker u_pad_engine_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ctrl_pad_key_load_i (ctrl_pad_key_load_i),
    .ctrl_pad_zeroize_i  (ctrl_pad_zeroize_i),
    .pad_ctrl_key_ready_o(pad_ctrl_key_ready_o),
    .req_pad_valid_i     (req_pad_valid_i),
    .req_pad_dest_i      (req_pad_req_i.dest),
    .pad_req_ready_o     (pad_req_ready_o),
    .pad_rsp_valid_o     (pad_rsp_valid_o),
    .pad_rsp_o           (pad_rsp_o),
    .pad_ctrl_busy_o     (pad_ctrl_busy_o),
    .key_busy            (key_busy),
    .stage_enable        (stage_enable),
    .pad_stage_valid_q   (pad_stage_valid_q),
    .pad_stage_state_q   (pad_stage_state_q),
    .round_keys          (round_keys),
    .clock_enable        (clock_enable)
);
