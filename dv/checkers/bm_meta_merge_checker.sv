// Assertions on the requests merged into miss registers, bound into bm_meta_cache
module bm_meta_merge_checker
  import bm_pkg::*;
#(
    parameter  int unsigned POOL_DEPTH = 16,
    localparam int unsigned MSHR_W     = $clog2(NUM_MSHRS),
    localparam int unsigned POOL_W     = $clog2(POOL_DEPTH)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    flush_i,
    input line_addr_t              query_line,
    input logic                    op_prefetch,
    input logic                    commit_install,
    input logic                    commit_replay,
    input logic                    commit_merge,
    input logic                    commit_alloc,
    input logic                    has_waiters,
    input logic                    last_waiter,
    input logic       [MSHR_W-1:0] s1_mshr_q,
    input logic       [POOL_W-1:0] s1_pool_q,
    input logic       [MSHR_W-1:0] mshr_match_index,
    input logic       [MSHR_W-1:0] mshr_free_index,
    input logic       [POOL_W-1:0] pool_free_index,
    input logic                    replay_found,
    input logic       [POOL_W-1:0] replay_index,
    input logic       [MSHR_W-1:0] replay_mshr
);

  localparam int unsigned M = NUM_MSHRS;
  localparam int unsigned P = POOL_DEPTH;

  // Each miss and each request waiting on one
  logic [M-1:0] open_q;
  logic [M-1:0] installed_q;
  line_addr_t [M-1:0] miss_line_q;
  logic [P-1:0] wait_q;
  logic [P-1:0][MSHR_W-1:0] wait_mshr_q;
  line_addr_t [P-1:0] wait_line_q;

  logic pool_alloc;
  logic [MSHR_W-1:0] pool_mshr;
  logic [M-1:0] free_now;
  logic [M-1:0] left_behind;
  logic replay_owned;
  logic offer_owned;

  assign pool_alloc = commit_merge || (commit_alloc && !op_prefetch);
  assign pool_mshr  = commit_merge ? mshr_match_index : mshr_free_index;

  for (genvar m = 0; m < M; m++) begin : g_free
    assign free_now[m] = s1_mshr_q == MSHR_W'(m)
        && (commit_install && !has_waiters || commit_replay && last_waiter);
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
    replay_owned = wait_q[s1_pool_q] && wait_mshr_q[s1_pool_q] == s1_mshr_q
        && open_q[s1_mshr_q] && installed_q[s1_mshr_q]
        && miss_line_q[s1_mshr_q] == wait_line_q[s1_pool_q];
    offer_owned = wait_q[replay_index] && wait_mshr_q[replay_index] == replay_mshr
        && open_q[replay_mshr] && installed_q[replay_mshr];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      installed_q <= '0;
      wait_q <= '0;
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
        open_q[mshr_free_index] <= 1'b1;
        installed_q[mshr_free_index] <= 1'b0;
      end
      if (commit_replay) wait_q[s1_pool_q] <= 1'b0;
      if (pool_alloc) wait_q[pool_free_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_alloc) miss_line_q[mshr_free_index] <= query_line;
    if (pool_alloc) begin
      wait_mshr_q[pool_free_index] <= pool_mshr;
      wait_line_q[pool_free_index] <= query_line;
    end
  end

  waiter_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      pool_alloc |-> !wait_q[pool_free_index])
  else $error("replay entry %0d taken while its request still waits", pool_free_index);

  replay_once_after_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) commit_replay |-> replay_owned)
  else
    $error(
        "replay of entry %0d without a waiting request of installed miss %0d", s1_pool_q, s1_mshr_q
    );

  offer_installed_waiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) replay_found |-> offer_owned)
  else $error("replay entry %0d offered before its line is in", replay_index);

  for (genvar m = 0; m < M; m++) begin : g_assert
    freed_without_waiters :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        free_now[m] |-> !left_behind[m])
    else $error("miss register %0d freed while a merged request still waits", m);
  end

endmodule
