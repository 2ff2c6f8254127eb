// Tree engine assertions, bound into bm_tree_engine
module bm_tree_engine_checker
  import bm_pkg::*;
  import bm_tree_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input cfg_t                                  cfg_i,
    input logic                                  ctrl_flush_i,
    input logic                                  ctrl_zeroize_i,
    input logic                                  tree_ctrl_busy_o,
    input logic                                  tree_mac_gen_valid_o,
    input mac_gen_beat_t                         tree_mac_gen_beat_o,
    input logic                                  mac_tree_gen_ready_i,
    input logic                                  mac_tree_gen_valid_i,
    input mac_gen_rsp_t                          mac_tree_gen_rsp_i,
    input logic                                  tree_mem_ar_valid_o,
    input eng_cmd_t                              tree_mem_ar_o,
    input logic                                  mem_tree_ar_ready_i,
    input logic                                  mem_tree_r_valid_i,
    input eng_r_t                                mem_tree_r_i,
    input logic                                  tree_mem_aw_valid_o,
    input eng_cmd_t                              tree_mem_aw_o,
    input logic                                  mem_tree_aw_ready_i,
    input logic                                  tree_mem_w_valid_o,
    input eng_w_t                                tree_mem_w_o,
    input logic                                  mem_tree_w_ready_i,
    input logic                                  mem_tree_b_valid_i,
    input eng_b_t                                mem_tree_b_i,
    input logic                                  cache_tree_verify_valid_i,
    input logic          [        NUM_MSHRS-1:0] cache_tree_verify_wait_i,
    input logic          [NUM_EVICT_ENTRIES-1:0] cache_tree_update_wait_i,
    input logic                                  tree_cache_verify_ready_o,
    input logic                                  tree_cache_fill_valid_o,
    input eng_r_t                                tree_cache_fill_o,
    input logic                                  cache_tree_fill_ready_i,
    input logic                                  cache_tree_update_valid_i,
    input logic                                  tree_cache_update_ready_o,
    input logic                                  cache_tree_line_valid_i,
    input logic                                  tree_cache_update_done_o,
    input logic                                  tree_cache_req_valid_o,
    input meta_req_t                             tree_cache_req_o,
    input logic                                  cache_tree_req_ready_i,
    input logic                                  cache_tree_rsp_valid_i,
    input meta_rsp_t                             cache_tree_rsp_i,
    input logic                                  tree_cache_update_drop_o,
    input logic          [     TREE_ENTRY_W-1:0] tree_cache_update_entry_o,
    input logic                                  tree_ctrl_fault_valid_o,
    input fault_t                                tree_ctrl_fault_o,
    input logic          [       WALK_SLOTS-1:0] slot_idle,
    input logic          [       WALK_SLOTS-1:0] slot_update,
    input tree_entry_t   [       TREE_ARITY-1:0] root_q,
    input logic          [       WALK_SLOTS-1:0] claim_valid,
    input line_addr_t    [       WALK_SLOTS-1:0] claim_page,
    input tree_level_t   [       WALK_SLOTS-1:0] claim_low,
    input tree_level_t   [       WALK_SLOTS-1:0] claim_high,
    input logic                                  read_define,
    input node_index_t                           read_define_index,
    input line_addr_t                            read_define_line,
    input logic                                  stream_room,
    input logic                                  clock_enable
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

  a_write_index_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_mem_aw_valid_o |-> tree_mem_aw_o.index < ENG_INDEX_W'(WRITE_IDS))
  else $error("node write index %0d outside the write pool", tree_mem_aw_o.index);

  a_read_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_tree_r_valid_i |-> read_open_q[mem_tree_r_i.index])
  else $error("node read beat with no read outstanding");

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_tree_b_valid_i |-> write_open_q[mem_tree_b_i.index])
  else $error("node write response with no write outstanding");

  // Streamed rows wait beside memory beats, and the wait never overflows
  a_stream_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cache_tree_line_valid_i |-> stream_room)
  else $error("streamed row with no room to wait");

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
      && tree_cache_req_o.op inside {META_OP_PROBE, META_OP_PIN_PROBE, META_OP_INSERT,
      META_OP_PATCH, META_OP_UNPIN})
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

  // Answers in request order: the op and slot of every open request
  localparam int unsigned SHADOW = 32;
  localparam int unsigned SHADOW_W = $clog2(SHADOW);

  meta_op_e shadow_op_q[SHADOW];
  logic [WALK_SLOT_W-1:0] shadow_slot_q[SHADOW];
  logic [SHADOW_W-1:0] shadow_head_q;
  logic [SHADOW_W-1:0] shadow_tail_q;
  meta_op_e answer_op;
  logic [WALK_SLOT_W-1:0] answer_slot;
  logic [WALK_SLOTS-1:0] pin_q;

  assign answer_op   = shadow_op_q[shadow_head_q];
  assign answer_slot = shadow_slot_q[shadow_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_head_q <= '0;
      shadow_tail_q <= '0;
      pin_q <= '0;
    end else begin
      if (node_fire) shadow_tail_q <= shadow_tail_q + 1'b1;
      if (cache_tree_rsp_valid_i) begin
        shadow_head_q <= shadow_head_q + 1'b1;
        if (answer_op == META_OP_PIN_PROBE && !cache_tree_rsp_i.miss) pin_q[answer_slot] <= 1'b1;
        if (answer_op == META_OP_PATCH || answer_op == META_OP_UNPIN) pin_q[answer_slot] <= 1'b0;
      end
      if (ctrl_flush_i) pin_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_fire) begin
      shadow_op_q[shadow_tail_q]   <= tree_cache_req_o.op;
      shadow_slot_q[shadow_tail_q] <= WALK_SLOT_W'(tree_cache_req_o.tag);
    end
  end

  // A slot holds at most one pin, and a patch always finds its pin
  a_one_pin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_tree_rsp_valid_i && answer_op == META_OP_PIN_PROBE && !cache_tree_rsp_i.miss
      |-> !pin_q[answer_slot])
  else $error("slot %0d pinned a second way", answer_slot);

  a_patch_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_tree_rsp_valid_i && answer_op == META_OP_PATCH |-> !cache_tree_rsp_i.miss)
  else $error("patch of slot %0d answered with miss", answer_slot);

  a_patch_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      node_fire && tree_cache_req_o.op == META_OP_PATCH
      |-> pin_q[WALK_SLOT_W'(tree_cache_req_o.tag)])
  else $error("patch sent by a slot without a pin");

  // Claims: a node is claimed by at most one slot
  function automatic logic claims_meet(line_addr_t page_a, tree_level_t low_a, tree_level_t high_a,
                                       line_addr_t page_b, tree_level_t low_b, tree_level_t high_b);
    for (int k = 1; k < TREE_DEPTH_MAX; k++) begin
      if (k >= low_a && k <= high_a && k >= low_b && k <= high_b
          && (page_a >> (3 * k)) == (page_b >> (3 * k))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic claims_overlap;

  always_comb begin
    claims_overlap = 1'b0;
    for (int a = 0; a < WALK_SLOTS; a++) begin
      for (int b = a + 1; b < WALK_SLOTS; b++) begin
        if (claim_valid[a] && claim_valid[b] && claims_meet(
                claim_page[a],
                claim_low[a],
                claim_high[a],
                claim_page[b],
                claim_low[b],
                claim_high[b]
            )) begin
          claims_overlap = 1'b1;
        end
      end
    end
  end

  a_claims_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !claims_overlap)
  else $error("one node claimed by two slots");

  // A node read is issued only for a node its own slot claims, never for one of another slot
  logic [  WALK_SLOTS-1:0] read_claimed;
  logic [ WALK_SLOT_W-1:0] read_slot;
  logic [WALK_LEVEL_W-1:0] read_level;

  assign read_slot  = read_define_index[$bits(node_index_t)-1-:WALK_SLOT_W];
  assign read_level = read_define_index[WALK_LEVEL_W-1:0];

  always_comb begin
    for (int t = 0; t < WALK_SLOTS; t++) begin
      read_claimed[t] = claim_valid[t] && tree_level_t'(read_level) >= claim_low[t]
          && tree_level_t'(read_level) <= claim_high[t]
          && read_define_line == level_base(cfg_i.ctr_base_line, cfg_i.tree_base_line, read_level) +
          (claim_page[t] >> (3 * read_level));
    end
  end

  a_read_not_claimed_elsewhere :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort)
      read_define && read_level != '0 |-> (read_claimed & ~(WALK_SLOTS'(1) << read_slot)) == '0)
  else $error("node read of line %h claimed by another slot", read_define_line);

  a_read_claimed_here :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort)
      read_define && read_level != '0 |-> read_claimed[read_slot])
  else $error("node read of line %h without a claim", read_define_line);

  c_walks_side_by_side :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(slot_update) >= 2);

  c_claims_two :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(claim_valid) >= 2);

  a_start_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tree_cache_verify_ready_o && tree_cache_update_ready_o))
  else $error("verify and update walk started in one cycle");

  a_drop_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_update_drop_o |-> tree_cache_update_done_o)
  else $error("update drop without its done pulse");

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

  // Unit clock gate. A request waiting for its walk keeps the unit busy, offered or not.
  localparam int unsigned IDLE_CYCLES = 16;

  logic waiting;
  logic quiet;

  assign waiting = (|cache_tree_verify_wait_i) || (|cache_tree_update_wait_i);
  assign quiet = !cache_tree_verify_valid_i && !cache_tree_update_valid_i
      && !cache_tree_line_valid_i && !mem_tree_r_valid_i && !mem_tree_b_valid_i
      && !mac_tree_gen_valid_i && !ctrl_flush_i && !ctrl_zeroize_i && !tree_ctrl_busy_o
      && !cache_tree_rsp_valid_i && !waiting;

  a_gate_covers_inputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_tree_verify_valid_i || cache_tree_update_valid_i || cache_tree_line_valid_i
      || mem_tree_r_valid_i || mem_tree_b_valid_i || mac_tree_gen_valid_i || ctrl_flush_i
      || ctrl_zeroize_i || cache_tree_rsp_valid_i || waiting |-> clock_enable)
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
  assign unused_rsp = ^mac_tree_gen_rsp_i ^ (^tree_cache_update_entry_o) ^ (^cache_tree_rsp_i);

endmodule
