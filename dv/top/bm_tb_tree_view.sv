// Read-only view of the tree engine's root for the top-level testbench
module bm_tb_tree_view
  import bm_pkg::*;
(
    input logic [TREE_ARITY-1:0][TAG_W-1:0] root_i
);

  function automatic logic [TAG_W-1:0] root_entry(int unsigned k);
    return root_i[k];
  endfunction

endmodule

bind bm_tree_engine bm_tb_tree_view u_tb_tree_view (.root_i(root_q));
