// Cover points of the write-back tree seen on the downstream port, bound into bm_top
module bm_tree_wb_cover
  import bm_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              m_axi_awvalid_o,
    input logic              m_axi_awready_i,
    input logic [M_ID_W-1:0] m_axi_awid_o,
    input logic              m_axi_bvalid_i,
    input logic              m_axi_bready_o,
    input logic [M_ID_W-1:0] m_axi_bid_i
);

  localparam int unsigned ENGINE_IDS = 2 ** M_ID_W;

  // Engine writes outstanding, with the order of their AWs
  int unsigned aw_count;
  int unsigned node_writes_out;
  int unsigned aw_order[ENGINE_IDS];
  bit engine_out[ENGINE_IDS];

  function automatic bit is_node_write(logic [M_ID_W-1:0] id);
    return id[M_ID_W-1] && id[M_ID_W-2-:3] == 3'd1;
  endfunction

  // A B for an engine write while an older engine write still waits for its own
  function automatic bit older_waiting(logic [M_ID_W-1:0] id);
    for (int i = 0; i < ENGINE_IDS; i++) if (engine_out[i] && aw_order[i] < aw_order[id]) return 1;
    return 0;
  endfunction

  covergroup tree_wb_cg with function sample (
      int unsigned outstanding, bit engine_b, bit reordered
  );
    option.per_instance = 1;
    node_writes_outstanding: coverpoint outstanding iff (!engine_b) {
      bins one = {1}; bins two = {2}; bins three = {3}; bins four_or_more = {[4 : $]};
    }
    engine_b_order: coverpoint reordered iff (engine_b) {
      bins in_order = {1'b0}; bins reordered = {1'b1};
    }
  endgroup

  tree_wb_cg tree_wb_cover = new();

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count = 0;
      node_writes_out = 0;
      foreach (engine_out[i]) engine_out[i] = 0;
    end else begin
      if (m_axi_bvalid_i && m_axi_bready_o && m_axi_bid_i[M_ID_W-1]) begin
        tree_wb_cover.sample(node_writes_out, 1'b1, older_waiting(m_axi_bid_i));
        engine_out[m_axi_bid_i] = 0;
        if (is_node_write(m_axi_bid_i) && node_writes_out > 0) node_writes_out--;
      end
      if (m_axi_awvalid_o && m_axi_awready_i && m_axi_awid_o[M_ID_W-1]) begin
        engine_out[m_axi_awid_o] = 1;
        aw_order[m_axi_awid_o]   = aw_count++;
        if (is_node_write(m_axi_awid_o)) begin
          node_writes_out++;
          tree_wb_cover.sample(node_writes_out, 1'b0, 1'b0);
        end
      end
    end
  end
endmodule
