// Pins of tree nodes, watched on the tree engine's port of the metadata cache. One launch attempt
// runs at a time and ends when the cache's request is taken or handed back, so a pinning probe
// that misses a node which a probe of the same attempt hit means that the node was dropped
// between the attempt's two probes. We count those, and the fills and inserts that reach a pinned
// node's set, for the tests that aim at these cases, and assert that a pinned node stays.
module bm_tree_pin_checker
  import bm_pkg::*;
#(
    parameter int unsigned SET_W = 6
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      ctrl_flush_i,
    input logic      ctrl_fail_i,
    input logic      tree_req_valid,
    input meta_req_t tree_req,
    input logic      tree_req_ready,
    input logic      tree_rsp_valid,
    input meta_rsp_t tree_rsp,
    input logic      fill_valid,
    input eng_cmd_t  fill,
    input logic      fill_ready,
    input logic      verify_valid,
    input logic      verify_ready,
    input logic      update_valid,
    input logic      update_ready,
    input logic      verify_pass,
    input logic      update_pass
);

  localparam int unsigned TAGS = 2 ** META_TAG_W;
  localparam int unsigned SLOTS = 4;

  meta_op_e               open_op_q     [       TAGS];
  line_addr_t             open_line_q   [       TAGS];
  logic       [SLOTS-1:0] pin_valid_q;
  line_addr_t             pin_line_q    [      SLOTS];

  // Nodes that a probe of the running launch attempt hit
  bit                     seen_hit      [line_addr_t];
  logic                   attempt_end;

  meta_op_e               answer_op;
  line_addr_t             answer_line;
  logic       [      1:0] answer_slot;
  logic                   answer_probe;
  logic                   answer_on_pin;

  assign attempt_end = verify_valid && verify_ready || update_valid && update_ready || verify_pass
      || update_pass;

  assign answer_op = open_op_q[tree_rsp.tag];
  assign answer_line = open_line_q[tree_rsp.tag];
  assign answer_slot = tree_rsp.tag[1:0];
  assign answer_probe = answer_op == META_OP_PROBE || answer_op == META_OP_PIN_PROBE;

  always_comb begin
    answer_on_pin = 1'b0;
    for (int s = 0; s < SLOTS; s++)
    if (pin_valid_q[s] && pin_line_q[s] == answer_line) answer_on_pin = 1'b1;
  end

  // Open requests by tag
  always_ff @(posedge clk_i) begin
    if (tree_req_valid && tree_req_ready) begin
      open_op_q[tree_req.tag]   <= tree_req.op;
      open_line_q[tree_req.tag] <= tree_req.line_addr;
    end
  end

  // Pins by walk slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q <= '0;
    end else if (ctrl_flush_i || ctrl_fail_i) begin
      pin_valid_q <= '0;
    end else if (tree_rsp_valid) begin
      if (answer_op == META_OP_PIN_PROBE && !tree_rsp.miss) begin
        pin_valid_q[answer_slot] <= 1'b1;
        pin_line_q[answer_slot]  <= answer_line;
      end
      if (answer_op == META_OP_PATCH || answer_op == META_OP_UNPIN)
        pin_valid_q[answer_slot] <= 1'b0;
    end
  end

  // Counts for the tests
  always @(posedge clk_i) begin
    bit dropped;
    dropped = tree_rsp_valid && answer_op == META_OP_PIN_PROBE && tree_rsp.miss &&
        seen_hit.exists(answer_line);
    if (attempt_end) seen_hit.delete();
    else if (tree_rsp_valid && answer_probe && !tree_rsp.miss) seen_hit[answer_line] = 1;
    if (rst_ni && !ctrl_fail_i) begin
      if (tree_rsp_valid && answer_op == META_OP_PIN_PROBE) begin
        bm_tb_pin_pkg::pin_probes++;
        if (tree_rsp.miss) bm_tb_pin_pkg::pin_probe_misses++;
      end
      if (dropped) begin
        bm_tb_pin_pkg::pin_drops++;
        bm_tb_pin_pkg::pin_misses[answer_line]++;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (!pin_valid_q[s]) continue;
        bm_tb_pin_pkg::pinned_cycles[pin_line_q[s]]++;
        if (fill_valid && fill_ready && fill.line_addr[SET_W-1:0] == pin_line_q[s][SET_W-1:0]
            || tree_req_valid && tree_req_ready && tree_req.op == META_OP_INSERT
            && tree_req.word == '0 && tree_req.line_addr[SET_W-1:0] == pin_line_q[s][SET_W-1:0])
          bm_tb_pin_pkg::pinned_set_fills[pin_line_q[s]]++;
      end
    end
  end

  // A pinned node answers every probe until its pin is released
  a_pinned_node_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_fail_i)
      tree_rsp_valid && answer_probe && answer_on_pin |-> !tree_rsp.miss)
  else $error("probe of pinned node %h answered miss", answer_line);

  c_pin_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tree_rsp_valid && answer_op == META_OP_PIN_PROBE && tree_rsp.miss);

  c_fill_into_pinned_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid && fill_ready && pin_valid_q != '0);

endmodule
