// Formal harness of the metadata cache's miss registers with a free decision stage and memory
module bm_meta_mshr_props
  import bm_pkg::*;
#(
    parameter  int unsigned SET_W   = 2,
    localparam int unsigned WAY_W   = $clog2(META_WAYS),
    localparam int unsigned ROW_W   = SET_W + BEAT_W,
    localparam int unsigned MSHR_W  = $clog2(NUM_MSHRS),
    localparam int unsigned ENTRY_W = $clog2(NUM_EVICT_ENTRIES)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic   [        2:0] query_low_i,
    input logic                 alloc_valid_i,
    input logic   [  WAY_W-1:0] alloc_way_i,
    input logic                 alloc_take_i,
    input logic                 alloc_walk_i,
    input logic   [ENTRY_W-1:0] alloc_entry_i,
    input logic                 alloc_copy_i,
    input logic   [ENTRY_W-1:0] alloc_copy_entry_i,
    input logic                 install_valid_i,
    input logic   [ MSHR_W-1:0] install_index_i,
    input logic                 install_free_i,
    input logic                 release_valid_i,
    input logic   [ MSHR_W-1:0] release_index_i,
    input logic                 copy_done_valid_i,
    input logic   [ENTRY_W-1:0] copy_done_entry_i,
    input logic                 move_busy_i,
    input logic                 move_done_valid_i,
    input logic   [ MSHR_W-1:0] move_done_mshr_i,
    input logic                 s2_valid_i,
    input logic   [  WAY_W-1:0] s2_way_i,
    input logic   [  SET_W-1:0] s2_set_i,
    input logic                 s3_valid_i,
    input logic   [  WAY_W-1:0] s3_way_i,
    input logic   [  SET_W-1:0] s3_set_i,
    input logic                 mem_cache_ar_ready_i,
    input logic                 mem_cache_r_valid_i,
    input eng_r_t               mem_cache_r_i,
    input logic                 tree_cache_verify_ready_i,
    input logic                 tree_cache_verify_pass_i,
    input logic [MSHR_W-1:0] tree_cache_verify_pass_mshr_i,
    input logic                 tree_cache_walk_release_i,
    input logic                 evict_free_i,
    input logic                 tree_cache_fill_valid_i,
    input eng_r_t               tree_cache_fill_i
);

  localparam int unsigned M = NUM_MSHRS;

  // Lines differ in their low bits only, so misses often meet on one line
  line_addr_t query_line;
  assign query_line = line_addr_t'(query_low_i);

  logic match;
  logic [MSHR_W-1:0] match_index;
  logic [M-1:0] replay;
  logic [M-1:0] err;
  logic [M-1:0] take;
  logic [M-1:0] walk;
  logic [M-1:0][WAY_W-1:0] way;
  line_addr_t [M-1:0] line;
  logic [M-1:0] done;
  logic free_found;
  logic [MSHR_W-1:0] free_index;
  logic freed;
  logic move_start;
  logic [ENTRY_W-1:0] move_entry;
  logic [WAY_W-1:0] move_way;
  logic [SET_W-1:0] move_set;
  logic [MSHR_W-1:0] move_mshr;
  logic ar_valid;
  eng_cmd_t ar;
  logic verify_valid;
  line_addr_t verify_line;
  logic [MSHR_W-1:0] verify_mshr;
  logic fill_ready;
  logic fill_valid;
  logic [WAY_W-1:0] fill_way;
  logic [ROW_W-1:0] fill_row;
  logic [AXI_DATA_W-1:0] fill_data;
  logic busy;

  bm_meta_mshr #(
      .SET_W(SET_W)
  ) u_mshr (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .flush_i                  (flush_i),
      .query_line_i             (query_line),
      .match_o                  (match),
      .match_index_o            (match_index),
      .replay_o                 (replay),
      .err_o                    (err),
      .take_o                   (take),
      .walk_o                   (walk),
      .way_o                    (way),
      .line_o                   (line),
      .done_o                   (done),
      .free_found_o             (free_found),
      .free_index_o             (free_index),
      .alloc_valid_i            (alloc_valid_i),
      .alloc_line_i             (query_line),
      .alloc_way_i              (alloc_way_i),
      .alloc_take_i             (alloc_take_i),
      .alloc_walk_i             (alloc_walk_i),
      .alloc_entry_i            (alloc_entry_i),
      .alloc_copy_i             (alloc_copy_i),
      .alloc_copy_entry_i       (alloc_copy_entry_i),
      .install_valid_i          (install_valid_i),
      .install_index_i          (install_index_i),
      .install_free_i           (install_free_i),
      .release_valid_i          (release_valid_i),
      .release_index_i          (release_index_i),
      .freed_o                  (freed),
      .copy_done_valid_i        (copy_done_valid_i),
      .copy_done_entry_i        (copy_done_entry_i),
      .move_busy_i              (move_busy_i),
      .move_start_o             (move_start),
      .move_entry_o             (move_entry),
      .move_way_o               (move_way),
      .move_set_o               (move_set),
      .move_mshr_o              (move_mshr),
      .move_done_valid_i        (move_done_valid_i),
      .move_done_mshr_i         (move_done_mshr_i),
      .s2_valid_i               (s2_valid_i),
      .s2_way_i                 (s2_way_i),
      .s2_set_i                 (s2_set_i),
      .s3_valid_i               (s3_valid_i),
      .s3_way_i                 (s3_way_i),
      .s3_set_i                 (s3_set_i),
      .cache_mem_ar_valid_o     (ar_valid),
      .cache_mem_ar_o           (ar),
      .mem_cache_ar_ready_i     (mem_cache_ar_ready_i),
      .mem_cache_r_valid_i      (mem_cache_r_valid_i),
      .mem_cache_r_i            (mem_cache_r_i),
      .cache_tree_verify_valid_o(verify_valid),
      .cache_tree_verify_line_o (verify_line),
      .cache_tree_verify_mshr_o (verify_mshr),
      .tree_cache_verify_ready_i(tree_cache_verify_ready_i),
      .tree_cache_verify_pass_i(tree_cache_verify_pass_i),
      .tree_cache_verify_pass_mshr_i(tree_cache_verify_pass_mshr_i),
      .tree_cache_walk_release_i(tree_cache_walk_release_i),
      .evict_free_i(evict_free_i),
      .tree_cache_fill_valid_i  (tree_cache_fill_valid_i),
      .tree_cache_fill_i        (tree_cache_fill_i),
      .cache_tree_fill_ready_o  (fill_ready),
      .fill_valid_o             (fill_valid),
      .fill_way_o               (fill_way),
      .fill_row_o               (fill_row),
      .fill_data_o              (fill_data),
      .busy_o                   (busy)
  );

  logic past_valid_q;
  initial past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  // Life of each miss: allocated, fetch sent (memory read, take-back or walk), fill complete,
  // installed, then freed at once or after its merged requests were replayed

  logic [M-1:0] open_q;
  logic [M-1:0] fetch_sent_q;
  logic [M-1:0] filled_q;
  logic [M-1:0] installed_q;
  logic [M-1:0] replay_wait_q;
  line_addr_t [M-1:0] line_q;
  logic [M-1:0][WAY_W-1:0] way_q;
  logic [M-1:0] take_q;
  logic [M-1:0] walk_q;
  logic [M-1:0] read_out_q;
  logic [M-1:0] walk_out_q;
  logic [M-1:0] move_out_q;

  logic ar_fire;
  logic verify_fire;
  logic tree_beat;
  logic mem_beat;
  logic [MSHR_W-1:0] mem_index;
  logic [MSHR_W-1:0] tree_index;
  logic [M-1:0] fetch_now;
  logic [M-1:0] fill_end;
  logic [M-1:0] free_now;

  // The fill register holds the last beat for one cycle before the register sees it
  logic last_q;
  logic last_valid_q;
  logic [MSHR_W-1:0] last_index_q;
  logic mem_burst_q;
  logic [MSHR_W-1:0] mem_burst_index_q;
  logic [BEAT_W-1:0] mem_next_beat_q;
  logic tree_burst_q;
  logic [MSHR_W-1:0] tree_burst_index_q;
  logic [BEAT_W-1:0] tree_next_beat_q;

  assign ar_fire = ar_valid && mem_cache_ar_ready_i;
  assign verify_fire = verify_valid && tree_cache_verify_ready_i;
  assign mem_beat = mem_cache_r_valid_i;
  assign tree_beat = tree_cache_fill_valid_i && fill_ready;
  assign mem_index = mem_cache_r_i.index[MSHR_W-1:0];
  assign tree_index = tree_cache_fill_i.index[MSHR_W-1:0];

  for (genvar m = 0; m < M; m++) begin : g_life
    assign fetch_now[m] = ar_fire && ar.index == ENG_INDEX_W'(m)
        || verify_fire && verify_mshr == MSHR_W'(m) || move_start && move_mshr == MSHR_W'(m);
    assign fill_end[m] = last_valid_q && last_q && last_index_q == MSHR_W'(m)
        || move_done_valid_i && move_done_mshr_i == MSHR_W'(m);
    assign free_now[m] = install_valid_i && install_index_i == MSHR_W'(m) && install_free_i
        || release_valid_i && release_index_i == MSHR_W'(m);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      fetch_sent_q <= '0;
      filled_q <= '0;
      installed_q <= '0;
      replay_wait_q <= '0;
      read_out_q <= '0;
      walk_out_q <= '0;
      move_out_q <= '0;
      last_valid_q <= 1'b0;
      last_q <= 1'b0;
      last_index_q <= '0;
      mem_burst_q <= 1'b0;
      mem_burst_index_q <= '0;
      mem_next_beat_q <= '0;
      tree_burst_q <= 1'b0;
      tree_burst_index_q <= '0;
      tree_next_beat_q <= '0;
    end else if (flush_i) begin
      open_q <= '0;
      fetch_sent_q <= '0;
      filled_q <= '0;
      installed_q <= '0;
      replay_wait_q <= '0;
      last_valid_q <= 1'b0;
    end else begin
      for (int m = 0; m < M; m++) begin
        if (fetch_now[m]) fetch_sent_q[m] <= 1'b1;
        if (fill_end[m]) filled_q[m] <= 1'b1;
        if (install_valid_i && install_index_i == MSHR_W'(m)) begin
          installed_q[m]   <= 1'b1;
          replay_wait_q[m] <= !install_free_i;
        end
        if (free_now[m]) begin
          open_q[m] <= 1'b0;
          replay_wait_q[m] <= 1'b0;
        end
      end
      if (alloc_valid_i) begin
        open_q[free_index] <= 1'b1;
        fetch_sent_q[free_index] <= 1'b0;
        filled_q[free_index] <= 1'b0;
        installed_q[free_index] <= 1'b0;
        replay_wait_q[free_index] <= 1'b0;
      end

      // outstanding fetches of each kind
      if (ar_fire) read_out_q[ar.index[MSHR_W-1:0]] <= 1'b1;
      if (verify_fire) walk_out_q[verify_mshr] <= 1'b1;
      if (move_start) move_out_q[move_mshr] <= 1'b1;
      if (mem_beat && mem_cache_r_i.last) read_out_q[mem_index] <= 1'b0;
      if (tree_beat && !mem_beat && tree_cache_fill_i.last) walk_out_q[tree_index] <= 1'b0;
      if (move_done_valid_i) move_out_q[move_done_mshr_i] <= 1'b0;

      last_valid_q <= mem_beat || tree_beat;
      last_q <= mem_beat ? mem_cache_r_i.last : tree_cache_fill_i.last;
      last_index_q <= mem_beat ? mem_index : tree_index;
      if (mem_beat) begin
        mem_burst_q <= !mem_cache_r_i.last;
        mem_burst_index_q <= mem_index;
        mem_next_beat_q <= mem_cache_r_i.beat + 1'b1;
      end
      if (!mem_beat && tree_beat) begin
        tree_burst_q <= !tree_cache_fill_i.last;
        tree_burst_index_q <= tree_index;
        tree_next_beat_q <= tree_cache_fill_i.beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      line_q[free_index] <= query_line;
      way_q[free_index]  <= alloc_way_i;
      take_q[free_index] <= alloc_take_i;
      walk_q[free_index] <= alloc_walk_i;
    end
  end

  // Environment: the decision stage commits one thing a cycle and only what the registers
  // offer, memory and the tree engine answer only fetches that were sent, a burst at a time

  logic   tree_hold_q;
  eng_r_t tree_held_q;

  always_ff @(posedge clk_i) begin
    tree_hold_q <= rst_ni && tree_cache_fill_valid_i && !fill_ready;
    tree_held_q <= tree_cache_fill_i;
  end

  always_comb begin
    assume (rst_ni == past_valid_q);
    assume (32'(alloc_valid_i) + 32'(install_valid_i) + 32'(release_valid_i) <= 1);
    if (alloc_valid_i) begin
      assume (free_found && !match);
      assume (!(alloc_take_i && alloc_walk_i));
    end
    if (install_valid_i) assume (done[install_index_i]);
    if (release_valid_i) assume (replay[release_index_i]);
    if (move_done_valid_i) assume (move_out_q[move_done_mshr_i]);
    if (mem_beat) begin
      assume (read_out_q[mem_index]);
      assume (mem_cache_r_i.index[ENG_INDEX_W-1:MSHR_W] == '0);
      assume (!mem_burst_q || mem_burst_index_q == mem_index);
      assume (mem_cache_r_i.beat == (mem_burst_q ? mem_next_beat_q : '0));
      assume (mem_cache_r_i.last == (mem_cache_r_i.beat == 2'd3));
    end
    if (tree_cache_fill_valid_i) begin
      assume (walk_out_q[tree_index]);
      assume (tree_cache_fill_i.index[ENG_INDEX_W-1:MSHR_W] == '0);
      assume (tree_cache_fill_i.last == (tree_cache_fill_i.beat == 2'd3));
    end
    if (tree_cache_fill_valid_i) begin
      assume (!tree_burst_q || tree_burst_index_q == tree_index);
      assume (tree_cache_fill_i.beat == (tree_burst_q ? tree_next_beat_q : '0));
    end
    if (tree_hold_q) begin
      assume (tree_cache_fill_valid_i);
      assume (tree_cache_fill_i == tree_held_q);
    end
    // a flush comes only once nothing is on its way back
    if (flush_i) assume (read_out_q == '0 && walk_out_q == '0 && move_out_q == '0);
  end

  // Properties

  always_ff @(posedge clk_i) begin
    if (rst_ni && !flush_i) begin
      for (int m = 0; m < M; m++) begin
        // one fetch per miss, of the kind it was allocated for
        if (fetch_now[m]) begin
          assert (open_q[m] && !fetch_sent_q[m]);
          assert (ar_fire && ar.index == ENG_INDEX_W'(m) ? !take_q[m] && !walk_q[m] : 1'b1);
          assert (verify_fire && verify_mshr == MSHR_W'(m) ? walk_q[m] && !take_q[m] : 1'b1);
          assert (move_start && move_mshr == MSHR_W'(m) ? take_q[m] : 1'b1);
        end

        // one fill per fetch, and the line is offered for install only once it is in
        if (fill_end[m]) assert (open_q[m] && fetch_sent_q[m] && !filled_q[m]);
        if (done[m]) assert (open_q[m] && filled_q[m] && !installed_q[m]);

        // merged requests are replayed after the install, and only then is the register free
        if (replay[m]) assert (open_q[m] && installed_q[m] && replay_wait_q[m]);
        if (free_now[m]) assert (filled_q[m]);

        // a busy register is exactly an open miss, and it keeps its line and way
        assert (open_q[m] == u_mshr.busy[m]);
        if (open_q[m]) assert (line[m] == line_q[m] && way[m] == way_q[m]);
      end

      // one register per line
      for (int m = 0; m < M; m++) begin
        for (int n = m + 1; n < M; n++) begin
          assert (!(open_q[m] && open_q[n] && line_q[m] == line_q[n]));
        end
      end

      // fill beats go to the way and set of their own miss
      if (fill_valid) begin
        assert (open_q[u_mshr.fill_mshr_q] && fetch_sent_q[u_mshr.fill_mshr_q]);
        assert (fill_way == way_q[u_mshr.fill_mshr_q]);
        assert (fill_row[ROW_W-1:BEAT_W] == line_q[u_mshr.fill_mshr_q][SET_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (release_valid_i);
      cover (install_valid_i && install_free_i);
      cover (mem_beat && mem_cache_r_i.last);
      cover (tree_beat && tree_cache_fill_i.last);
      cover (fill_end != '0 && move_done_valid_i);
      cover (open_q == '1);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{match_index, err, freed, move_entry, move_way, move_set, ar.line_addr,
                            verify_line, fill_data, busy, walk, take};

endmodule
