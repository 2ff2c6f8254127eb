// Configuration registers of the request tracker. The protect bit, the region and metadata
// addresses, and the masks and bounds derived from them, are held here. The configuration
// changes only in bypass mode, and every arbitration and address path of the trackers then
// starts at a register instead of at the control port.
module bm_trk_cfg
  import bm_pkg::*;
  import bm_trk_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  cfg_t     cfg_i,
    output trk_cfg_t trk_cfg_o
);

  // Derived values

  trk_cfg_t held_next;
  trk_cfg_t held_q;

  // The metadata area ends after the last tree level below the root, which holds 2, 4 or 8
  // nodes depending on the region size.
  always_comb begin
    line_addr_t last_level_nodes;
    line_addr_t meta_end_line;
    case (cfg_i.region_log2)
      6'd27, 6'd30, 6'd33: last_level_nodes = LINE_ADDR_W'(8);
      6'd28, 6'd31, 6'd34: last_level_nodes = LINE_ADDR_W'(2);
      default: last_level_nodes = LINE_ADDR_W'(4);
    endcase
    meta_end_line = last_level_nodes;
    for (int level = 1; level < TREE_DEPTH_MAX; level++) begin
      if (cfg_i.tree_depth == TREE_LEVEL_W'(level + 1)) begin
        meta_end_line = cfg_i.tree_base_line[level] + last_level_nodes;
      end
    end

    held_next.protect = cfg_i.protect;
    held_next.fail = 1'b0;
    held_next.fail_held = cfg_i.fail;
    held_next.region_base = cfg_i.region_base;
    held_next.region_mask = {AXI_ADDR_W{1'b1}} << cfg_i.region_log2;
    held_next.region_line_mask =
        ~({LINE_ADDR_W{1'b1}} << (cfg_i.region_log2 - REGION_LOG2_W'(LINE_OFFSET_W)));
    held_next.meta_base_line = cfg_i.meta_base[AXI_ADDR_W-1:LINE_OFFSET_W];
    held_next.meta_end_line = meta_end_line;
    held_next.mac_base_line = cfg_i.mac_base_line;
  end

  // Held copy. It loads in every cycle, which gives the same value as loading only on a change,
  // because the wide compare of such an enable was the slowest path of the unit's layout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  // The protect bit is held too. It changes only while control accepts no request, and the
  // registered ready of the intake already keeps the first cycle after a change free of
  // requests. The fail bit must act in its first cycle and stays direct, and a held copy a
  // cycle late serves the arbitration of data reads.
  always_comb begin
    trk_cfg_o = held_q;
    trk_cfg_o.fail = cfg_i.fail;
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.meta_base[LINE_OFFSET_W-1:0], cfg_i.ctr_base_line};

endmodule
