// Metadata cache assertions, bound into bm_meta_cache
module bm_meta_cache_checker
  import bm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ctrl_fail_i,
    input logic [NUM_META_CLIENTS-1:0] cli_cache_req_valid_i,
    input meta_req_t cli_cache_req_i[NUM_META_CLIENTS],
    input logic [NUM_META_CLIENTS-1:0] cache_cli_req_ready_o,
    input logic [NUM_META_CLIENTS-1:0] cache_cli_rsp_valid_o,
    input meta_rsp_t cache_cli_rsp_o[NUM_META_CLIENTS],
    input logic cache_mem_ar_valid_o,
    input eng_cmd_t cache_mem_ar_o,
    input logic mem_cache_ar_ready_i,
    input logic mem_cache_r_valid_i,
    input logic [2:0] mem_cache_r_i_index,
    input logic cache_mem_aw_valid_o,
    input eng_cmd_t cache_mem_aw_o,
    input logic mem_cache_aw_ready_i,
    input logic cache_mem_w_valid_o,
    input eng_w_t cache_mem_w_o,
    input logic mem_cache_w_ready_i,
    input logic mem_cache_b_valid_i,
    input eng_b_t mem_cache_b_i,
    input logic ctrl_flush_i,
    input logic cache_ctrl_idle_o,
    input logic [NUM_EVICT_ENTRIES-1:0] evict_busy,
    input line_addr_t [NUM_EVICT_ENTRIES-1:0] evict_line,
    input logic [NUM_MSHRS-1:0] mshr_busy,
    input logic any_line_valid,
    input logic s1_open,
    input logic s1_valid_q,
    input logic s2_advance,
    input logic s3_done,
    input logic fill_valid,
    input logic move_grant,
    input logic copy_grant,
    input logic ar_issue,
    input logic copy_start,
    input logic writeback_start,
    input logic move_start,
    input logic store_read,
    input logic store_write,
    input logic tag_ram_enable,
    input logic fault_load,
    input logic clock_enable,
    input logic cache_tree_verify_valid_o,
    input logic tree_cache_verify_ready_i,
    input line_addr_t cache_tree_verify_line_o,
    input logic [2:0] cache_tree_verify_mshr_o,
    input logic tree_cache_fill_valid_i,
    input eng_r_t tree_cache_fill_i,
    input logic cache_tree_fill_ready_o,
    input logic cache_tree_update_valid_o,
    input logic tree_cache_update_ready_i,
    input logic cache_tree_line_valid_o,
    input logic tree_cache_update_done_i,
    input logic [NUM_MSHRS-1:0] mshr_walk,
    input logic ar_issue_walk,
    input logic walk_active,
    input logic walk_taken_back,
    input logic walk_written_early,
    input logic done_not_walking,
    input logic [NUM_EVICT_ENTRIES-1:0] walk_candidate,
    input logic [NUM_EVICT_ENTRIES-1:0][TREE_LEVEL_W-1:0] evict_level,
    input logic [TREE_LEVEL_W-1:0] cache_tree_update_level_o,
    input logic node_decision,
    input logic commit_alloc,
    input logic commit_merge,
    input logic commit_bounce,
    input logic commit_insert,
    input logic commit_patch,
    input logic update_valid,
    input logic update_dirty,
    input logic update_was_dirty,
    input meta_class_e update_way_cls,
    input logic [META_WAYS-1:0] set_pinned,
    input logic victim_pinned,
    input logic insert_pinned,
    input logic insert_overwrites_dirty,
    input logic pin_set,
    input logic pin_set_again,
    input logic patch_on_pin
);

  localparam int unsigned NUM_TAGS = 2 ** META_TAG_W;
  localparam int unsigned ENG_IDS = 2 ** ENG_INDEX_W;

  // Open requests by client and tag, with their line and arrival order
  logic [NUM_META_CLIENTS-1:0][NUM_TAGS-1:0] open_q;
  logic [NUM_META_CLIENTS-1:0][NUM_TAGS-1:0] open_node_q;
  line_addr_t open_line_q[NUM_META_CLIENTS][NUM_TAGS];
  longint unsigned open_order_q[NUM_META_CLIENTS][NUM_TAGS];
  longint unsigned order_q;

  logic [NUM_META_CLIENTS-1:0] accept;
  logic [NUM_META_CLIENTS-1:0] counted;
  logic [NUM_META_CLIENTS-1:0] tag_reused;
  logic [NUM_META_CLIENTS-1:0] response_unmatched;
  logic [NUM_META_CLIENTS-1:0] response_overtakes;
  logic [NUM_META_CLIENTS-1:0] node_overtakes;
  logic [NUM_META_CLIENTS-1:0] miss_misplaced;

  function automatic logic is_node_op(meta_op_e op);
    return op == META_OP_PROBE || op == META_OP_PIN_PROBE || op == META_OP_INSERT
        || op == META_OP_PATCH || op == META_OP_UNPIN;
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_META_CLIENTS; c++) begin
      meta_rsp_t rsp;
      rsp = cache_cli_rsp_o[c];
      accept[c] = cli_cache_req_valid_i[c] && cache_cli_req_ready_o[c];
      counted[c] = accept[c] && (cli_cache_req_i[c].op != META_OP_PREFETCH);
      tag_reused[c] = counted[c] && open_q[c][cli_cache_req_i[c].tag];
      response_unmatched[c] = cache_cli_rsp_valid_o[c] && !open_q[c][rsp.tag];
      response_overtakes[c] = 1'b0;
      node_overtakes[c] = 1'b0;
      miss_misplaced[c] = 1'b0;
      if (cache_cli_rsp_valid_o[c] && open_q[c][rsp.tag]) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (open_q[c][t] && open_line_q[c][t] == open_line_q[c][rsp.tag]
              && open_order_q[c][t] < open_order_q[c][rsp.tag]) begin
            response_overtakes[c] = 1'b1;
          end
          if (open_q[c][t] && open_node_q[c][t] && open_node_q[c][rsp.tag]
              && open_order_q[c][t] < open_order_q[c][rsp.tag]) begin
            node_overtakes[c] = 1'b1;
          end
        end
        miss_misplaced[c] = open_node_q[c][rsp.tag] ? rsp.err : rsp.miss;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      open_node_q <= '0;
      order_q <= '0;
    end else begin
      order_q <= order_q + 1;
      for (int c = 0; c < NUM_META_CLIENTS; c++) begin
        if (cache_cli_rsp_valid_o[c]) begin
          open_q[c][cache_cli_rsp_o[c].tag] <= 1'b0;
        end
        if (counted[c]) begin
          open_q[c][cli_cache_req_i[c].tag] <= 1'b1;
          open_node_q[c][cli_cache_req_i[c].tag] <= is_node_op(cli_cache_req_i[c].op);
          open_line_q[c][cli_cache_req_i[c].tag] <= cli_cache_req_i[c].line_addr;
          open_order_q[c][cli_cache_req_i[c].tag] <= order_q;
        end
      end
    end
  end

  // Downstream lines in flight
  logic [ENG_IDS-1:0] read_open_q;
  logic [ENG_IDS-1:0] write_open_q;
  line_addr_t write_line_q[ENG_IDS];
  logic ar_fire;
  logic aw_fire;
  logic fill_during_write;
  logic second_write;
  logic [$clog2(NUM_MSHRS+1)-1:0] mshrs_in_use;
  logic evict_duplicate;

  assign ar_fire = cache_mem_ar_valid_o && mem_cache_ar_ready_i;
  assign aw_fire = cache_mem_aw_valid_o && mem_cache_aw_ready_i;

  always_comb begin
    fill_during_write = 1'b0;
    second_write = 1'b0;
    for (int i = 0; i < ENG_IDS; i++) begin
      if (write_open_q[i] && ar_fire && write_line_q[i] == cache_mem_ar_o.line_addr) begin
        fill_during_write = 1'b1;
      end
      if (write_open_q[i] && aw_fire && write_line_q[i] == cache_mem_aw_o.line_addr) begin
        second_write = 1'b1;
      end
    end
    mshrs_in_use = '0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      mshrs_in_use += $bits(mshrs_in_use)'(mshr_busy[m]);
    end
    evict_duplicate = 1'b0;
    for (int e = 0; e < NUM_EVICT_ENTRIES; e++) begin
      for (int f = e + 1; f < NUM_EVICT_ENTRIES; f++) begin
        if (evict_busy[e] && evict_busy[f] && evict_line[e] == evict_line[f]) begin
          evict_duplicate = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q  <= '0;
      write_open_q <= '0;
    end else begin
      if (mem_cache_b_valid_i) begin
        write_open_q[mem_cache_b_i.index] <= 1'b0;
      end
      if (ar_fire) begin
        read_open_q[cache_mem_ar_o.index] <= 1'b1;
      end
      if (aw_fire) begin
        write_open_q[cache_mem_aw_o.index] <= 1'b1;
        write_line_q[cache_mem_aw_o.index] <= cache_mem_aw_o.line_addr;
      end
    end
  end

  // Fill ends are not visible here, so an index is only checked against its own AR
  logic unused_read_open;
  assign unused_read_open = ^read_open_q;

  // Requests and responses
  for (genvar c = 0; c < NUM_META_CLIENTS; c++) begin : g_client
    meta_req_t request;
    assign request = cli_cache_req_i[c];

    a_tag_unique :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !tag_reused[c])
    else $error("client %0d reused an open request tag", c);

    a_one_response :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !response_unmatched[c])
    else $error("client %0d got a response with no open READ or WRITE", c);

    a_line_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !response_overtakes[c])
    else $error("client %0d got a response ahead of an older request to the same line", c);

    a_node_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !node_overtakes[c])
    else $error("client %0d got a node answer ahead of an older node operation", c);

    a_node_miss_bit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !miss_misplaced[c])
    else $error("client %0d got miss on a plain request or an error on a node operation", c);

    // Compare against a registered copy, which both simulators sample the same way
    logic held_q;
    meta_req_t held_request_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= 1'b0;
      end else begin
        held_q <= cli_cache_req_valid_i[c] && !cache_cli_req_ready_o[c];
      end
    end

    always_ff @(posedge clk_i) begin
      held_request_q <= request;
    end

    a_request_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q |-> cli_cache_req_valid_i[c] && request == held_request_q)
    else $error("client %0d changed a request before it was taken", c);
  end

  a_idle_means_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cache_ctrl_idle_o |-> open_q == '0)
  else $error("cache idle with a request unanswered");

  // Engine port handshakes
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_mem_ar_valid_o && !mem_cache_ar_ready_i |=> cache_mem_ar_valid_o
      && $stable(
      cache_mem_ar_o
  ))
  else $error("fill request changed before it was taken");

  // A write-back still waiting for its AW handshake is withdrawn when the fail state starts
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_fail_i)
      cache_mem_aw_valid_o && !mem_cache_aw_ready_i |=> cache_mem_aw_valid_o
      && $stable(
      cache_mem_aw_o
  ))
  else $error("write-back request changed before it was taken");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ctrl_fail_i)
      cache_mem_w_valid_o && !mem_cache_w_ready_i |=> cache_mem_w_valid_o
      && $stable(
      cache_mem_w_o
  ))
  else $error("write-back beat changed before it was taken");

  // Downstream traffic per metadata line
  a_fill_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire |-> cache_mem_ar_o.index < ENG_INDEX_W'(NUM_MSHRS))
  else $error("fill with an index past the miss registers");

  a_writeback_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire |-> cache_mem_aw_o.index >= ENG_INDEX_W'(NUM_MSHRS) && !write_open_q[cache_mem_aw_o.index])
  else $error("write-back with an index outside the buffer or already in flight");

  a_no_fill_during_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_during_write)
  else $error("fill of a line whose write-back is in flight");

  a_one_write_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !second_write)
  else $error("second write-back of one line in flight");

  a_mshr_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshrs_in_use <= $bits(
      mshrs_in_use
  )'(NUM_MSHRS))
  else $error("more miss registers in use than exist");

  a_one_entry_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !evict_duplicate)
  else $error("two eviction-buffer entries for one line");

  a_idle_means_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_ctrl_idle_o |-> mshr_busy == '0 && evict_busy == '0)
  else $error("cache idle with a miss register or eviction entry in use");

  // Counter blocks come only from verify walks and leave only after update walks
  logic [2:0] line_beats_q;
  logic verify_fire;
  logic update_fire;

  assign verify_fire = cache_tree_verify_valid_o && tree_cache_verify_ready_i;
  assign update_fire = cache_tree_update_valid_o && tree_cache_update_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_beats_q <= '0;
    end else if (ctrl_flush_i || update_fire) begin
      line_beats_q <= '0;
    end else if (cache_tree_line_valid_o) begin
      line_beats_q <= line_beats_q + 1'b1;
    end
  end

  a_no_plain_counter_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ar_issue_walk)
  else $error("counter block fetched from memory without a verify walk");

  a_memory_beat_not_walked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_cache_r_valid_i |-> !mshr_walk[mem_cache_r_i_index])
  else $error("memory fill beat for a miss register that waits for a verify walk");

  a_verify_walk_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_tree_verify_valid_o |-> mshr_walk[cache_tree_verify_mshr_o])
  else $error("verify walk offered for a miss register that needs none");

  a_tree_beat_fetching :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_fill_valid_i && cache_tree_fill_ready_o |->
      mshr_walk[tree_cache_fill_i.index[2:0]] && !mem_cache_r_valid_i)
  else $error("verified fill beat for a miss register that is not waiting for one");

  a_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_fill_valid_i && !cache_tree_fill_ready_o |=> tree_cache_fill_valid_i
      && $stable(
      tree_cache_fill_i
  ))
  else $error("verified fill beat changed before it was taken");

  a_one_line_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_fire |-> !walk_active)
  else $error("update walk started while the previous line was still streaming");

  a_line_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_tree_line_valid_o |-> walk_active && line_beats_q < 3'd4)
  else $error("line beat outside an update walk or past its four beats");

  a_update_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_update_done_i |-> !done_not_walking)
  else $error("update walk finished for an entry that is not walking or before it had its line");

  // The waiting entry highest in the tree is offered first
  logic offer_passes_higher;

  always_comb begin
    offer_passes_higher = 1'b0;
    for (int e = 0; e < NUM_EVICT_ENTRIES; e++) begin
      if (walk_candidate[e] && evict_level[e] > cache_tree_update_level_o) begin
        offer_passes_higher = 1'b1;
      end
    end
  end

  a_update_highest_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_tree_update_valid_o |-> !offer_passes_higher)
  else $error("update offered below a waiting entry higher in the tree");

  a_walk_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_taken_back && !walk_written_early)
  else $error("eviction entry under an update walk taken back or written back");

  a_gate_covers_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_cache_fill_valid_i || tree_cache_update_done_i || verify_fire || update_fire
      || cache_tree_line_valid_o |-> clock_enable)
  else $error("tree engine traffic with the clock gate closed");

  // Node operations never take a miss register or a replay slot, and only a patch dirties a node
  a_node_no_resources :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      node_decision |-> !commit_alloc && !commit_merge && !commit_bounce)
  else $error("node operation allocated a miss register or replay slot, or bounced");

  a_node_dirty_by_patch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid && update_dirty && !update_was_dirty && update_way_cls == META_CLASS_TREE
      |-> commit_patch)
  else $error("tree node made dirty other than by a patch");

  // Pins
  a_victim_not_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_alloc |-> !victim_pinned)
  else $error("miss took a pinned way");

  a_insert_not_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_insert |-> !insert_pinned)
  else $error("node insert took a pinned way");

  // A dirty victim of an update walk's insert leaves through the eviction buffer first
  a_insert_keeps_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !insert_overwrites_dirty)
  else $error("node insert overwrote a dirty line");

  a_one_pin_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pin_set |-> !pin_set_again)
  else $error("pinning probe hit for a slot that already holds a pin");

  a_patch_on_pin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_patch |-> patch_on_pin)
  else $error("patch wrote a way that is not its slot's valid pinned node");

  c_pin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_set);

  c_patch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_patch);

  c_pinned_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_alloc && set_pinned != '0);

  c_verify_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) verify_fire);

  c_update_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) update_fire);

  // Flush: only when idle, and it leaves nothing behind
  a_flush_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_flush_i |-> cache_ctrl_idle_o)
  else $error("flush while the cache is busy");

  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_flush_i |=> cache_ctrl_idle_o && !any_line_valid && !cache_mem_ar_valid_o
      && !cache_mem_aw_valid_o && !cache_mem_w_valid_o && cache_cli_rsp_valid_o == '0)
  else $error("flush left lines or started traffic");

  // Unit clock gate
  localparam int unsigned IDLE_CYCLES = 16;

  logic quiet;

  assign quiet = cli_cache_req_valid_i == '0 && !mem_cache_b_valid_i && !mem_cache_r_valid_i
      && !ctrl_flush_i && cache_ctrl_idle_o;

  a_gate_covers_intake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|cli_cache_req_valid_i) || mem_cache_r_valid_i || mem_cache_b_valid_i || ctrl_flush_i
      |-> clock_enable)
  else $error("request, fill beat, B or flush with the clock gate closed");

  a_gate_covers_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_open || s1_valid_q || fault_load |-> clock_enable)
  else $error("decision stage or fault register loads with the clock gate closed");

  a_gate_covers_pipeline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_advance || s3_done || cache_cli_rsp_valid_o != '0 |-> clock_enable)
  else $error("lookup pipeline moves with the clock gate closed");

  a_gate_covers_rams :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid || move_grant || copy_grant || store_read || store_write || tag_ram_enable
      |-> clock_enable)
  else $error("data RAM, tag RAM or line store enabled with the clock gate closed");

  a_gate_covers_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_issue || cache_mem_ar_valid_o || copy_start || writeback_start || move_start
      || cache_mem_aw_valid_o || cache_mem_w_valid_o |-> clock_enable)
  else $error("fill or write-back moves with the clock gate closed");

  /* verilator lint_off TICKCOUNT */
  a_gate_closes_when_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet [* IDLE_CYCLES] |-> !clock_enable)
  else $error("clock gate open after %0d quiet cycles", IDLE_CYCLES);
  /* verilator lint_on TICKCOUNT */

  c_gate_closes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(clock_enable));

endmodule
