// Classes of the top-level testbench
package bm_tb_pkg;
  typedef class bm_tb_scoreboard;

  // Lint does not follow class members that other classes reach through handles,
  // and each included file groups a few small classes.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off UNDRIVEN
  // verilator lint_off DECLFILENAME

  `include "bm_tb_base.svh"
  `include "bm_tb_crypto.svh"
  `include "bm_tb_memory.svh"
  `include "bm_tb_master.svh"
  `include "bm_tb_ports.svh"
  `include "bm_tb_scoreboard.svh"
  `include "bm_tb_env.svh"
  `include "bm_tb_tests.svh"
endpackage
