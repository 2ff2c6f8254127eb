// Tree engine walk slots, node buffers, claims and line jobs
package bm_tree_pkg;

  import bm_pkg::*;

  // One walk slot for every two miss registers, and one pin register in the cache for each
  localparam int unsigned WALK_SLOTS = META_PIN_SLOTS;
  localparam int unsigned WALK_SLOT_W = $clog2(WALK_SLOTS);
  localparam int unsigned WALK_LEVELS = TREE_DEPTH_MAX;
  localparam int unsigned WALK_LEVEL_W = 3;
  localparam int unsigned NODE_BUFFERS = WALK_SLOTS * WALK_LEVELS;
  localparam int unsigned ENTRY_POS_W = 3;
  localparam int unsigned TREE_MSHR_W = $clog2(NUM_MSHRS);
  localparam int unsigned TREE_ENTRY_W = $clog2(NUM_EVICT_ENTRIES);
  localparam int unsigned READ_IDS = 2 ** ENG_INDEX_W;
  localparam int unsigned WRITE_IDS = 8;
  localparam int unsigned WRITE_ID_W = $clog2(WRITE_IDS);

  // A node buffer is named by its walk slot and the level it holds. The same number is the
  // generation dest of that node.
  typedef logic [WALK_SLOT_W+WALK_LEVEL_W-1:0] node_index_t;
  typedef logic [TAG_W-1:0] tree_entry_t;
  typedef logic [TREE_LEVEL_W-1:0] tree_level_t;

  typedef enum logic [1:0] {
    JOB_HASH   = 2'd0,
    JOB_FILL   = 2'd1,
    JOB_WRITE  = 2'd2,
    JOB_INSERT = 2'd3
  } job_kind_e;

  // One pass over a buffered line. The line can be read as all zero, and the buffer's own entry
  // can replace the one it was read with. An insert that may push a dirty victim out is marked.
  typedef struct packed {
    job_kind_e kind;
    node_index_t index;
    logic zero;
    logic replace;
    logic push;
    logic fail;
    logic [TREE_MSHR_W-1:0] mshr;
  } line_job_t;

  // Walk handed from the launcher to a slot
  typedef struct packed {
    logic update;
    logic aborted;
    line_addr_t page;
    tree_level_t bottom;
    tree_level_t top;
    logic trusted_valid;
    tree_entry_t trusted;
    line_addr_t anchor_line;
    logic pinned;
    logic [TREE_MSHR_W-1:0] mshr;
    logic [TREE_ENTRY_W-1:0] entry;
  } walk_start_t;

  // Node requests to the metadata cache. Every request is answered in order, so a queue of owners
  // routes the answers, and nothing is sent without a place in it.
  // The request tag holds the slot and a sequence number, which must not wrap while a request is
  // open
  localparam int unsigned NODE_REQS = (WALK_SLOT_W <= META_TAG_W - 4) ? 16 :
      2 ** (META_TAG_W - WALK_SLOT_W);
  localparam int unsigned NODE_REQ_COUNT_W = $clog2(NODE_REQS + 1);

  typedef enum logic [1:0] {
    NODE_REQ_PROBE  = 2'd0,
    NODE_REQ_INSERT = 2'd1,
    NODE_REQ_PATCH  = 2'd2,
    NODE_REQ_UNPIN  = 2'd3
  } node_req_kind_e;

  typedef struct packed {
    logic launcher;
    logic [WALK_SLOT_W-1:0] slot;
    node_req_kind_e kind;
    logic [WALK_LEVEL_W-1:0] level;
  } node_req_owner_t;

  // Entry of a child as its parent holds it
  function automatic tree_entry_t entry_of_tag(tag_t tag);
    return tag | {1'b1, (TAG_W - 1)'(0)};
  endfunction

  // Node of a level on a path, the path being named by its counter-block index
  function automatic line_addr_t node_of(line_addr_t page, tree_level_t level);
    return page >> (3 * level);
  endfunction

  function automatic logic [ENTRY_POS_W-1:0] pos_of(line_addr_t page, tree_level_t level);
    return ENTRY_POS_W'(node_of(page, level));
  endfunction

  function automatic line_addr_t level_base(line_addr_t ctr_base,
                                            logic [TREE_DEPTH_MAX-1:1][LINE_ADDR_W-1:0] tree_base,
                                            logic [WALK_LEVEL_W-1:0] level);
    logic [TREE_DEPTH_MAX-1:0][LINE_ADDR_W-1:0] bases;
    bases = {tree_base, ctr_base};
    return bases[level];
  endfunction

endpackage
