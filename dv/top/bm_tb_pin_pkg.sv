// Counts of the tree pin checker, read by the top-level tests
package bm_tb_pin_pkg;
  // Pinning probes that missed a node which a probe of the same launch attempt hit, in all and by
  // node
  int unsigned pin_drops;
  int unsigned pin_misses[logic [33:0]];

  // Cache fills and node inserts into the set of a pinned node while the pin was held
  int unsigned pinned_set_fills[logic [33:0]];

  // Pinning probes answered, and those that missed for any reason
  int unsigned pin_probes;
  int unsigned pin_probe_misses;

  // Cycles in which a node was pinned
  int unsigned pinned_cycles[logic [33:0]];

  function automatic int unsigned count(const ref int unsigned counts[logic [33:0]],
                                        input logic [33:0] line);
    return counts.exists(line) ? counts[line] : 0;
  endfunction
endpackage
