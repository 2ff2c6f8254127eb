// Classes of the top-level testbench
package bm_tb_pkg;
  typedef class bm_tb_scoreboard;

  // Lint does not follow class members that other classes reach through handles,
  // and each included file groups a few small classes.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off UNDRIVEN
  // verilator lint_off DECLFILENAME

  `include "bm_tb_base.svh"

  // On-chip tree state for the testbench. tb_top supplies the implementation, which reaches the
  // views bound into the metadata cache and the tree engine by hierarchical reference.
  virtual class bm_tb_tree_view;
    pure virtual function bit get_line(line_t line, output bit dirty, output line_data_t data);
    pure virtual function bit in_evict(line_t line);
    pure virtual function bit [63:0] root_entry(int k);

    // Eviction-buffer entries and the cache's set count, for the progress tests
    virtual function bit evict_entry(int e, output line_t line);
      line = '0;
      return 0;
    endfunction

    virtual function int unsigned sets();
      return 0;
    endfunction

    virtual function bit way_line(int set, int way, output bit dirty, output line_t line);
      dirty = 0;
      line  = '0;
      return 0;
    endfunction

    // Walk request r (miss registers 0 to 7, then eviction entries 0 to 7) waiting, with its line
    virtual function bit waiting(int r, output line_t line);
      line = '0;
      return 0;
    endfunction
  endclass

  bm_tb_tree_view tree_view;

  `include "bm_tb_crypto.svh"
  `include "bm_tb_memory.svh"
  `include "bm_tb_master.svh"
  `include "bm_tb_ports.svh"
  `include "bm_tb_scoreboard.svh"
  `include "bm_tb_env.svh"
  `include "bm_tb_tree_check.svh"
  `include "bm_tb_tests.svh"
endpackage
