// Read-only view of the tree engine's root and of the requests that wait for walks
module bm_tb_tree_view
  import bm_pkg::*;
(
    input logic       [       TREE_ARITY-1:0][TAG_W-1:0] root_i,
    input logic       [        NUM_MSHRS-1:0]            verify_wait_i,
    input line_addr_t [        NUM_MSHRS-1:0]            verify_wait_line_i,
    input logic       [NUM_EVICT_ENTRIES-1:0]            update_wait_i,
    input line_addr_t [NUM_EVICT_ENTRIES-1:0]            update_wait_line_i
);

  function automatic logic [TAG_W-1:0] root_entry(int unsigned k);
    return root_i[k];
  endfunction

  // Requester r: miss registers first, then eviction entries
  function automatic bit waiting(input int unsigned r, output bit [33:0] line_addr);
    if (r < NUM_MSHRS) begin
      line_addr = verify_wait_line_i[r];
      return verify_wait_i[r];
    end
    line_addr = update_wait_line_i[r-NUM_MSHRS];
    return update_wait_i[r-NUM_MSHRS];
  endfunction

endmodule

bind bm_tree_engine bm_tb_tree_view u_tb_tree_view (
    .root_i            (root_q),
    .verify_wait_i     (cache_tree_verify_wait_i),
    .verify_wait_line_i(cache_tree_verify_wait_line_i),
    .update_wait_i     (cache_tree_update_wait_i),
    .update_wait_line_i(cache_tree_update_wait_line_i)
);
