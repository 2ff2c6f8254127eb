// Tree engine assertions, bound into bm_tree_engine
module bm_tree_engine_checker
  import bm_pkg::*;
  import bm_tree_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input cfg_t                           cfg_i,
    input logic                           ctrl_flush_i,
    input logic                           ctrl_zeroize_i,
    input logic                           tree_ctrl_busy_o,
    input logic                           tree_mac_gen_valid_o,
    input mac_gen_beat_t                  tree_mac_gen_beat_o,
    input logic                           mac_tree_gen_ready_i,
    input logic                           mac_tree_gen_valid_i,
    input mac_gen_rsp_t                   mac_tree_gen_rsp_i,
    input logic                           tree_mem_ar_valid_o,
    input eng_cmd_t                       tree_mem_ar_o,
    input logic                           mem_tree_ar_ready_i,
    input logic                           mem_tree_r_valid_i,
    input eng_r_t                         mem_tree_r_i,
    input logic                           tree_mem_aw_valid_o,
    input eng_cmd_t                       tree_mem_aw_o,
    input logic                           mem_tree_aw_ready_i,
    input logic                           tree_mem_w_valid_o,
    input eng_w_t                         tree_mem_w_o,
    input logic                           mem_tree_w_ready_i,
    input logic                           mem_tree_b_valid_i,
    input eng_b_t                         mem_tree_b_i,
    input logic                           cache_tree_verify_valid_i,
    input logic                           tree_cache_verify_ready_o,
    input logic                           tree_cache_fill_valid_o,
    input eng_r_t                         tree_cache_fill_o,
    input logic                           cache_tree_fill_ready_i,
    input logic                           cache_tree_update_valid_i,
    input logic                           tree_cache_update_ready_o,
    input logic                           cache_tree_line_valid_i,
    input logic                           tree_cache_update_done_o,
    input logic                           tree_cache_req_valid_o,
    input meta_req_t                      tree_cache_req_o,
    input logic                           cache_tree_req_ready_i,
    input logic                           cache_tree_rsp_valid_i,
    input meta_rsp_t                      cache_tree_rsp_i,
    input logic                           probe_write,
    input logic                           tree_ctrl_fault_valid_o,
    input fault_t                         tree_ctrl_fault_o,
    input logic          [WALK_SLOTS-1:0] slot_idle,
    input logic          [WALK_SLOTS-1:0] slot_update,
    input tree_entry_t   [TREE_ARITY-1:0] root_q,
    input logic                           clock_enable
);

  localparam int unsigned ENG_IDS = 2 ** ENG_INDEX_W;

  logic abort;
  assign abort = ctrl_zeroize_i || cfg_i.fail;

  // Handshakes hold their payload until taken
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_mem_ar_valid_o && !mem_tree_ar_ready_i |=> tree_mem_ar_valid_o
      && $stable(
      tree_mem_ar_o
  ))
  else $error("node read changed before it was taken");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_mem_aw_valid_o && !mem_tree_aw_ready_i |=> tree_mem_aw_valid_o
      && $stable(
      tree_mem_aw_o
  ))
  else $error("node write changed before it was taken");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_mem_w_valid_o && !mem_tree_w_ready_i |=> tree_mem_w_valid_o
      && $stable(
      tree_mem_w_o
  ))
  else $error("node write beat changed before it was taken");

  a_gen_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort)
      tree_mac_gen_valid_o && !mac_tree_gen_ready_i |=> tree_mac_gen_valid_o
      && $stable(
      tree_mac_gen_beat_o
  ))
  else $error("generation beat changed before it was taken");

  a_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_fill_valid_o && !cache_tree_fill_ready_i |=> tree_cache_fill_valid_o
      && $stable(
      tree_cache_fill_o
  ))
  else $error("fill beat changed before it was taken");

  a_gen_node_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_mac_gen_valid_o |-> tree_mac_gen_beat_o.kind == MAC_KIND_NODE
      && tree_mac_gen_beat_o.level < cfg_i.tree_depth)
  else $error("generation beat that is no node of the tree");

  // Reads and writes by index: unique while outstanding, every answer has its request
  logic [ENG_IDS-1:0] read_open_q;
  logic [ENG_IDS-1:0] write_open_q;
  logic [ENG_IDS-1:0] write_data_q;
  logic ar_fire;
  logic aw_fire;

  assign ar_fire = tree_mem_ar_valid_o && mem_tree_ar_ready_i;
  assign aw_fire = tree_mem_aw_valid_o && mem_tree_aw_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q  <= '0;
      write_open_q <= '0;
    end else begin
      if (mem_tree_r_valid_i && mem_tree_r_i.last) read_open_q[mem_tree_r_i.index] <= 1'b0;
      if (ar_fire) read_open_q[tree_mem_ar_o.index] <= 1'b1;
      if (mem_tree_b_valid_i) write_open_q[mem_tree_b_i.index] <= 1'b0;
      if (aw_fire) write_open_q[tree_mem_aw_o.index] <= 1'b1;
    end
  end

  a_read_index_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire |-> !read_open_q[tree_mem_ar_o.index])
  else $error("node read index %0d reused while outstanding", tree_mem_ar_o.index);

  a_write_index_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire |-> !write_open_q[tree_mem_aw_o.index])
  else $error("node write index %0d reused while outstanding", tree_mem_aw_o.index);

  a_read_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_tree_r_valid_i |-> read_open_q[mem_tree_r_i.index])
  else $error("node read beat with no read outstanding");

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_tree_b_valid_i |-> write_open_q[mem_tree_b_i.index])
  else $error("node write response with no write outstanding");

  // Memory beats, streamed line beats and probed words share one store write port
  a_store_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {mem_tree_r_valid_i, cache_tree_line_valid_i, probe_write}
  ))
  else $error("two writes of the node store in one cycle");

  // Node requests to the cache: held until taken, tree class only, one answer each
  localparam int unsigned COUNT_W = $clog2(NODE_REQS + 2);

  logic node_fire;
  logic [COUNT_W-1:0] node_open_q;
  logic insert_open_q;
  line_addr_t insert_line_q;
  logic [BEAT_W-1:0] insert_word_q;

  assign node_fire = tree_cache_req_valid_o && cache_tree_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_open_q   <= '0;
      insert_open_q <= 1'b0;
    end else begin
      node_open_q <= node_open_q + COUNT_W'(node_fire) - COUNT_W'(cache_tree_rsp_valid_i);
      if (node_fire) begin
        insert_open_q <= tree_cache_req_o.op == META_OP_INSERT
            && tree_cache_req_o.word != BEAT_W'(BEATS_PER_LINE - 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_fire) begin
      insert_line_q <= tree_cache_req_o.line_addr;
      insert_word_q <= tree_cache_req_o.word;
    end
  end

  a_node_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_req_valid_o && !cache_tree_req_ready_i |=> tree_cache_req_valid_o
      && $stable(
      tree_cache_req_o
  ))
  else $error("node request changed before it was taken");

  a_node_req_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_req_valid_o |-> tree_cache_req_o.cls == META_CLASS_TREE
      && tree_cache_req_o.op inside {META_OP_PROBE, META_OP_INSERT, META_OP_PATCH})
  else $error("node request with class %0d op %0d", tree_cache_req_o.cls, tree_cache_req_o.op);

  a_node_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_tree_rsp_valid_i |-> node_open_q != '0)
  else $error("node answer with no request open");

  a_node_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      node_open_q + COUNT_W'(tree_cache_req_valid_o) <= COUNT_W'(NODE_REQS))
  else $error("more node requests open than answers have room");

  // The four words of an insert go out back to back, with nothing between them
  a_insert_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      insert_open_q |-> tree_cache_req_valid_o && tree_cache_req_o.op == META_OP_INSERT
      && tree_cache_req_o.line_addr == insert_line_q
      && tree_cache_req_o.word == insert_word_q + 1'b1)
  else $error("insert of line %h broken after word %0d", insert_line_q, insert_word_q);

  a_insert_first_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_req_valid_o && tree_cache_req_o.op == META_OP_INSERT && !insert_open_q
      |-> tree_cache_req_o.word == '0)
  else $error("insert that does not start at word 0");

  // A flush comes only once every node request is answered
  a_flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_flush_i |-> node_open_q == '0 && !tree_cache_req_valid_o)
  else $error("flush with node requests open");

  c_node_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cache_tree_rsp_valid_i && !cache_tree_rsp_i.miss);

  c_node_room_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      node_open_q + COUNT_W'(tree_cache_req_valid_o) == COUNT_W'(NODE_REQS));

  // An update walk runs alone, in slot 0
  a_update_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |slot_update |-> slot_update == 1 && slot_idle[WALK_SLOTS-1:1] == '1)
  else $error("update walk beside another walk");

  a_start_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tree_cache_verify_ready_o && tree_cache_update_ready_o))
  else $error("verify and update walk started in one cycle");

  a_update_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_update_ready_o |-> slot_idle == '1)
  else $error("update walk started while a walk runs");

  a_verify_ready_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_verify_ready_o |-> cache_tree_verify_valid_i)
  else $error("verify walk accepted without a request");

  a_update_ready_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_update_ready_o |-> cache_tree_update_valid_i)
  else $error("update walk accepted without a request");

  // Faults carry a tree type, and update-walk and write-back faults are fatal
  a_fault_type :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_ctrl_fault_valid_o |-> (tree_ctrl_fault_o.fault_type == FAULT_TREE_VERIFY
      && !tree_ctrl_fault_o.fatal) || (tree_ctrl_fault_o.fault_type == FAULT_META_READ
      && !tree_ctrl_fault_o.fatal) || (tree_ctrl_fault_o.fault_type == FAULT_TREE_UPDATE
      && tree_ctrl_fault_o.fatal) || (tree_ctrl_fault_o.fault_type == FAULT_META_WRITE
      && tree_ctrl_fault_o.fatal))
  else $error("tree fault with a wrong type or fatal flag");

  // The root is empty after a flush or zeroization
  a_root_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_flush_i || ctrl_zeroize_i |=> root_q == '0)
  else $error("root not cleared");

  // Unit clock gate
  localparam int unsigned IDLE_CYCLES = 16;

  logic quiet;

  assign quiet = !cache_tree_verify_valid_i && !cache_tree_update_valid_i
      && !cache_tree_line_valid_i && !mem_tree_r_valid_i && !mem_tree_b_valid_i
      && !mac_tree_gen_valid_i && !ctrl_flush_i && !ctrl_zeroize_i && !tree_ctrl_busy_o
      && !cache_tree_rsp_valid_i;

  a_gate_covers_inputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_tree_verify_valid_i || cache_tree_update_valid_i || cache_tree_line_valid_i
      || mem_tree_r_valid_i || mem_tree_b_valid_i || mac_tree_gen_valid_i || ctrl_flush_i
      || ctrl_zeroize_i || cache_tree_rsp_valid_i |-> clock_enable)
  else $error("tree engine input with the clock gate closed");

  a_gate_covers_outputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_mem_ar_valid_o || tree_mem_aw_valid_o || tree_mem_w_valid_o || tree_mac_gen_valid_o
      || tree_cache_fill_valid_o || tree_ctrl_fault_valid_o || tree_cache_req_valid_o
      |-> clock_enable)
  else $error("tree engine output moves with the clock gate closed");

  /* verilator lint_off TICKCOUNT */
  a_gate_closes_when_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet [* IDLE_CYCLES] |-> !clock_enable)
  else $error("clock gate open after %0d quiet cycles", IDLE_CYCLES);
  /* verilator lint_on TICKCOUNT */

  c_every_slot_walks :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_idle == '0);

  c_update_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |slot_update);

  logic unused_rsp;
  assign unused_rsp = ^mac_tree_gen_rsp_i ^ tree_cache_update_done_o ^ (^cache_tree_rsp_i);

endmodule
