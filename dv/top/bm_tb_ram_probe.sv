// Reports the enables of one RAM wrapper to the power tests
module bm_tb_ram_probe (
    input logic clk_i,
    input logic enable_i
);
  string name;

  initial begin
    name = $sformatf("%m");
    bm_tb_power_pkg::watch(name);
  end

  always @(negedge clk_i) if (enable_i !== 1'b0) bm_tb_power_pkg::enabled(name);
endmodule

bind bm_ram_1rw bm_tb_ram_probe u_tb_ram_probe (
    .clk_i   (clk_i),
    .enable_i(enable_i)
);

bind bm_ram_1r1w bm_tb_ram_probe u_tb_ram_probe (
    .clk_i   (clk_i),
    .enable_i(read_enable_i || write_enable_i)
);
