// Counts pad requests the pad engine takes, for the pads-per-beat test
module bm_tb_pad_probe (
    input logic clk_i,
    input logic valid_i,
    input logic ready_i
);
  always @(posedge clk_i) if (valid_i && ready_i) bm_tb_pkg::pad_requests++;
endmodule

bind bm_pad_engine bm_tb_pad_probe u_tb_pad_probe (
    .clk_i  (clk_i),
    .valid_i(req_pad_valid_i),
    .ready_i(pad_req_ready_o)
);
