// Clock and reset of the top-level testbench
interface bm_tb_clock_if;
  logic clk;
  logic rst_n;
endinterface
