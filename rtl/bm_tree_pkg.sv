// Tree engine walk slots, node buffers and line jobs
package bm_tree_pkg;

  import bm_pkg::*;

  // One walk slot for every two miss registers. Eight slots gained only 4% of random throughput
  // over four, for almost twice the area, because update walks run alone and set the pace.
  localparam int unsigned WALK_SLOTS = NUM_MSHRS / 2;
  localparam int unsigned WALK_SLOT_W = $clog2(WALK_SLOTS);
  localparam int unsigned WALK_LEVELS = TREE_DEPTH_MAX;
  localparam int unsigned WALK_LEVEL_W = 3;
  localparam int unsigned NODE_BUFFERS = WALK_SLOTS * WALK_LEVELS;
  localparam int unsigned ENTRY_POS_W = 3;
  localparam int unsigned TREE_MSHR_W = $clog2(NUM_MSHRS);
  localparam int unsigned READ_IDS = 2 ** ENG_INDEX_W;

  // A node buffer is named by its walk slot and the level it holds. The same number is the
  // generation dest of that node, and the write index of an update walk, which runs in slot 0.
  typedef logic [WALK_SLOT_W+WALK_LEVEL_W-1:0] node_index_t;
  typedef logic [TAG_W-1:0] tree_entry_t;

  typedef enum logic [1:0] {
    JOB_HASH   = 2'd0,
    JOB_FILL   = 2'd1,
    JOB_WRITE  = 2'd2,
    JOB_INSERT = 2'd3
  } job_kind_e;

  // One pass over a buffered line. The line can be read as all zero, and one entry can be
  // replaced on the way out.
  typedef struct packed {
    job_kind_e kind;
    node_index_t index;
    logic zero;
    logic replace;
    logic [ENTRY_POS_W-1:0] replace_pos;
    tree_entry_t replace_entry;
    logic fail;
    logic [TREE_MSHR_W-1:0] mshr;
  } line_job_t;

  // Node requests to the metadata cache. Every request is answered in order, so a small queue of
  // owners routes the answers, and nothing is sent without a place in it.
  localparam int unsigned NODE_REQS = 8;
  localparam int unsigned NODE_REQ_COUNT_W = $clog2(NODE_REQS + 1);

  typedef enum logic [1:0] {
    NODE_REQ_PROBE  = 2'd0,
    NODE_REQ_INSERT = 2'd1,
    NODE_REQ_PATCH  = 2'd2
  } node_req_kind_e;

  typedef struct packed {
    node_req_kind_e kind;
    node_index_t index;
    logic [BEAT_W-1:0] word;
  } node_req_owner_t;

  // Entry of a child as its parent holds it
  function automatic tree_entry_t entry_of_tag(tag_t tag);
    return tag | {1'b1, (TAG_W - 1)'(0)};
  endfunction

endpackage
