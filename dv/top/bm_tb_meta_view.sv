// Read-only view of the metadata cache for the top-level testbench. It reads the valid, dirty and
// owner flags and the tag RAM of bm_meta_lookup, the data RAMs of its four ways, and the entry
// states and lines of bm_meta_evict, all through the flop models of the RAM wrappers.
module bm_tb_meta_view
  import bm_pkg::*;
#(
    parameter int unsigned SET_W = 6
);

  localparam int unsigned LINE_TAG_W = LINE_ADDR_W - SET_W;
  localparam int unsigned TAG_FIELD_W = TREE_LEVEL_W + LINE_TAG_W;

  function automatic logic [AXI_DATA_W-1:0] data_row(int unsigned way, int unsigned row);
    unique case (way)
      0: return bm_meta_cache.u_lookup.g_ram[0].u_data.g_flops.memory_q[row];
      1: return bm_meta_cache.u_lookup.g_ram[1].u_data.g_flops.memory_q[row];
      2: return bm_meta_cache.u_lookup.g_ram[2].u_data.g_flops.memory_q[row];
      default: return bm_meta_cache.u_lookup.g_ram[3].u_data.g_flops.memory_q[row];
    endcase
  endfunction

  // A way filled by a miss register or taken by a node insert is not complete yet
  function automatic bit get_line(input bit [33:0] line_addr, output bit dirty,
                                  output bit [511:0] data);
    logic [SET_W-1:0] set;
    logic [META_WAYS*TAG_FIELD_W-1:0] tags;
    set   = line_addr[SET_W-1:0];
    tags  = bm_meta_cache.u_lookup.u_tags.g_flops.memory_q[set];
    dirty = 1'b0;
    data  = '0;
    for (int unsigned w = 0; w < META_WAYS; w++) begin
      if (bm_meta_cache.u_lookup.valid_q[set][w] && !bm_meta_cache.u_lookup.owned_q[set][w]
          && tags[w*TAG_FIELD_W+:LINE_TAG_W] == line_addr[LINE_ADDR_W-1:SET_W]) begin
        dirty = bm_meta_cache.u_lookup.dirty_q[set][w];
        for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
          data[b*AXI_DATA_W+:AXI_DATA_W] = data_row(w, set * BEATS_PER_LINE + b);
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit in_evict(input bit [33:0] line_addr);
    for (int unsigned e = 0; e < NUM_EVICT_ENTRIES; e++) begin
      if (bm_meta_cache.u_evict.busy[e] && bm_meta_cache.u_evict.line_q[e] == line_addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Way w of a set: complete and valid, with its dirty bit and line
  function automatic bit way_line(input int unsigned set, input int unsigned way, output bit dirty,
                                  output bit [33:0] line_addr);
    logic [META_WAYS*TAG_FIELD_W-1:0] tags;
    tags = bm_meta_cache.u_lookup.u_tags.g_flops.memory_q[set];
    line_addr = {tags[way*TAG_FIELD_W+:LINE_TAG_W], SET_W'(set)};
    dirty = bm_meta_cache.u_lookup.dirty_q[set][way];
    return bm_meta_cache.u_lookup.valid_q[set][way] && !bm_meta_cache.u_lookup.owned_q[set][way];
  endfunction

  // Entry e of the eviction buffer, busy or not, with its line
  function automatic bit evict_entry(input int unsigned e, output bit [33:0] line_addr);
    line_addr = bm_meta_cache.u_evict.line_q[e];
    return bm_meta_cache.u_evict.busy[e];
  endfunction

  function automatic int unsigned sets();
    return 2 ** SET_W;
  endfunction

endmodule

bind bm_meta_cache bm_tb_meta_view #(.SET_W(SET_W)) u_tb_meta_view ();
