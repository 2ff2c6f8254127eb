// Test-plan cover points of the register port, bound into bm_ctrl
module bm_ctrl_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic pready_o,
    input logic pslverr_o
);

  logic apb_error;

  assign apb_error = rst_ni && psel_i && penable_i && pready_o && pslverr_o;

  covergroup apb_cg @(posedge clk_i);
    option.per_instance = 1;
    read_error: coverpoint apb_error && !pwrite_i {bins hit = {1'b1};}
    write_error: coverpoint apb_error && pwrite_i {bins hit = {1'b1};}
  endgroup

  apb_cg apb_cover = new();

endmodule
