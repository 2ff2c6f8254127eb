// Eviction buffer of the metadata cache. A dirty victim is copied row by row out of its way into
// the buffer, then written back with one AW and four W beats, and its entry is freed at the B,
// so a later fill of the line always finds memory up to date. A dirty counter block or tree node
// is first streamed to the tree engine for its update walk, highest level first, and is locked
// from the start of the walk until its B, or dropped if the walk failed. Several walks may run at
// once. A miss that finds its line here before the walk or the write-back is chosen takes it back
// instead, and the rows are moved into the new way.
module bm_meta_evict
  import bm_pkg::*;
#(
    parameter  int unsigned SET_W   = 6,
    localparam int unsigned WAY_W   = $clog2(META_WAYS),
    localparam int unsigned ROW_W   = SET_W + BEAT_W,
    localparam int unsigned MSHR_W  = $clog2(NUM_MSHRS),
    localparam int unsigned ENTRY_W = $clog2(NUM_EVICT_ENTRIES),
    localparam int unsigned PIN_W   = $clog2(META_PIN_SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic fail_i,

    // Decision stage lookup
    input  logic                     query_valid_i,
    input  line_addr_t               query_line_i,
    output logic                     match_o,
    output logic       [ENTRY_W-1:0] match_index_o,
    output logic                     match_queued_o,
    output logic                     free_found_o,
    output logic       [ENTRY_W-1:0] free_index_o,

    // Decision stage commits
    input  logic                           alloc_valid_i,
    input  line_addr_t                     alloc_line_i,
    input  meta_class_e                    alloc_cls_i,
    input  logic        [TREE_LEVEL_W-1:0] alloc_level_i,
    input  logic        [       WAY_W-1:0] alloc_way_i,
    input  logic                           take_valid_i,
    input  logic        [     ENTRY_W-1:0] take_index_i,
    output logic                           freed_o,

    // Victim copies out of the data RAMs
    output logic                                 copy_valid_o,
    output logic [    WAY_W-1:0]                 copy_way_o,
    output logic [    ROW_W-1:0]                 copy_row_o,
    input  logic                                 copy_grant_i,
    input  logic [META_WAYS-1:0][AXI_DATA_W-1:0] ram_rdata_i,
    output logic                                 copy_done_valid_o,
    output logic [  ENTRY_W-1:0]                 copy_done_entry_o,

    // Take-back moves into the data RAMs
    input  logic                  move_start_i,
    input  logic [   ENTRY_W-1:0] move_entry_i,
    input  logic [     WAY_W-1:0] move_way_i,
    input  logic [     SET_W-1:0] move_set_i,
    input  logic [    MSHR_W-1:0] move_mshr_i,
    output logic                  move_busy_o,
    output logic                  move_valid_o,
    output logic [     WAY_W-1:0] move_way_o,
    output logic [     ROW_W-1:0] move_row_o,
    output logic [AXI_DATA_W-1:0] move_data_o,
    input  logic                  move_grant_i,
    output logic                  move_done_valid_o,
    output logic [    MSHR_W-1:0] move_done_mshr_o,

    // Update walks
    output logic                                                 cache_tree_update_valid_o,
    output line_addr_t                                           cache_tree_update_line_o,
    output logic       [     TREE_LEVEL_W-1:0]                   cache_tree_update_level_o,
    output logic       [          ENTRY_W-1:0]                   cache_tree_update_entry_o,
    input  logic                                                 tree_cache_update_ready_i,
    output logic                                                 cache_tree_line_valid_o,
    output logic       [       AXI_DATA_W-1:0]                   cache_tree_line_data_o,
    input  logic                                                 tree_cache_update_done_i,
    input  logic                                                 tree_cache_update_drop_i,
    input  logic       [          ENTRY_W-1:0]                   tree_cache_update_entry_i,
    input  logic                                                 tree_cache_update_hold_i,
    input  logic       [            PIN_W-1:0]                   tree_cache_update_slot_i,
    input  logic       [   META_PIN_SLOTS-1:0]                   tree_cache_slot_release_i,
    output logic       [   META_PIN_SLOTS-1:0]                   held_valid_o,
    output logic       [   META_PIN_SLOTS-1:0][     ENTRY_W-1:0] held_entry_o,
    input  logic                                                 alloc_held_i,
    input  logic       [            PIN_W-1:0]                   alloc_slot_i,
    input  logic                                                 held_release_i,
    input  logic       [            PIN_W-1:0]                   held_release_slot_i,
    output logic                                                 cache_tree_evict_free_o,
    input  logic                                                 tree_cache_update_pass_i,
    input  logic       [          ENTRY_W-1:0]                   tree_cache_update_pass_entry_i,
    input  logic                                                 tree_cache_walk_release_i,
    output logic       [NUM_EVICT_ENTRIES-1:0]                   cache_tree_update_wait_o,
    output line_addr_t [NUM_EVICT_ENTRIES-1:0]                   cache_tree_update_wait_line_o,
    output logic       [NUM_EVICT_ENTRIES-1:0][TREE_LEVEL_W-1:0] cache_tree_update_wait_level_o,
    input  logic       [NUM_EVICT_ENTRIES-1:0]                   tree_cache_update_prefer_i,

    // Memory
    output logic     cache_mem_aw_valid_o,
    output eng_cmd_t cache_mem_aw_o,
    input  logic     mem_cache_aw_ready_i,
    output logic     cache_mem_w_valid_o,
    output eng_w_t   cache_mem_w_o,
    input  logic     mem_cache_w_ready_i,
    input  logic     mem_cache_b_valid_i,
    input  eng_b_t   mem_cache_b_i,

    output logic       fault_valid_o,
    output line_addr_t fault_line_o,
    output logic       busy_o
);

  localparam int unsigned STORE_W = ENTRY_W + BEAT_W;
  localparam logic [BEAT_W-1:0] LAST_ROW = BEAT_W'(BEATS_PER_LINE - 1);


  evict_state_e [NUM_EVICT_ENTRIES-1:0] state_q;
  line_addr_t [NUM_EVICT_ENTRIES-1:0] line_q;
  meta_class_e [NUM_EVICT_ENTRIES-1:0] cls_q;
  logic [NUM_EVICT_ENTRIES-1:0][TREE_LEVEL_W-1:0] level_q;
  logic [NUM_EVICT_ENTRIES-1:0][WAY_W-1:0] way_q;

  logic [NUM_EVICT_ENTRIES-1:0] busy;
  logic [NUM_EVICT_ENTRIES-1:0] held_q;
  logic [NUM_EVICT_ENTRIES-1:0] keep_q;
  logic [NUM_EVICT_ENTRIES-1:0][PIN_W-1:0] held_slot_q;
  logic [NUM_EVICT_ENTRIES-1:0] line_match;
  logic [NUM_EVICT_ENTRIES-1:0] writable;
  logic [NUM_EVICT_ENTRIES-1:0] walkable;

  for (genvar e = 0; e < NUM_EVICT_ENTRIES; e++) begin : g_status
    // A freed entry can stay held for the update walk that wrote it, so that the walk's lowest
    // rebuilt node can push a dirty victim into it
    assign busy[e] = (state_q[e] != EVICT_FREE) || held_q[e];
    assign line_match[e] = (state_q[e] != EVICT_FREE) && (line_q[e] == query_line_i);
    // An entry that a request in the decision stage may take back this cycle waits. Node
    // operations never take a line back, so they are not counted here.
    assign writable[e] = ((state_q[e] == EVICT_QUEUED) || (state_q[e] == EVICT_WALKED))
        && !(query_valid_i && line_match[e]);
    assign walkable[e] = (state_q[e] == EVICT_WALK_WAIT) && !(query_valid_i && line_match[e]);
  end

  always_comb begin
    match_o = 1'b0;
    match_index_o = '0;
    free_found_o = 1'b0;
    free_index_o = '0;
    for (int e = NUM_EVICT_ENTRIES - 1; e >= 0; e--) begin
      if (line_match[e]) begin
        match_o = 1'b1;
        match_index_o = ENTRY_W'(e);
      end
      if (!busy[e]) begin
        free_found_o = 1'b1;
        free_index_o = ENTRY_W'(e);
      end
    end
  end

  assign match_queued_o = (state_q[match_index_o] == EVICT_QUEUED)
      || (state_q[match_index_o] == EVICT_WALK_WAIT);

  // Held entries, one at most per walk slot

  logic [ENTRY_W-1:0] alloc_index;

  always_comb begin
    held_valid_o = '0;
    held_entry_o = '0;
    for (int e = 0; e < NUM_EVICT_ENTRIES; e++) begin
      if (held_q[e]) begin
        held_valid_o[held_slot_q[e]] = 1'b1;
        held_entry_o[held_slot_q[e]] = ENTRY_W'(e);
      end
    end
  end

  assign alloc_index = alloc_held_i ? held_entry_o[alloc_slot_i] : free_index_o;

  // Line store

  logic store_read;
  logic [STORE_W-1:0] store_read_addr;
  logic [AXI_DATA_W-1:0] store_rdata;
  logic store_write;
  logic [STORE_W-1:0] store_write_addr;
  logic [AXI_DATA_W-1:0] store_wdata;

  bm_ram_1r1w #(
      .DEPTH(NUM_EVICT_ENTRIES * BEATS_PER_LINE),
      .WIDTH(AXI_DATA_W)
  ) u_store (
      .clk_i         (clk_i),
      .read_enable_i (store_read),
      .read_addr_i   (store_read_addr),
      .rdata_o       (store_rdata),
      .write_enable_i(store_write),
      .write_addr_i  (store_write_addr),
      .wdata_i       (store_wdata)
  );

  // Victim copy

  logic copy_active_q;
  logic [ENTRY_W-1:0] copy_entry_q;
  logic [WAY_W-1:0] copy_way_q;
  logic [SET_W-1:0] copy_set_q;
  logic [BEAT_W-1:0] copy_row_q;
  logic copy_reads_done_q;
  logic copy_data_valid_q;
  logic [BEAT_W-1:0] copy_data_row_q;
  logic copy_found;
  logic [ENTRY_W-1:0] copy_next;
  logic copy_start;
  logic copy_finish;

  always_comb begin
    copy_found = 1'b0;
    copy_next  = '0;
    for (int e = NUM_EVICT_ENTRIES - 1; e >= 0; e--) begin
      if (state_q[e] == EVICT_COPY) begin
        copy_found = 1'b1;
        copy_next  = ENTRY_W'(e);
      end
    end
  end

  assign copy_start  = !copy_active_q && copy_found;
  assign copy_finish = copy_data_valid_q && (copy_data_row_q == LAST_ROW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_active_q <= 1'b0;
      copy_reads_done_q <= 1'b0;
      copy_data_valid_q <= 1'b0;
    end else if (flush_i) begin
      copy_active_q <= 1'b0;
      copy_reads_done_q <= 1'b0;
      copy_data_valid_q <= 1'b0;
    end else begin
      if (copy_start || copy_finish) begin
        copy_active_q <= copy_start;
      end
      if (copy_start || (copy_grant_i && copy_row_q == LAST_ROW)) begin
        copy_reads_done_q <= !copy_start;
      end
      if (copy_grant_i || copy_data_valid_q) begin
        copy_data_valid_q <= copy_grant_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_row_q <= '0;
    end else if (copy_start || copy_grant_i) begin
      copy_row_q <= copy_start ? '0 : copy_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_start) begin
      copy_entry_q <= copy_next;
      copy_way_q   <= way_q[copy_next];
      copy_set_q   <= line_q[copy_next][SET_W-1:0];
    end
    if (copy_grant_i) begin
      copy_data_row_q <= copy_row_q;
    end
  end

  assign copy_valid_o = copy_active_q && !copy_reads_done_q;
  assign copy_way_o = copy_way_q;
  assign copy_row_o = {copy_set_q, copy_row_q};
  assign copy_done_valid_o = copy_finish;
  assign copy_done_entry_o = copy_entry_q;

  assign store_write = copy_data_valid_q;
  assign store_write_addr = {copy_entry_q, copy_data_row_q};
  assign store_wdata = ram_rdata_i[copy_way_q];

  // Write-back: one line at a time from AW to its last W beat, any number waiting for B

  logic aw_valid_q;
  eng_cmd_t aw_q;
  logic aw_fire;
  logic wb_active_q;
  logic [ENTRY_W-1:0] wb_entry_q;
  logic [BEAT_W-1:0] w_row_q;
  logic w_reads_done_q;
  logic w_valid_q;
  logic w_last_q;
  logic w_fire;
  logic w_read;
  logic wb_found;
  logic [ENTRY_W-1:0] wb_next;
  logic wb_start;
  logic b_here;
  logic [ENTRY_W-1:0] b_entry;

  always_comb begin
    wb_found = 1'b0;
    wb_next  = '0;
    for (int e = NUM_EVICT_ENTRIES - 1; e >= 0; e--) begin
      if (writable[e]) begin
        wb_found = 1'b1;
        wb_next  = ENTRY_W'(e);
      end
    end
  end

  assign wb_start = !aw_valid_q && !wb_active_q && wb_found && !fail_i;
  assign aw_fire  = aw_valid_q && mem_cache_aw_ready_i;

  // A write-back whose AW is still waiting in the memory port when the fail state starts is
  // withdrawn and its entry dropped. Its W beats cannot have left, because they follow the AW.
  logic wb_cancel;
  assign wb_cancel = fail_i && aw_valid_q && !mem_cache_aw_ready_i;
  assign w_fire = w_valid_q && mem_cache_w_ready_i;
  assign w_read = wb_active_q && !w_reads_done_q && (!w_valid_q || w_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      wb_active_q <= 1'b0;
      w_reads_done_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else if (flush_i || wb_cancel) begin
      aw_valid_q <= 1'b0;
      wb_active_q <= 1'b0;
      w_reads_done_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else begin
      if (wb_start || aw_fire) begin
        aw_valid_q <= wb_start;
      end
      if (wb_start || (w_fire && w_last_q)) begin
        wb_active_q <= wb_start;
      end
      if (wb_start || (w_read && w_row_q == LAST_ROW)) begin
        w_reads_done_q <= !wb_start;
      end
      if (w_read || w_fire) begin
        w_valid_q <= w_read;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_row_q <= '0;
    end else if (wb_start || w_read) begin
      w_row_q <= wb_start ? '0 : w_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_start) begin
      wb_entry_q <= wb_next;
      aw_q.index <= {1'b1, (ENG_INDEX_W - 1)'(wb_next)};
      aw_q.line_addr <= line_q[wb_next];
    end
    if (w_read) begin
      w_last_q <= (w_row_q == LAST_ROW);
    end
  end

  assign cache_mem_aw_valid_o = aw_valid_q;
  assign cache_mem_aw_o = aw_q;
  assign cache_mem_w_valid_o = w_valid_q;
  assign cache_mem_w_o.data = store_rdata;
  assign cache_mem_w_o.last = w_last_q;

  assign b_here = mem_cache_b_valid_i && mem_cache_b_i.index[ENG_INDEX_W-1];
  assign b_entry = mem_cache_b_i.index[ENTRY_W-1:0];

  assign fault_valid_o = b_here && (mem_cache_b_i.resp != AXI_RESP_OKAY);
  assign fault_line_o = line_q[b_entry];

  // Take-back move

  logic move_active_q;
  logic move_loading_q;
  logic move_loaded_q;
  logic [ENTRY_W-1:0] move_entry_q;
  logic [WAY_W-1:0] move_way_q;
  logic [SET_W-1:0] move_set_q;
  logic [MSHR_W-1:0] move_mshr_q;
  logic [BEAT_W-1:0] move_row_q;
  logic [AXI_DATA_W-1:0] move_data_q;
  logic move_read;
  logic move_finish;

  // The write-back owns the read data while its beat waits, so a move reads only around it
  assign move_read = move_active_q && !move_loading_q && !move_loaded_q && !w_read
      && !(w_valid_q && !w_fire);
  assign move_finish = move_grant_i && (move_row_q == LAST_ROW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_active_q  <= 1'b0;
      move_loading_q <= 1'b0;
      move_loaded_q  <= 1'b0;
    end else if (flush_i) begin
      move_active_q  <= 1'b0;
      move_loading_q <= 1'b0;
      move_loaded_q  <= 1'b0;
    end else begin
      if (move_start_i || move_finish) begin
        move_active_q <= move_start_i;
      end
      if (move_read || move_loading_q) begin
        move_loading_q <= move_read;
      end
      if (move_loading_q || move_grant_i) begin
        move_loaded_q <= move_loading_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_row_q <= '0;
    end else if (move_start_i || move_grant_i) begin
      move_row_q <= move_start_i ? '0 : move_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_start_i) begin
      move_entry_q <= move_entry_i;
      move_way_q   <= move_way_i;
      move_set_q   <= move_set_i;
      move_mshr_q  <= move_mshr_i;
    end
    if (move_loading_q) begin
      move_data_q <= store_rdata;
    end
  end

  assign move_busy_o = move_active_q;
  assign move_valid_o = move_loaded_q;
  assign move_way_o = move_way_q;
  assign move_row_o = {move_set_q, move_row_q};
  assign move_data_o = move_data_q;
  assign move_done_valid_o = move_finish;
  assign move_done_mshr_o = move_mshr_q;

  // Update walks: offer the waiting entry highest in the tree, oldest first among equals, then
  // stream its rows to the tree engine in the read cycles that the write-back and the moves leave
  // free. The next offer waits until the last row has gone, so the rows of one line never mix with
  // another's.

  logic [NUM_EVICT_ENTRIES-1:0][NUM_EVICT_ENTRIES-1:0] older_q;
  logic [NUM_EVICT_ENTRIES-1:0] walk_candidate;
  logic [NUM_EVICT_ENTRIES-1:0] passed_q;
  logic evict_free_q;
  logic [NUM_EVICT_ENTRIES-1:0] walk_beaten;
  logic walk_found;
  logic [ENTRY_W-1:0] walk_next;
  logic walk_active_q;
  logic [ENTRY_W-1:0] walk_entry_q;
  logic [BEAT_W-1:0] walk_row_q;
  logic walk_reads_done_q;
  logic walk_beat_q;
  logic walk_read;
  logic walk_stream_done;

  // The tree engine names the oldest waiting entry and the entries on its path, and those are
  // offered before the others
  logic [NUM_EVICT_ENTRIES-1:0] walk_open;
  logic [NUM_EVICT_ENTRIES-1:0] walk_preferred;

  assign walk_open = walkable & ~passed_q & {NUM_EVICT_ENTRIES{!walk_active_q && !fail_i}};
  assign walk_preferred = walk_open & tree_cache_update_prefer_i;
  assign walk_candidate = (|walk_preferred) ? walk_preferred : walk_open;

  // Handed back by the tree engine until a node's entry frees or a walk releases its claims. The
  // highest entry can be blocked by a claim while entries under other nodes could start, so we
  // offer those meanwhile. An entry below a blocked one that needs its line is blocked in turn.
  logic retry;
  assign retry = evict_free_q || tree_cache_walk_release_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (flush_i) begin
      passed_q <= '0;
    end else begin
      for (int e = 0; e < NUM_EVICT_ENTRIES; e++) begin
        if (retry || state_q[e] != EVICT_WALK_WAIT) begin
          passed_q[e] <= 1'b0;
        end else if (tree_cache_update_pass_i
            && tree_cache_update_pass_entry_i == ENTRY_W'(e)) begin
          passed_q[e] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_EVICT_ENTRIES; e++) begin
      walk_beaten[e] = 1'b0;
      for (int f = 0; f < NUM_EVICT_ENTRIES; f++) begin
        if (f != e && walk_candidate[f] && ((level_q[f] > level_q[e])
            || (level_q[f] == level_q[e] && older_q[f][e]))) begin
          walk_beaten[e] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    walk_found = 1'b0;
    walk_next  = '0;
    for (int e = NUM_EVICT_ENTRIES - 1; e >= 0; e--) begin
      if (walk_candidate[e] && !walk_beaten[e]) begin
        walk_found = 1'b1;
        walk_next  = ENTRY_W'(e);
      end
    end
  end

  // Age order: a new entry is younger than every other
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (alloc_valid_i) begin
      for (int e = 0; e < NUM_EVICT_ENTRIES; e++) begin
        if (alloc_index == ENTRY_W'(e)) begin
          older_q[e] <= '0;
        end else begin
          older_q[e][alloc_index] <= 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_EVICT_ENTRIES; e++) begin : g_wait
    assign cache_tree_update_wait_o[e] = (state_q[e] == EVICT_WALK_WAIT);
  end
  assign cache_tree_update_wait_line_o = line_q;
  assign cache_tree_update_wait_level_o = level_q;

  assign cache_tree_update_valid_o = walk_found;
  assign cache_tree_update_line_o = line_q[walk_next];
  assign cache_tree_update_level_o = level_q[walk_next];
  assign cache_tree_update_entry_o = walk_next;

  assign walk_read = walk_active_q && !walk_reads_done_q && !w_read && !move_read
      && !(w_valid_q && !w_fire);
  assign walk_stream_done = walk_beat_q && walk_reads_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_beat_q <= 1'b0;
    end else if (flush_i) begin
      walk_beat_q <= 1'b0;
    end else if (walk_read || walk_beat_q) begin
      walk_beat_q <= walk_read;
    end
  end

  // The tree engine's ready comes late in the cycle, and the hold buffers at the input delay it
  // further. Every register behind it therefore gets its next value for a taken and for a refused
  // offer from early signals alone, and the ready only chooses between the two. Both values are
  // kept as nets, so that synthesis does not fold the ready back into the logic in front of them.
  (* keep *) logic walk_active_held;
  (* keep *) logic walk_active_taken;
  (* keep *) logic walk_reads_done_held;
  (* keep *) logic walk_reads_done_taken;
  (* keep *) logic [BEAT_W-1:0] walk_row_held;
  (* keep *) logic [BEAT_W-1:0] walk_row_taken;
  (* keep *) logic [ENTRY_W-1:0] walk_entry_taken;

  assign walk_active_held = !flush_i && walk_active_q && !walk_stream_done;
  assign walk_active_taken = !flush_i && (walk_found || (walk_active_q && !walk_stream_done));
  assign walk_reads_done_held = !flush_i && (walk_reads_done_q
      || (walk_read && walk_row_q == LAST_ROW));
  assign walk_reads_done_taken = walk_reads_done_held && !walk_found;
  assign walk_row_held = walk_read ? walk_row_q + 1'b1 : walk_row_q;
  assign walk_row_taken = walk_found ? '0 : walk_row_held;
  assign walk_entry_taken = walk_found ? walk_next : walk_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_reads_done_q <= 1'b0;
      walk_row_q <= '0;
    end else if (tree_cache_update_ready_i) begin
      walk_active_q <= walk_active_taken;
      walk_reads_done_q <= walk_reads_done_taken;
      walk_row_q <= walk_row_taken;
    end else begin
      walk_active_q <= walk_active_held;
      walk_reads_done_q <= walk_reads_done_held;
      walk_row_q <= walk_row_held;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tree_cache_update_ready_i) begin
      walk_entry_q <= walk_entry_taken;
    end
  end

  assign cache_tree_line_valid_o = walk_beat_q;
  assign cache_tree_line_data_o = store_rdata;

  assign store_read = w_read || move_read || walk_read;
  always_comb begin
    store_read_addr = {move_entry_q, move_row_q};
    if (w_read) begin
      store_read_addr = {wb_entry_q, w_row_q};
    end else if (walk_read) begin
      store_read_addr = {walk_entry_q, walk_row_q};
    end
  end

  // Entries

  for (genvar e = 0; e < NUM_EVICT_ENTRIES; e++) begin : g_entry
    logic alloc_here;
    logic take_here;
    logic copy_done_here;
    logic wb_here;
    logic b_done_here;
    logic cancel_here;
    logic move_done_here;
    logic offer_here;
    logic walk_done_here;
    (* keep *) evict_state_e state_held;
    (* keep *) evict_state_e state_taken;

    assign offer_here = walk_found && (walk_next == ENTRY_W'(e));
    assign walk_done_here = tree_cache_update_done_i && (tree_cache_update_entry_i == ENTRY_W'(e));
    assign alloc_here = alloc_valid_i && (alloc_index == ENTRY_W'(e));
    assign take_here = take_valid_i && (take_index_i == ENTRY_W'(e));
    assign copy_done_here = copy_finish && (copy_entry_q == ENTRY_W'(e));
    assign wb_here = wb_start && (wb_next == ENTRY_W'(e));
    assign b_done_here = b_here && (b_entry == ENTRY_W'(e));
    assign cancel_here = wb_cancel && (wb_entry_q == ENTRY_W'(e));
    assign move_done_here = move_finish && (move_entry_q == ENTRY_W'(e));

    // Next state if the offer is refused
    always_comb begin
      state_held = state_q[e];
      unique case (state_q[e])
        EVICT_FREE:  if (alloc_here) state_held = EVICT_COPY;
        EVICT_COPY: begin
          if (copy_done_here) begin
            state_held = (cls_q[e] == META_CLASS_MAC) ? EVICT_QUEUED : EVICT_WALK_WAIT;
          end
        end
        EVICT_WALK_WAIT: begin
          if (take_here) begin
            state_held = EVICT_TAKE;
          end else if (fail_i) begin
            state_held = EVICT_FREE;
          end
        end
        EVICT_WALK: begin
          if (walk_done_here) begin
            state_held = tree_cache_update_drop_i ? EVICT_FREE : EVICT_WALKED;
          end
        end
        EVICT_QUEUED: begin
          if (take_here) begin
            state_held = EVICT_TAKE;
          end else if (wb_here) begin
            state_held = EVICT_WRITE;
          end else if (fail_i) begin
            state_held = EVICT_FREE;
          end
        end
        // The tree already holds this content, so it goes to memory before any later change
        EVICT_WALKED: begin
          if (wb_here) begin
            state_held = EVICT_WRITE;
          end else if (fail_i) begin
            state_held = EVICT_FREE;
          end
        end
        EVICT_WRITE: if (b_done_here || cancel_here) state_held = EVICT_FREE;
        EVICT_TAKE:  if (move_done_here) state_held = EVICT_FREE;
        default:     state_held = EVICT_FREE;
      endcase
      if (flush_i) begin
        state_held = EVICT_FREE;
      end
    end

    // Only a waiting entry is offered, and a take-back in the same cycle wins over the walk
    assign state_taken = (offer_here && !take_here && !flush_i) ? EVICT_WALK : state_held;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[e] <= EVICT_FREE;
      end else begin
        state_q[e] <= tree_cache_update_ready_i ? state_taken : state_held;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        line_q[e]  <= alloc_line_i;
        cls_q[e]   <= alloc_cls_i;
        level_q[e] <= alloc_level_i;
        way_q[e]   <= alloc_way_i;
      end
    end
  end

  // The fail state drops every entry whose walk or write-back has not started, and a failed walk
  // its own
  logic fail_drop;

  always_comb begin
    fail_drop = 1'b0;
    for (int e = 0; e < NUM_EVICT_ENTRIES; e++) begin
      if (state_q[e] == EVICT_QUEUED || state_q[e] == EVICT_WALK_WAIT
          || state_q[e] == EVICT_WALKED) begin
        fail_drop = fail_i;
      end
    end
  end

  // Held entries end at the victim's allocation, the insert, the slot's release or the fail
  // state
  logic [NUM_EVICT_ENTRIES-1:0] held_end;

  for (genvar e = 0; e < NUM_EVICT_ENTRIES; e++) begin : g_held
    logic keep_set;
    logic held_set;
    assign keep_set = tree_cache_update_done_i && tree_cache_update_hold_i
        && !tree_cache_update_drop_i && (tree_cache_update_entry_i == ENTRY_W'(e));
    assign held_set = keep_q[e] && b_here && (b_entry == ENTRY_W'(e));
    assign held_end[e] = held_q[e] && (fail_i
        || (alloc_valid_i && alloc_held_i && alloc_index == ENTRY_W'(e))
        || (held_release_i && held_release_slot_i == held_slot_q[e])
        || tree_cache_slot_release_i[held_slot_q[e]]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        keep_q[e] <= 1'b0;
        held_q[e] <= 1'b0;
      end else if (flush_i) begin
        keep_q[e] <= 1'b0;
        held_q[e] <= 1'b0;
      end else begin
        // A walk that ends before the B, aborted, no longer wants the entry
        if (keep_set || state_q[e] == EVICT_FREE || tree_cache_slot_release_i[held_slot_q[e]]) begin
          keep_q[e] <= keep_set;
        end
        if (held_set || held_end[e]) begin
          held_q[e] <= held_set && !fail_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (keep_set) begin
        held_slot_q[e] <= tree_cache_update_slot_i;
      end
    end
  end

  assign freed_o = b_here || move_finish || fail_drop || wb_cancel
      || (tree_cache_update_done_i && tree_cache_update_drop_i) || (|held_end);

  // Walks waiting on an outstanding line probe again after this. Only a node can be outstanding
  // on a path, so the entries of counter blocks and MAC lines do not count.
  logic node_freed;
  assign node_freed = (b_here && cls_q[b_entry] == META_CLASS_TREE)
      || (wb_cancel && cls_q[wb_entry_q] == META_CLASS_TREE) || fail_drop
      || (tree_cache_update_done_i && tree_cache_update_drop_i
          && cls_q[tree_cache_update_entry_i] == META_CLASS_TREE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_free_q <= 1'b0;
    end else if (node_freed || evict_free_q) begin
      evict_free_q <= node_freed;
    end
  end

  assign cache_tree_evict_free_o = evict_free_q;

  assign busy_o = (|busy) || aw_valid_q || wb_active_q || w_valid_q || walk_active_q
      || evict_free_q;

endmodule
