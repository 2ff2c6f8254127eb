// Progress of waiting walk requests, bound into bm_tree_engine
module bm_tree_progress_checker
  import bm_pkg::*;
  import bm_tree_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input cfg_t                         cfg_i,
    input logic                         ctrl_flush_i,
    input logic                         ctrl_zeroize_i,
    input logic [        NUM_MSHRS-1:0] cache_tree_verify_wait_i,
    input logic [NUM_EVICT_ENTRIES-1:0] cache_tree_update_wait_i,
    input logic                         cache_tree_verify_valid_i,
    input logic [      TREE_MSHR_W-1:0] cache_tree_verify_mshr_i,
    input logic                         tree_cache_verify_ready_o,
    input logic                         cache_tree_update_valid_i,
    input logic [     TREE_ENTRY_W-1:0] cache_tree_update_entry_i,
    input logic                         tree_cache_update_ready_o,
    input logic                         launch_attempt_i
);

  localparam int unsigned REQUESTERS = NUM_MSHRS + NUM_EVICT_ENTRIES;
  localparam int unsigned COUNT_W = 20;

  // Bounds of the specification for depth D
  function automatic int unsigned walk_bound(int unsigned depth);
    int unsigned inherited;
    inherited = (depth - 1) * (depth + 2 * WALK_SLOTS - 2);
    return REQUESTERS * (WALK_SLOTS + inherited) - 1;
  endfunction

  function automatic int unsigned attempt_bound(int unsigned depth);
    int unsigned walks;
    walks = walk_bound(depth);
    return (walks + 1) + REQUESTERS * (2 * walks + WALK_SLOTS + NUM_EVICT_ENTRIES + 1);
  endfunction

  int unsigned walk_limit;
  int unsigned attempt_limit;

  assign walk_limit = walk_bound(int'(cfg_i.tree_depth));
  assign attempt_limit = attempt_bound(int'(cfg_i.tree_depth));

  logic fail;
  logic [REQUESTERS-1:0] waiting;
  logic [REQUESTERS-1:0] started;
  logic any_start;

  // The fail state and zeroization withdraw every request
  assign fail = ctrl_zeroize_i || cfg_i.fail;
  assign waiting = fail ? '0 : {cache_tree_update_wait_i, cache_tree_verify_wait_i};

  always_comb begin
    started = '0;
    if (cache_tree_verify_valid_i && tree_cache_verify_ready_o) begin
      started[cache_tree_verify_mshr_i] = 1'b1;
    end
    if (cache_tree_update_valid_i && tree_cache_update_ready_o) begin
      started[NUM_MSHRS+cache_tree_update_entry_i] = 1'b1;
    end
  end

  assign any_start = |started;

  logic [REQUESTERS-1:0] waited_q;
  logic [COUNT_W-1:0] walks_q[REQUESTERS];
  logic [COUNT_W-1:0] attempts_q[REQUESTERS];

  // Counts include the cycle in which a request begins to wait
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_count
    logic [COUNT_W-1:0] walks_base;
    logic [COUNT_W-1:0] attempts_base;
    logic [COUNT_W-1:0] walks_next;
    logic [COUNT_W-1:0] attempts_next;

    assign walks_base = waited_q[r] ? walks_q[r] : '0;
    assign attempts_base = waited_q[r] ? attempts_q[r] : '0;
    assign walks_next = walks_base + COUNT_W'(any_start && !started[r]);
    assign attempts_next = attempts_base + COUNT_W'(launch_attempt_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q[r] <= 1'b0;
        walks_q[r] <= '0;
        attempts_q[r] <= '0;
      end else if (ctrl_flush_i) begin
        waited_q[r] <= 1'b0;
      end else begin
        waited_q[r] <= waiting[r] && !started[r];
        if (waiting[r]) begin
          walks_q[r] <= walks_next;
          attempts_q[r] <= attempts_next;
        end
      end
    end

    a_walks_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || fail || ctrl_flush_i)
        waiting[r] |-> (32'(walks_next) <= walk_limit))
    else
      $error(
          "tree progress: requester %0d waits behind %0d walks (bound %0d at depth %0d)",
          r,
          walks_next,
          walk_limit,
          cfg_i.tree_depth
      );

    a_attempts_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || fail || ctrl_flush_i)
        waiting[r] |-> (32'(attempts_next) <= attempt_limit))
    else
      $error(
          "tree progress: requester %0d waits behind %0d launch attempts (bound %0d at depth %0d)",
          r,
          attempts_next,
          attempt_limit,
          cfg_i.tree_depth
      );
  end

  // A walk starts only for a request that the cache shows as waiting, unless the fail state
  // starts it without probes
  a_start_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni || fail || ctrl_flush_i)
      (started & ~waiting) == '0)
  else $error("tree progress: a walk started for a request that was not waiting");

endmodule
