// Data read issue of the read trackers. A read without a dependency is picked in its handshake
// cycle (the fast path), and every other read waits for a round-robin pick among the trackers.
// The pick goes to the request tracker's AR register.
module bm_trk_read_issue
  import bm_pkg::*;
  import bm_trk_pkg::*;
#(
    parameter int unsigned NUM_READ_TRACKERS = 32
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               cfg_fail_i,
    input  logic                               cfg_fail_held_i,
    input  logic                               seq_trk_block_valid_i,
    input  page_addr_t                         seq_trk_block_page_i,
    // allocation
    input  logic                               rd_alloc_valid_i,
    input  logic       [      READ_SLOT_W-1:0] rd_alloc_slot_i,
    input  trk_req_t                           rd_alloc_req_i,
    input  trk_dep_t                           rd_alloc_dep_i,
    input  logic                               rd_alloc_pred_valid_i,
    // tracker state
    input  logic       [NUM_READ_TRACKERS-1:0] valid_i,
    input  logic       [NUM_READ_TRACKERS-1:0] ar_todo_i,
    input  logic       [NUM_READ_TRACKERS-1:0] protected_i,
    input  logic       [NUM_READ_TRACKERS-1:0] dep_clear_i,
    input  logic       [NUM_READ_TRACKERS-1:0] held_i,
    input  logic       [NUM_READ_TRACKERS-1:0] redo_i,
    input  logic       [NUM_READ_TRACKERS-1:0] wait_pred_i,
    input  trk_req_t                           req_i                [NUM_READ_TRACKERS],
    // issue
    output logic                               fast_taken_o,
    output logic       [NUM_READ_TRACKERS-1:0] ar_hit_o,
    output logic                               rd_mem_ar_valid_o,
    // an address is on rd_mem_ar_o, valid or withheld by the fail state
    output logic                               rd_mem_ar_offer_o,
    output dn_ar_t                             rd_mem_ar_o,
    input  logic                               mem_rd_ar_ready_i
);

  localparam int unsigned N = NUM_READ_TRACKERS;
  localparam int unsigned INDEX_W = $clog2(N);

  // Protected data reads always fetch the whole line
  localparam logic [AXI_LEN_W-1:0] LINE_LEN = AXI_LEN_W'(BEATS_PER_LINE - 1);
  localparam logic [AXI_SIZE_W-1:0] LINE_SIZE = AXI_SIZE_W'($clog2(AXI_STRB_W));
  localparam logic [3:0] DATA_CACHE = 4'b0010;


  // The beat mask of the request only matters for pads
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dn_ar_t data_ar(logic [READ_SLOT_W-1:0] slot, trk_req_t req);
    dn_ar_t ar;
    ar.slot = CHK_SLOT_W'(slot);
    ar.id   = req.id;
    if (req.kind == TRK_PASS) begin
      ar.pass  = 1'b1;
      ar.addr  = req.addr;
      ar.len   = req.len;
      ar.size  = req.size;
      ar.burst = req.burst;
      ar.lock  = req.lock;
      ar.cache = req.cache;
      ar.prot  = req.prot;
      ar.qos   = req.qos;
    end else begin
      ar.pass  = 1'b0;
      ar.addr  = {req.addr[AXI_ADDR_W-1:LINE_OFFSET_W], LINE_OFFSET_W'(0)};
      ar.len   = LINE_LEN;
      ar.size  = LINE_SIZE;
      ar.burst = AXI_BURST_INCR;
      ar.lock  = 1'b0;
      ar.cache = DATA_CACHE;
      ar.prot  = '0;
      ar.qos   = '0;
    end
    return ar;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic fast_valid;
  logic [N-1:0] ar_req;
  logic ar_arb_valid;
  logic [INDEX_W-1:0] ar_index;
  logic [N-1:0] ar_grant;
  logic ar_taken;

  // A read without a dependency is picked in its own handshake cycle. If the AR register is
  // busy just then, the tracker issues it later like any other.
  logic alloc_blocked;

  assign alloc_blocked = seq_trk_block_valid_i
      && (rd_alloc_req_i.addr[AXI_ADDR_W-1:PAGE_OFFSET_W] == seq_trk_block_page_i);

  // The fail state and a blocked page only withhold the valid, so the address select and the
  // register behind it start at the intake and not at the control or sequencer ports.
  logic fast_pick;

  always_comb begin
    fast_pick = 1'b0;
    if (rd_alloc_valid_i) begin
      case (rd_alloc_req_i.kind)
        TRK_PROTECTED: fast_pick = rd_alloc_dep_i == '0;
        TRK_PASS: fast_pick = !rd_alloc_pred_valid_i;
        default: fast_pick = 1'b0;
      endcase
    end
  end

  assign fast_valid = fast_pick
      && !((cfg_fail_i || alloc_blocked) && rd_alloc_req_i.kind == TRK_PROTECTED);

  assign fast_taken_o = fast_valid && mem_rd_ar_ready_i;

  // Waiting protected reads see the fail state a cycle late in their requests. A protected read
  // granted in the first fail cycle is held back by the valid alone, so that none reaches the AR
  // register after the fail has begun.
  for (genvar s = 0; s < N; s++) begin : g_ar_req
    assign ar_req[s] = valid_i[s] && ar_todo_i[s]
        && (protected_i[s] ? dep_clear_i[s] && !cfg_fail_held_i && !held_i[s] && !redo_i[s]
        : !wait_pred_i[s]);
  end

  bm_rr_arb #(
      .NUM_REQS(N)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_req),
      .advance_i    (ar_taken),
      .grant_o      (ar_grant),
      .grant_index_o(ar_index),
      .grant_valid_o(ar_arb_valid)
  );

  logic ar_fail_block;

  assign ar_fail_block = cfg_fail_i && ((ar_grant & protected_i) != '0);
  assign ar_taken = ar_arb_valid && !fast_pick && !ar_fail_block && mem_rd_ar_ready_i;
  assign ar_hit_o = ar_taken ? ar_grant : '0;
  assign rd_mem_ar_valid_o = fast_valid || (ar_arb_valid && !fast_pick && !ar_fail_block);
  assign rd_mem_ar_offer_o = fast_pick || ar_arb_valid;
  assign rd_mem_ar_o = fast_pick ? data_ar(
      rd_alloc_slot_i, rd_alloc_req_i
  ) : data_ar(
      READ_SLOT_W'(ar_index), req_i[ar_index]
  );

endmodule
