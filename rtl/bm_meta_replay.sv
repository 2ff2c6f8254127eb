// Requests of the metadata cache that wait on a miss register. They are kept in arrival order
// by an age matrix, released together when their line is installed, and offered back to the
// decision stage oldest first, so the requests merged into one miss replay in the order they came.
module bm_meta_replay
  import bm_pkg::*;
#(
    parameter  int unsigned DEPTH    = 16,
    localparam int unsigned INDEX_W  = $clog2(DEPTH),
    localparam int unsigned MSHR_W   = $clog2(NUM_MSHRS),
    localparam int unsigned CLIENT_W = $clog2(NUM_META_CLIENTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Decision stage: the miss register and entry it is working on
    input  logic [ MSHR_W-1:0] mshr_i,
    input  logic [INDEX_W-1:0] current_i,
    output logic               has_waiters_o,
    output logic               last_waiter_o,
    output logic               free_found_o,

    // Decision stage commits
    input logic                     alloc_valid_i,
    input logic      [CLIENT_W-1:0] alloc_client_i,
    input logic      [  MSHR_W-1:0] alloc_mshr_i,
    input logic                     alloc_ready_i,
    input meta_req_t                alloc_req_i,
    input logic                     free_valid_i,
    input logic                     wake_valid_i,

    // Oldest entry ready to replay, other than the one the decision stage holds
    input  logic                     exclude_valid_i,
    output logic                     replay_found_o,
    output logic      [ INDEX_W-1:0] replay_index_o,
    output logic      [CLIENT_W-1:0] replay_client_o,
    output logic      [  MSHR_W-1:0] replay_mshr_o,
    output meta_req_t                replay_req_o,

    output logic busy_o
);

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] ready_q;
  logic [DEPTH-1:0][CLIENT_W-1:0] client_q;
  logic [DEPTH-1:0][MSHR_W-1:0] mshr_q;
  meta_req_t [DEPTH-1:0] req_q;
  logic [DEPTH-1:0][DEPTH-1:0] older_q;

  logic [INDEX_W-1:0] free_index;
  logic [DEPTH-1:0] waiting;
  logic [DEPTH-1:0] candidates;

  always_comb begin
    free_found_o = 1'b0;
    free_index   = '0;
    for (int p = DEPTH - 1; p >= 0; p--) begin
      if (!valid_q[p]) begin
        free_found_o = 1'b1;
        free_index   = INDEX_W'(p);
      end
    end
  end

  for (genvar p = 0; p < DEPTH; p++) begin : g_status
    assign waiting[p] = valid_q[p] && (mshr_q[p] == mshr_i);
    assign candidates[p] = valid_q[p] && ready_q[p]
        && !(exclude_valid_i && current_i == INDEX_W'(p));
  end

  assign has_waiters_o = |waiting;
  assign last_waiter_o = !(|(waiting & ~(DEPTH'(1) << current_i)));

  always_comb begin
    replay_found_o = 1'b0;
    replay_index_o = '0;
    for (int p = 0; p < DEPTH; p++) begin
      logic older_candidate;
      older_candidate = 1'b0;
      for (int q = 0; q < DEPTH; q++) begin
        older_candidate = older_candidate || (candidates[q] && older_q[q][p]);
      end
      if (candidates[p] && !older_candidate) begin
        replay_found_o = 1'b1;
        replay_index_o = INDEX_W'(p);
      end
    end
  end

  assign replay_client_o = client_q[replay_index_o];
  assign replay_mshr_o = mshr_q[replay_index_o];
  assign replay_req_o = req_q[replay_index_o];

  for (genvar p = 0; p < DEPTH; p++) begin : g_entry
    logic alloc_here;
    logic free_here;
    logic wake_here;

    assign alloc_here = alloc_valid_i && (free_index == INDEX_W'(p));
    assign free_here  = free_valid_i && (current_i == INDEX_W'(p));
    assign wake_here  = wake_valid_i && waiting[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[p] <= 1'b0;
        ready_q[p] <= 1'b0;
      end else if (flush_i) begin
        valid_q[p] <= 1'b0;
        ready_q[p] <= 1'b0;
      end else if (alloc_here || free_here || wake_here) begin
        valid_q[p] <= alloc_here || (valid_q[p] && !free_here);
        ready_q[p] <= alloc_here ? alloc_ready_i : (ready_q[p] || wake_here) && !free_here;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        client_q[p] <= alloc_client_i;
        mshr_q[p] <= alloc_mshr_i;
        req_q[p] <= alloc_req_i;
      end
    end

    // Every entry valid at an allocation is older than the new one
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        older_q[p] <= '0;
      end else if (alloc_valid_i) begin
        if (alloc_here) begin
          older_q[p] <= '0;
        end else begin
          older_q[p][free_index] <= valid_q[p];
        end
      end
    end
  end

  assign busy_o = |valid_q;

endmodule
