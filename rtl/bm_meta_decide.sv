// Decision of the metadata cache: the action of the request in the decision stage, and the
// table update, RAM access and pin change that it makes. It also holds the state of the tree
// engine's node operations, which is the node insert in progress and the four pins. A pin names
// the set and way that its walk slot will patch, and victim and insert choices pass over it.
module bm_meta_decide
  import bm_pkg::*;
#(
    parameter  int unsigned SET_W   = 6,
    localparam int unsigned WAY_W   = $clog2(META_WAYS),
    localparam int unsigned SLOT_W  = $clog2(META_PIN_SLOTS),
    localparam int unsigned ENTRY_W = $clog2(NUM_EVICT_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Decision stage
    input logic       valid_i,
    input meta_kind_e kind_i,
    input meta_req_t  req_i,

    // Lookups
    input logic        [     META_WAYS-1:0]              way_valid_i,
    input logic        [     META_WAYS-1:0]              way_dirty_i,
    input meta_class_e                                   way_cls_i           [META_WAYS],
    input logic                                          hit_i,
    input logic        [         WAY_W-1:0]              hit_way_i,
    input logic                                          victim_found_i,
    input logic        [         WAY_W-1:0]              victim_way_i,
    input logic                                          victim_dirty_i,
    input logic                                          node_found_i,
    input logic        [         WAY_W-1:0]              node_way_i,
    input logic                                          mshr_match_i,
    input logic                                          mshr_match_failed_i,
    input logic                                          mshr_free_found_i,
    input logic        [         WAY_W-1:0]              mshr_way_i,
    input logic                                          mshr_err_i,
    input logic                                          mshr_take_i,
    input logic                                          evict_match_i,
    input logic                                          evict_match_queued_i,
    input logic                                          evict_free_found_i,
    input logic        [       ENTRY_W-1:0]              evict_free_index_i,
    input logic        [META_PIN_SLOTS-1:0]              held_valid_i,
    input logic        [META_PIN_SLOTS-1:0][ENTRY_W-1:0] held_entry_i,
    input logic                                          copy_done_valid_i,
    input logic        [       ENTRY_W-1:0]              copy_done_entry_i,
    input logic                                          pool_free_found_i,
    input logic                                          has_waiters_i,
    input logic                                          last_waiter_i,
    input logic                                          s2_ready_i,

    // Action
    output logic leave_o,
    output logic commit_replay_o,
    output logic commit_install_o,
    output logic commit_alloc_o,
    output logic commit_take_o,
    output logic commit_merge_o,
    output logic commit_bounce_o,
    output logic commit_answer_o,
    output logic commit_unpin_o,
    output logic commit_evict_o,
    output logic held_release_o,
    output logic alloc_held_o,
    output logic op_node_o,
    output logic op_prefetch_o,

    // Table update at the decision set
    output logic                           update_valid_o,
    output logic        [       WAY_W-1:0] update_way_o,
    output logic                           update_line_valid_o,
    output logic                           update_dirty_o,
    output logic                           update_owned_o,
    output logic                           update_touch_o,
    output logic                           update_tag_o,
    output meta_class_e                    update_cls_o,
    output logic        [TREE_LEVEL_W-1:0] update_level_o,

    // Lookup pipeline
    output logic             s2_load_o,
    output logic [WAY_W-1:0] s2_way_o,
    output logic             s2_write_o,
    output logic [      1:0] s2_wmask_o,

    // Node insert and pins
    output logic                            reserve_valid_o,
    output logic       [         WAY_W-1:0] reserve_way_o,
    output logic       [     META_WAYS-1:0] set_pinned_o,
    output line_addr_t [META_PIN_SLOTS-1:0] pin_line_o,
    output logic                            pin_set_o,
    output logic       [        SLOT_W-1:0] pin_slot_o,
    output logic                            pin_release_o
);

  typedef enum logic [3:0] {
    ACT_STALL   = 4'd0,
    ACT_BOUNCE  = 4'd1,
    ACT_DROP    = 4'd2,
    ACT_HIT     = 4'd3,
    ACT_MERGE   = 4'd4,
    ACT_MISS    = 4'd5,
    ACT_TAKE    = 4'd6,
    ACT_REPLAY  = 4'd7,
    ACT_INSTALL = 4'd8,
    ACT_ANSWER  = 4'd9,
    ACT_INSERT  = 4'd10,
    ACT_APPEND  = 4'd11,
    ACT_PATCH   = 4'd12,
    ACT_UNPIN   = 4'd13,
    ACT_EVICT   = 4'd14
  } action_e;

  logic commit_hit;
  logic commit_insert;
  logic commit_append;
  logic commit_patch;
  line_addr_t query_line;
  logic [SET_W-1:0] query_set;
  action_e action;

  assign query_line = req_i.line_addr;
  assign query_set  = query_line[SET_W-1:0];

  // Walk slot of a tree-engine request
  logic [SLOT_W-1:0] s1_slot;
  assign s1_slot = req_i.tag[SLOT_W-1:0];

  logic op_write;
  logic op_insert;
  logic op_update_insert;
  logic op_held_insert;
  logic op_patch;
  logic op_pin_probe;
  logic op_unpin;
  logic alloc_ok;
  logic merge_ok;

  assign op_write = (req_i.op == META_OP_WRITE);
  assign op_prefetch_o = (req_i.op == META_OP_PREFETCH);
  assign op_insert = (req_i.op == META_OP_INSERT);
  // Inserts of verify walks carry wmask 2'b11, the lowest rebuilt node of an update walk 2'b01
  // and its other rebuilt nodes 2'b10
  assign op_update_insert = op_insert && (req_i.wmask != 2'b11);
  assign op_held_insert = op_insert && (req_i.wmask == 2'b01);
  assign op_patch = (req_i.op == META_OP_PATCH);
  assign op_pin_probe = (req_i.op == META_OP_PIN_PROBE);
  assign op_unpin = (req_i.op == META_OP_UNPIN);
  assign op_node_o = (req_i.op == META_OP_PROBE) || op_pin_probe || op_insert || op_patch
      || op_unpin;

  assign alloc_ok = victim_found_i && mshr_free_found_i && (!victim_dirty_i || evict_free_found_i)
      && (op_prefetch_o || pool_free_found_i);

  // A failed fill keeps its register only to answer its waiters, so later requests wait it out
  assign merge_ok = !op_prefetch_o && pool_free_found_i && !mshr_match_failed_i;

  // Node insert in progress: words 1 to 3 must follow word 0 in order, or the insert is dropped
  logic insert_open_q;
  line_addr_t insert_line_q;
  logic [WAY_W-1:0] insert_way_q;
  logic [BEAT_W-1:0] insert_word_q;
  logic insert_copy_q;
  logic [ENTRY_W-1:0] insert_entry_q;
  logic node_hit;
  logic insert_new;
  logic insert_room;
  logic insert_evict;
  logic [WAY_W-1:0] insert_way;
  logic insert_next;
  logic insert_copy_wait;

  // The lowest rebuilt node of an update walk may also take the victim way. A dirty victim goes
  // into the eviction entry held for the walk's slot, and the insert holds its first word until
  // the victim's rows are copied out.
  assign node_hit = hit_i && (way_cls_i[hit_way_i] == META_CLASS_TREE);
  assign insert_new = !hit_i && !mshr_match_i && !evict_match_i;
  assign insert_room = insert_new && (op_update_insert ? victim_found_i && (!victim_dirty_i
      || (op_held_insert ? held_valid_i[s1_slot] : evict_free_found_i)) : node_found_i);
  assign insert_evict = op_update_insert && victim_dirty_i;
  assign insert_way = op_update_insert ? victim_way_i : node_way_i;
  assign insert_next = insert_open_q && (insert_line_q == query_line)
      && (req_i.word == insert_word_q);
  assign insert_copy_wait = insert_copy_q
      && !(copy_done_valid_i && copy_done_entry_i == insert_entry_q);

  // Pins: one per walk slot, naming the set and way of the node the slot will patch

  logic [META_PIN_SLOTS-1:0] pin_valid_q;
  line_addr_t [META_PIN_SLOTS-1:0] pin_line_q;
  logic [META_PIN_SLOTS-1:0][WAY_W-1:0] pin_way_q;
  logic s1_pinned;

  assign s1_pinned = pin_valid_q[s1_slot];

  always_comb begin
    set_pinned_o = '0;
    for (int p = 0; p < META_PIN_SLOTS; p++) begin
      if (pin_valid_q[p] && pin_line_q[p][SET_W-1:0] == query_set) begin
        set_pinned_o[pin_way_q[p]] = 1'b1;
      end
    end
  end

  // Node operations never wait for a resource, so they keep their client's order
  always_comb begin
    action = ACT_STALL;
    unique case (kind_i)
      META_KIND_INSTALL: action = ACT_INSTALL;
      META_KIND_REPLAY:  action = s2_ready_i ? ACT_REPLAY : ACT_STALL;
      default: begin
        if (op_node_o) begin
          if (!s2_ready_i) begin
            action = ACT_STALL;
          end else if (op_insert && insert_next) begin
            action = insert_copy_wait ? ACT_STALL : ACT_APPEND;
          end else if (op_insert && req_i.word == '0) begin
            action = !insert_room ? ACT_ANSWER : insert_evict ? ACT_EVICT : ACT_INSERT;
          end else if (op_insert) begin
            action = ACT_ANSWER;
          end else if (op_patch) begin
            action = s1_pinned ? ACT_PATCH : ACT_ANSWER;
          end else if (op_unpin) begin
            action = ACT_UNPIN;
          end else begin
            action = node_hit ? ACT_HIT : ACT_ANSWER;
          end
        end else if (mshr_match_i) begin
          action = merge_ok ? ACT_MERGE : op_prefetch_o ? ACT_DROP : ACT_BOUNCE;
        end else if (hit_i) begin
          action = op_prefetch_o ? ACT_DROP : s2_ready_i ? ACT_HIT : ACT_STALL;
        end else if (alloc_ok && (!evict_match_i || evict_match_queued_i)) begin
          action = evict_match_i ? ACT_TAKE : ACT_MISS;
        end else begin
          action = op_prefetch_o ? ACT_DROP : ACT_BOUNCE;
        end
      end
    endcase
  end

  logic commit;
  logic insert_last;

  // The eviction for an insert keeps the insert's first word in the stage, to write after the copy
  assign leave_o = valid_i && (action != ACT_STALL) && (action != ACT_EVICT);
  assign commit = leave_o;
  assign commit_evict_o = valid_i && (action == ACT_EVICT);
  assign commit_hit = commit && (action == ACT_HIT);
  assign commit_replay_o = commit && (action == ACT_REPLAY);
  assign commit_install_o = commit && (action == ACT_INSTALL);
  assign commit_take_o = commit && (action == ACT_TAKE);
  assign commit_alloc_o = commit && (action == ACT_MISS || action == ACT_TAKE);
  assign commit_merge_o = commit && (action == ACT_MERGE);
  assign commit_bounce_o = commit && (action == ACT_BOUNCE);
  assign commit_answer_o = commit && (action == ACT_ANSWER);
  assign commit_insert = commit && (action == ACT_INSERT);
  assign commit_append = commit && (action == ACT_APPEND);
  assign commit_patch = commit && (action == ACT_PATCH);
  assign commit_unpin_o = commit && (action == ACT_UNPIN);
  // The held entry goes back to the pool once the insert's first word has its way
  assign held_release_o = commit && op_held_insert && (req_i.word == '0);
  assign alloc_held_o = commit_evict_o && op_held_insert;
  assign pin_set_o = commit_hit && op_pin_probe;
  assign pin_release_o = (commit_patch || commit_unpin_o) && s1_pinned;
  assign insert_last = (req_i.word == BEAT_W'(BEATS_PER_LINE - 1));

  // Table update at the decision set. A node being inserted stays invalid until its last word,
  // so a probe never sees half a node.
  always_comb begin
    update_valid_o = commit_hit || commit_replay_o || commit_install_o || commit_alloc_o
        || commit_insert || commit_evict_o || (commit_append && insert_last) || commit_patch;
    update_way_o = victim_way_i;
    update_line_valid_o = 1'b1;
    update_dirty_o = 1'b0;
    update_owned_o = 1'b1;
    update_touch_o = 1'b1;
    if (commit_hit) begin
      update_way_o   = hit_way_i;
      update_dirty_o = way_dirty_i[hit_way_i] || op_write;
      update_owned_o = 1'b0;
    end else if (commit_replay_o) begin
      update_way_o = mshr_way_i;
      update_line_valid_o = way_valid_i[mshr_way_i];
      update_dirty_o = way_dirty_i[mshr_way_i] || (op_write && !mshr_err_i);
      update_owned_o = !last_waiter_i;
      update_touch_o = !mshr_err_i;
    end else if (commit_install_o) begin
      update_way_o = mshr_way_i;
      update_line_valid_o = !mshr_err_i;
      update_dirty_o = mshr_take_i && !mshr_err_i;
      update_owned_o = has_waiters_i;
      update_touch_o = 1'b0;
    end else if (commit_insert || commit_evict_o) begin
      update_way_o = insert_way;
      update_line_valid_o = 1'b0;
      update_owned_o = 1'b0;
    end else if (commit_append) begin
      update_way_o   = insert_way_q;
      update_owned_o = 1'b0;
      update_touch_o = 1'b0;
    end else if (commit_patch) begin
      update_way_o   = pin_way_q[s1_slot];
      update_dirty_o = 1'b1;
      update_owned_o = 1'b0;
    end
  end

  // A pin records the node's level beside its tag, ready for its eviction once a patch dirties it
  assign update_tag_o = commit_alloc_o || commit_insert || commit_evict_o || pin_set_o;
  assign update_cls_o   = (commit_insert || commit_evict_o || pin_set_o) ? META_CLASS_TREE
      : req_i.cls;
  assign update_level_o = pin_set_o ? req_i.wdata[TREE_LEVEL_W-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q <= '0;
    end else if (flush_i) begin
      pin_valid_q <= '0;
    end else if (pin_set_o || pin_release_o) begin
      pin_valid_q[s1_slot] <= pin_set_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pin_set_o) begin
      pin_line_q[s1_slot] <= query_line;
      pin_way_q[s1_slot]  <= hit_way_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_open_q <= 1'b0;
    end else if (flush_i) begin
      insert_open_q <= 1'b0;
    end else if ((commit && op_insert) || commit_evict_o) begin
      insert_open_q <= commit_insert || commit_evict_o || (commit_append && !insert_last);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_copy_q <= 1'b0;
    end else if (flush_i) begin
      insert_copy_q <= 1'b0;
    end else if (commit_evict_o || insert_copy_q) begin
      insert_copy_q <= commit_evict_o || insert_copy_wait;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_insert || commit_evict_o) begin
      insert_line_q <= query_line;
      insert_way_q  <= insert_way;
    end
    if (commit_evict_o) begin
      insert_entry_q <= op_held_insert ? held_entry_i[s1_slot] : evict_free_index_i;
    end
    if (commit_insert || commit_append || commit_evict_o) begin
      insert_word_q <= commit_evict_o ? '0 : req_i.word + 1'b1;
    end
  end

  // Hooks into the pipeline

  assign s2_load_o = commit_hit || commit_replay_o || commit_answer_o || commit_insert
      || commit_append || commit_patch || commit_unpin_o;

  always_comb begin
    s2_way_o = mshr_way_i;
    if (commit_hit) begin
      s2_way_o = hit_way_i;
    end else if (commit_insert) begin
      s2_way_o = insert_way;
    end else if (commit_append) begin
      s2_way_o = insert_way_q;
    end else if (commit_patch) begin
      s2_way_o = pin_way_q[s1_slot];
    end
  end

  // Inserts write whole words, patches the halves they select
  assign s2_write_o = op_write || op_insert || op_patch;
  assign s2_wmask_o = op_insert ? 2'b11 : req_i.wmask;
  assign reserve_valid_o = insert_open_q && (insert_line_q[SET_W-1:0] == query_set);

  assign reserve_way_o = insert_way_q;
  assign pin_line_o = pin_line_q;
  assign pin_slot_o = s1_slot;

endmodule
