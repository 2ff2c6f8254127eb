// Miss register assertions, bound into bm_meta_mshr
module bm_meta_mshr_checker
  import bm_pkg::*;
#(
    parameter  int unsigned SET_W  = 6,
    localparam int unsigned WAY_W  = $clog2(META_WAYS),
    localparam int unsigned ROW_W  = SET_W + BEAT_W,
    localparam int unsigned MSHR_W = $clog2(NUM_MSHRS)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  flush_i,
    input line_addr_t                            query_line_i,
    input logic       [NUM_MSHRS-1:0]            replay_o,
    input logic       [NUM_MSHRS-1:0]            done_o,
    input logic       [NUM_MSHRS-1:0]            busy,
    input line_addr_t [NUM_MSHRS-1:0]            line_o,
    input logic       [NUM_MSHRS-1:0][WAY_W-1:0] way_o,
    input logic       [   MSHR_W-1:0]            free_index_o,
    input logic                                  alloc_valid_i,
    input logic       [    WAY_W-1:0]            alloc_way_i,
    input logic                                  alloc_take_i,
    input logic                                  alloc_walk_i,
    input logic                                  install_valid_i,
    input logic       [   MSHR_W-1:0]            install_index_i,
    input logic                                  install_free_i,
    input logic                                  release_valid_i,
    input logic       [   MSHR_W-1:0]            release_index_i,
    input logic                                  move_start_o,
    input logic       [   MSHR_W-1:0]            move_mshr_o,
    input logic                                  move_done_valid_i,
    input logic       [   MSHR_W-1:0]            move_done_mshr_i,
    input logic                                  cache_mem_ar_valid_o,
    input eng_cmd_t                              cache_mem_ar_o,
    input logic                                  mem_cache_ar_ready_i,
    input logic                                  mem_cache_r_valid_i,
    input eng_r_t                                mem_cache_r_i,
    input logic                                  cache_tree_verify_valid_o,
    input logic       [   MSHR_W-1:0]            cache_tree_verify_mshr_o,
    input logic                                  tree_cache_verify_ready_i,
    input logic                                  tree_cache_fill_valid_i,
    input eng_r_t                                tree_cache_fill_i,
    input logic                                  cache_tree_fill_ready_o,
    input logic                                  fill_valid_o,
    input logic       [    WAY_W-1:0]            fill_way_o,
    input logic       [    ROW_W-1:0]            fill_row_o,
    input logic       [   MSHR_W-1:0]            fill_mshr_q
);

  localparam int unsigned M = NUM_MSHRS;

  // Life of each miss: open, fetch sent, fill complete, installed, waiting for its replays

  logic [M-1:0] open_q;
  logic [M-1:0] fetch_sent_q;
  logic [M-1:0] filled_q;
  logic [M-1:0] installed_q;
  logic [M-1:0] replay_wait_q;
  line_addr_t [M-1:0] line_q;
  logic [M-1:0][WAY_W-1:0] way_q;
  logic [M-1:0] take_q;
  logic [M-1:0] walk_q;

  logic ar_fire;
  logic verify_fire;
  logic beat_taken;
  logic [MSHR_W-1:0] beat_index;
  logic last_valid_q;
  logic [MSHR_W-1:0] last_index_q;
  logic [M-1:0] read_now;
  logic [M-1:0] verify_now;
  logic [M-1:0] move_now;
  logic [M-1:0] fetch_now;
  logic [M-1:0] fill_end;
  logic [M-1:0] install_now;
  logic [M-1:0] free_now;
  logic [M-1:0] fetch_once;
  logic [M-1:0] fetch_kind;
  logic [M-1:0] fill_once;
  logic [M-1:0] done_filled;
  logic [M-1:0] replay_installed;
  logic [M-1:0] free_filled;
  logic [M-1:0] busy_open;
  logic [M-1:0] line_kept;
  logic one_per_line;
  logic fill_own_place;

  assign ar_fire = cache_mem_ar_valid_o && mem_cache_ar_ready_i;
  assign verify_fire = cache_tree_verify_valid_o && tree_cache_verify_ready_i;
  assign beat_taken = mem_cache_r_valid_i || tree_cache_fill_valid_i && cache_tree_fill_ready_o;
  assign beat_index = mem_cache_r_valid_i ? mem_cache_r_i.index[MSHR_W-1:0] :
      tree_cache_fill_i.index[MSHR_W-1:0];

  for (genvar m = 0; m < M; m++) begin : g_event
    assign read_now[m] = ar_fire && cache_mem_ar_o.index == ENG_INDEX_W'(m);
    assign verify_now[m] = verify_fire && cache_tree_verify_mshr_o == MSHR_W'(m);
    assign move_now[m] = move_start_o && move_mshr_o == MSHR_W'(m);
    assign fetch_now[m] = read_now[m] || verify_now[m] || move_now[m];
    assign fill_end[m] = last_valid_q && last_index_q == MSHR_W'(m)
        || move_done_valid_i && move_done_mshr_i == MSHR_W'(m);
    assign install_now[m] = install_valid_i && install_index_i == MSHR_W'(m);
    assign free_now[m] = install_now[m] && install_free_i
        || release_valid_i && release_index_i == MSHR_W'(m);

    assign fetch_once[m] = open_q[m] && !fetch_sent_q[m];
    assign fetch_kind[m] = (!read_now[m] || !take_q[m] && !walk_q[m])
        && (!verify_now[m] || walk_q[m] && !take_q[m]) && (!move_now[m] || take_q[m]);
    assign fill_once[m] = open_q[m] && fetch_sent_q[m] && !filled_q[m];
    assign done_filled[m] = open_q[m] && filled_q[m] && !installed_q[m];
    assign replay_installed[m] = open_q[m] && installed_q[m] && replay_wait_q[m];
    assign free_filled[m] = filled_q[m];
    assign busy_open[m] = open_q[m] == busy[m];
    assign line_kept[m] = !open_q[m] || line_o[m] == line_q[m] && way_o[m] == way_q[m];
  end

  always_comb begin
    one_per_line = 1'b1;
    for (int m = 0; m < M; m++) begin
      for (int n = m + 1; n < M; n++) begin
        if (open_q[m] && open_q[n] && line_q[m] == line_q[n]) one_per_line = 1'b0;
      end
    end
    fill_own_place = open_q[fill_mshr_q] && fetch_sent_q[fill_mshr_q]
        && fill_way_o == way_q[fill_mshr_q]
        && fill_row_o[ROW_W-1:BEAT_W] == line_q[fill_mshr_q][SET_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      fetch_sent_q <= '0;
      filled_q <= '0;
      installed_q <= '0;
      replay_wait_q <= '0;
      last_valid_q <= 1'b0;
      last_index_q <= '0;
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
        if (install_now[m]) begin
          installed_q[m]   <= 1'b1;
          replay_wait_q[m] <= !install_free_i;
        end
        if (free_now[m]) begin
          open_q[m] <= 1'b0;
          replay_wait_q[m] <= 1'b0;
        end
      end
      if (alloc_valid_i) begin
        open_q[free_index_o] <= 1'b1;
        fetch_sent_q[free_index_o] <= 1'b0;
        filled_q[free_index_o] <= 1'b0;
        installed_q[free_index_o] <= 1'b0;
        replay_wait_q[free_index_o] <= 1'b0;
      end
      last_valid_q <= beat_taken
          && (mem_cache_r_valid_i ? mem_cache_r_i.last : tree_cache_fill_i.last);
      last_index_q <= beat_index;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      line_q[free_index_o] <= query_line_i;
      way_q[free_index_o]  <= alloc_way_i;
      take_q[free_index_o] <= alloc_take_i;
      walk_q[free_index_o] <= alloc_walk_i;
    end
  end

  // One fetch per miss, of the kind it was allocated for, and one fill per fetch
  for (genvar m = 0; m < M; m++) begin : g_assert
    fetch_once_per_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        fetch_now[m] |-> fetch_once[m] && fetch_kind[m])
    else $error("miss register %0d fetches without an open miss or twice", m);

    fill_once_per_fetch :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) fill_end[m] |-> fill_once[m])
    else $error("miss register %0d completes a fill it did not fetch", m);

    install_after_fill :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) done_o[m] |-> done_filled[m])
    else $error("miss register %0d offers its line before the fill", m);

    replay_after_install :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        replay_o[m] |-> replay_installed[m])
    else $error("miss register %0d replays without an install", m);

    free_after_fill :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        free_now[m] |-> free_filled[m])
    else $error("miss register %0d freed before its fill", m);

    busy_is_open_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) busy_open[m] && line_kept[m])
    else $error("miss register %0d busy without an open miss or lost its line", m);
  end

  one_register_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) one_per_line)
  else $error("two miss registers hold one line");

  fill_to_own_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      fill_valid_o |-> fill_own_place)
  else $error("fill beat of miss register %0d written to another way or set", fill_mshr_q);

  logic unused_checker;
  assign unused_checker = ^{cache_mem_ar_o, mem_cache_r_i, tree_cache_fill_i, fill_row_o};

  merged_replayed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_valid_i);

endmodule
