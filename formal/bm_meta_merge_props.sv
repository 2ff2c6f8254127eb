// Formal harness of the miss registers and the replay store, with the decision stage between them
module bm_meta_merge_props
  import bm_pkg::*;
#(
    parameter  int unsigned SET_W      = 2,
    parameter  int unsigned POOL_DEPTH = 4,
    localparam int unsigned WAY_W      = $clog2(META_WAYS),
    localparam int unsigned ROW_W      = SET_W + BEAT_W,
    localparam int unsigned MSHR_W     = $clog2(NUM_MSHRS),
    localparam int unsigned ENTRY_W    = $clog2(NUM_EVICT_ENTRIES),
    localparam int unsigned POOL_W     = $clog2(POOL_DEPTH),
    localparam int unsigned CLIENT_W   = $clog2(NUM_META_CLIENTS)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    // decision stage
    input logic                  load_i,
    input logic   [         1:0] load_kind_i,
    input logic   [         2:0] load_low_i,
    input logic                  load_prefetch_i,
    input logic                  load_take_i,
    input logic                  load_walk_i,
    input logic   [  MSHR_W-1:0] load_install_i,
    input logic   [CLIENT_W-1:0] load_client_i,
    input logic                  commit_i,
    input logic                  bounce_i,
    input logic   [   WAY_W-1:0] alloc_way_i,
    input logic   [ ENTRY_W-1:0] alloc_entry_i,
    input logic                  alloc_copy_i,
    input logic   [ ENTRY_W-1:0] alloc_copy_entry_i,
    // eviction buffer, pipeline rows, memory and tree engine
    input logic                  copy_done_valid_i,
    input logic   [ ENTRY_W-1:0] copy_done_entry_i,
    input logic                  move_busy_i,
    input logic                  move_done_valid_i,
    input logic   [  MSHR_W-1:0] move_done_mshr_i,
    input logic                  s2_valid_i,
    input logic   [   WAY_W-1:0] s2_way_i,
    input logic   [   SET_W-1:0] s2_set_i,
    input logic                  s3_valid_i,
    input logic   [   WAY_W-1:0] s3_way_i,
    input logic   [   SET_W-1:0] s3_set_i,
    input logic                  mem_cache_ar_ready_i,
    input logic                  mem_cache_r_valid_i,
    input eng_r_t                mem_cache_r_i,
    input logic                  tree_cache_verify_ready_i,
    input logic                  tree_cache_verify_pass_i,
    input logic [MSHR_W-1:0] tree_cache_verify_pass_mshr_i,
    input logic                  tree_cache_walk_release_i,
    input logic                  evict_free_i,
    input logic                  tree_cache_fill_valid_i,
    input eng_r_t                tree_cache_fill_i
);

  localparam int unsigned M = NUM_MSHRS;
  localparam int unsigned P = POOL_DEPTH;

  typedef enum logic [1:0] {
    KIND_REQUEST = 2'd0,
    KIND_INSTALL = 2'd1,
    KIND_REPLAY  = 2'd2
  } kind_e;

  // Decision stage register, loaded and committed as the cache does it

  logic s1_valid_q;
  kind_e s1_kind_q;
  line_addr_t s1_line_q;
  logic s1_prefetch_q;
  logic s1_take_q;
  logic s1_walk_q;
  logic [MSHR_W-1:0] s1_mshr_q;
  logic [POOL_W-1:0] s1_pool_q;
  logic [CLIENT_W-1:0] s1_client_q;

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
  logic mshr_busy;

  logic has_waiters;
  logic last_waiter;
  logic pool_free_found;
  logic replay_found;
  logic [POOL_W-1:0] replay_index;
  logic [CLIENT_W-1:0] replay_client;
  logic [MSHR_W-1:0] replay_mshr;
  meta_req_t replay_req;
  logic pool_busy;
  meta_req_t s1_req;

  // Commits
  logic commit;
  logic commit_install;
  logic commit_replay;
  logic commit_merge;
  logic commit_alloc;
  logic merge_ok;
  logic alloc_ok;

  assign commit = s1_valid_q && commit_i;
  assign merge_ok = !s1_prefetch_q && pool_free_found && !(replay[match_index] && err[match_index]);
  assign alloc_ok = free_found && (s1_prefetch_q || pool_free_found);
  assign commit_install = commit && s1_kind_q == KIND_INSTALL;
  assign commit_replay = commit && s1_kind_q == KIND_REPLAY;
  assign commit_merge = commit && s1_kind_q == KIND_REQUEST && match && merge_ok && !bounce_i;
  assign commit_alloc = commit && s1_kind_q == KIND_REQUEST && !match && alloc_ok && !bounce_i;

  assign s1_req = '{
          op: s1_prefetch_q ? META_OP_PREFETCH : META_OP_READ,
          cls: s1_walk_q ? META_CLASS_CTR : META_CLASS_MAC,
          line_addr: s1_line_q,
          word: '0,
          wmask: '0,
          wdata: '0,
          tag: '0
      };

  bm_meta_mshr #(
      .SET_W(SET_W)
  ) u_mshr (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .flush_i                  (flush_i),
      .query_line_i             (s1_line_q),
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
      .alloc_valid_i            (commit_alloc),
      .alloc_line_i             (s1_line_q),
      .alloc_way_i              (alloc_way_i),
      .alloc_take_i             (s1_take_q),
      .alloc_walk_i             (s1_walk_q),
      .alloc_entry_i            (alloc_entry_i),
      .alloc_copy_i             (alloc_copy_i),
      .alloc_copy_entry_i       (alloc_copy_entry_i),
      .install_valid_i          (commit_install),
      .install_index_i          (s1_mshr_q),
      .install_free_i           (!has_waiters),
      .release_valid_i          (commit_replay && last_waiter),
      .release_index_i          (s1_mshr_q),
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
      .busy_o                   (mshr_busy)
  );

  bm_meta_replay #(
      .DEPTH(P)
  ) u_replay (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .mshr_i         (s1_mshr_q),
      .current_i      (s1_pool_q),
      .has_waiters_o  (has_waiters),
      .last_waiter_o  (last_waiter),
      .free_found_o   (pool_free_found),
      .alloc_valid_i  (commit_merge || (commit_alloc && !s1_prefetch_q)),
      .alloc_client_i (s1_client_q),
      .alloc_mshr_i   (commit_merge ? match_index : free_index),
      .alloc_ready_i  (commit_merge && replay[match_index]),
      .alloc_req_i    (s1_req),
      .free_valid_i   (commit_replay),
      .wake_valid_i   (commit_install),
      .exclude_valid_i(s1_valid_q && s1_kind_q == KIND_REPLAY),
      .replay_found_o (replay_found),
      .replay_index_o (replay_index),
      .replay_client_o(replay_client),
      .replay_mshr_o  (replay_mshr),
      .replay_req_o   (replay_req),
      .busy_o         (pool_busy)
  );

  // Loads: a done miss to install, the entry the store offers for replay, or a new request
  logic s1_open;
  logic load;
  logic install_offered;

  assign s1_open = !s1_valid_q || commit;
  assign load = s1_open && load_i;
  assign install_offered = done[load_install_i]
      && !(s1_valid_q && s1_kind_q == KIND_INSTALL && s1_mshr_q == load_install_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
    end else if (s1_open) begin
      s1_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      s1_kind_q <= kind_e'(load_kind_i);
      s1_line_q <= line_addr_t'(load_low_i);
      s1_prefetch_q <= load_prefetch_i;
      s1_take_q <= load_take_i;
      s1_walk_q <= load_walk_i;
      s1_client_q <= load_client_i;
      if (load_kind_i == KIND_INSTALL) begin
        s1_mshr_q <= load_install_i;
        s1_line_q <= line[load_install_i];
      end
      if (load_kind_i == KIND_REPLAY) begin
        s1_mshr_q <= replay_mshr;
        s1_pool_q <= replay_index;
        s1_line_q <= replay_req.line_addr;
      end
    end
  end

  logic past_valid_q;
  initial past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  // Life of each miss and of each waiting request

  logic [M-1:0] open_q;
  logic [M-1:0] installed_q;
  line_addr_t [M-1:0] miss_line_q;
  logic [P-1:0] wait_q;
  logic [P-1:0][MSHR_W-1:0] wait_mshr_q;
  line_addr_t [P-1:0] wait_line_q;
  logic [M-1:0] read_out_q;
  logic [M-1:0] walk_out_q;
  logic [M-1:0] move_out_q;

  logic ar_fire;
  logic verify_fire;
  logic tree_beat;
  logic mem_beat;
  logic [MSHR_W-1:0] mem_index;
  logic [MSHR_W-1:0] tree_index;
  logic [M-1:0] free_now;
  logic pool_alloc;
  logic [POOL_W-1:0] pool_index;
  logic [MSHR_W-1:0] pool_mshr;
  logic [M-1:0] left_behind;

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
  assign pool_alloc = commit_merge || (commit_alloc && !s1_prefetch_q);
  assign pool_index = u_replay.free_index;
  assign pool_mshr = commit_merge ? match_index : free_index;

  for (genvar m = 0; m < M; m++) begin : g_life
    assign free_now[m] = commit_install && s1_mshr_q == MSHR_W'(m) && !has_waiters
        || commit_replay && last_waiter && s1_mshr_q == MSHR_W'(m);
  end

  always_comb begin
    for (int m = 0; m < M; m++) begin
      left_behind[m] = 1'b0;
      for (int p = 0; p < P; p++) begin
        if (wait_q[p] && wait_mshr_q[p] == MSHR_W'(m)
            && !(commit_replay && s1_pool_q == POOL_W'(p))) begin
          left_behind[m] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      installed_q <= '0;
      wait_q <= '0;
      read_out_q <= '0;
      walk_out_q <= '0;
      move_out_q <= '0;
      mem_burst_q <= 1'b0;
      mem_burst_index_q <= '0;
      mem_next_beat_q <= '0;
      tree_burst_q <= 1'b0;
      tree_burst_index_q <= '0;
      tree_next_beat_q <= '0;
    end else if (flush_i) begin
      open_q <= '0;
      installed_q <= '0;
      wait_q <= '0;
    end else begin
      for (int m = 0; m < M; m++) begin
        if (commit_install && s1_mshr_q == MSHR_W'(m)) installed_q[m] <= 1'b1;
        if (free_now[m]) open_q[m] <= 1'b0;
      end
      if (commit_alloc) begin
        open_q[free_index] <= 1'b1;
        installed_q[free_index] <= 1'b0;
      end
      if (commit_replay) wait_q[s1_pool_q] <= 1'b0;
      if (pool_alloc) wait_q[pool_index] <= 1'b1;

      if (ar_fire) read_out_q[ar.index[MSHR_W-1:0]] <= 1'b1;
      if (verify_fire) walk_out_q[verify_mshr] <= 1'b1;
      if (move_start) move_out_q[move_mshr] <= 1'b1;
      if (mem_beat && mem_cache_r_i.last) read_out_q[mem_index] <= 1'b0;
      if (tree_beat && !mem_beat && tree_cache_fill_i.last) walk_out_q[tree_index] <= 1'b0;
      if (move_done_valid_i) move_out_q[move_done_mshr_i] <= 1'b0;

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
    if (commit_alloc) miss_line_q[free_index] <= s1_line_q;
    if (pool_alloc) begin
      wait_mshr_q[pool_index] <= pool_mshr;
      wait_line_q[pool_index] <= s1_line_q;
    end
  end

  // Environment: loads follow what the registers and the store offer, memory and the tree engine
  // answer only fetches that were sent, a burst at a time, and a flush comes only once nothing is
  // on its way back

  logic   tree_hold_q;
  eng_r_t tree_held_q;

  always_ff @(posedge clk_i) begin
    tree_hold_q <= rst_ni && tree_cache_fill_valid_i && !fill_ready;
    tree_held_q <= tree_cache_fill_i;
  end

  always_comb begin
    assume (rst_ni == past_valid_q);
    assume (load_kind_i != 2'd3);
    if (load_i && load_kind_i == KIND_INSTALL) assume (install_offered);
    if (load_i && load_kind_i == KIND_REPLAY) assume (replay_found);
    if (load_i && load_kind_i == KIND_REQUEST) assume (!(load_take_i && load_walk_i));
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
      assume (!tree_burst_q || tree_burst_index_q == tree_index);
      assume (tree_cache_fill_i.beat == (tree_burst_q ? tree_next_beat_q : '0));
    end
    if (tree_hold_q) begin
      assume (tree_cache_fill_valid_i);
      assume (tree_cache_fill_i == tree_held_q);
    end
    if (flush_i) assume (read_out_q == '0 && walk_out_q == '0 && move_out_q == '0);
  end

  // Properties: every request merged into a miss register is replayed or answered exactly once

  always_ff @(posedge clk_i) begin
    if (rst_ni && !flush_i) begin
      // a new waiter never takes the place of one still waiting
      if (pool_alloc) assert (!wait_q[pool_index]);

      // a replay is of a waiting request, once, through its own miss after the install
      if (commit_replay) begin
        assert (wait_q[s1_pool_q]);
        assert (wait_mshr_q[s1_pool_q] == s1_mshr_q);
        assert (open_q[s1_mshr_q] && installed_q[s1_mshr_q]);
        assert (miss_line_q[s1_mshr_q] == wait_line_q[s1_pool_q]);
      end

      // the store offers only waiting requests whose line is in
      if (replay_found) begin
        assert (wait_q[replay_index] && wait_mshr_q[replay_index] == replay_mshr);
        assert (open_q[replay_mshr] && installed_q[replay_mshr]);
      end

      // a miss register is freed only once none of its requests waits
      for (int m = 0; m < M; m++) begin
        if (free_now[m]) assert (!left_behind[m]);
      end

      // the store and the registers hold what the bookkeeping says
      for (int m = 0; m < M; m++) begin
        assert (open_q[m] == u_mshr.busy[m]);
        if (open_q[m]) assert (line[m] == miss_line_q[m] && replay[m] == installed_q[m]);
      end
      for (int p = 0; p < P; p++) begin
        assert (u_replay.valid_q[p] == wait_q[p]);
        if (wait_q[p]) begin
          assert (u_replay.mshr_q[p] == wait_mshr_q[p] && open_q[wait_mshr_q[p]]);
          assert (miss_line_q[wait_mshr_q[p]] == wait_line_q[p]);
          assert (u_replay.req_q[p].line_addr == wait_line_q[p]);
          assert (u_replay.ready_q[p] == installed_q[wait_mshr_q[p]]);
        end
      end
      if (s1_valid_q && s1_kind_q == KIND_REPLAY) begin
        assert (wait_q[s1_pool_q] && u_replay.ready_q[s1_pool_q]);
        assert (s1_mshr_q == wait_mshr_q[s1_pool_q] && s1_line_q == wait_line_q[s1_pool_q]);
      end
      if (s1_valid_q && s1_kind_q == KIND_INSTALL) begin
        assert (done[s1_mshr_q] && open_q[s1_mshr_q] && !installed_q[s1_mshr_q]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (commit_replay && last_waiter);
      cover (commit_replay && !last_waiter);
      cover (commit_merge && replay[match_index]);
      cover (commit_install && !has_waiters);
      cover (wait_q == '1);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{err, take, walk, way, freed, move_entry, move_way, move_set,
                            ar.line_addr, verify_line, fill_valid, fill_way, fill_row, fill_data,
                            mshr_busy, replay_client, replay_req, pool_busy};

endmodule
