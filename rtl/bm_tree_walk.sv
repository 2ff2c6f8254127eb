// One walk slot of the tree engine. The launcher hands it a path with its claims granted, the
// level below the lowest ancestor on chip and that ancestor's entry. A verify walk reads the
// counter block and the claimed levels, checks them top down and fills the miss register, then
// inserts the nodes it verified. An update walk hashes the line streamed from the eviction
// buffer, reads and checks the claimed levels, rebuilds them upwards and writes them to memory,
// patches the pinned ancestor (or the root) and inserts its rebuilt nodes once their writes are in.
module bm_tree_walk
  import bm_pkg::*;
  import bm_tree_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic abort_i,
    input cfg_t cfg_i,

    // Start
    input  logic        start_valid_i,
    input  walk_start_t start_i,
    output logic        idle_o,
    output logic        update_o,

    // Buffer setup, own entries and release
    output logic                           define_valid_o,
    output node_index_t                    define_index_o,
    output line_addr_t                     define_line_o,
    output logic        [ ENTRY_POS_W-1:0] define_entry_pos_o,
    output logic                           define_read_o,
    input  logic                           define_ready_i,
    output logic                           entry_write_o,
    output logic        [WALK_LEVEL_W-1:0] entry_write_level_o,
    output tree_entry_t                    entry_write_value_o,
    output logic                           release_o,
    // Status of this slot's buffers
    input  logic        [ WALK_LEVELS-1:0] arrived_i,
    input  logic        [ WALK_LEVELS-1:0] err_i,
    input  logic        [ WALK_LEVELS-1:0] tag_valid_i,
    input  tag_t        [ WALK_LEVELS-1:0] tag_i,
    input  tree_entry_t [ WALK_LEVELS-1:0] entry_i,
    input  line_addr_t  [ WALK_LEVELS-1:0] line_i,

    // Patches and unpins to the cache
    output logic            node_req_valid_o,
    output meta_req_t       node_req_o,
    output node_req_owner_t node_req_owner_o,
    input  logic            node_req_grant_i,
    input  logic            node_pending_i,

    // Check turn and root
    output logic                          check_request_o,
    input  logic                          check_grant_i,
    output logic                          in_check_o,
    input  tree_entry_t [ TREE_ARITY-1:0] root_i,
    output logic                          root_write_o,
    input  logic                          held_i,
    output logic        [ENTRY_POS_W-1:0] root_write_pos_o,
    output tree_entry_t                   root_write_entry_o,

    // Line jobs and write responses
    output logic        job_valid_o,
    output line_job_t   job_o,
    input  logic        job_ready_i,
    input  logic        job_done_i,
    input  logic        b_valid_i,
    input  logic        b_err_i,
    input  node_index_t b_index_i,

    // End of an update walk towards the eviction buffer
    output logic                    report_valid_o,
    output logic                    report_drop_o,
    output logic                    report_hold_o,
    output logic [TREE_ENTRY_W-1:0] report_entry_o,
    input  logic                    report_grant_i,

    output logic   pinned_o,
    output logic   fault_valid_o,
    output fault_t fault_o
);

  localparam int unsigned WRITES_W = $clog2(WALK_LEVELS + 1);

  typedef enum logic [3:0] {
    WALK_IDLE       = 4'd0,
    WALK_DEFINE     = 4'd1,
    WALK_WAIT       = 4'd2,
    WALK_CHECK_WAIT = 4'd3,
    WALK_CHECK      = 4'd4,
    WALK_FILL       = 4'd5,
    WALK_FILL_WAIT  = 4'd6,
    WALK_ENTRY      = 4'd7,
    WALK_HASH       = 4'd8,
    WALK_WRITE      = 4'd9,
    WALK_TAG_WAIT   = 4'd10,
    WALK_PATCH      = 4'd11,
    WALK_REPORT     = 4'd12,
    WALK_WRITES     = 4'd13,
    WALK_INSERT     = 4'd14,
    WALK_DRAIN      = 4'd15
  } walk_state_e;

  walk_state_e state_q;
  logic update_q;
  logic fail_q;
  logic abort_q;
  logic drop_q;
  logic reported_q;
  logic pinned_q;
  logic patch_sent_q;
  logic hold_q;
  line_addr_t page_q;
  tree_level_t bottom_q;
  tree_level_t top_q;
  logic trusted_valid_q;
  tree_entry_t trusted_q;
  line_addr_t anchor_line_q;
  logic [TREE_MSHR_W-1:0] mshr_q;
  logic [TREE_ENTRY_W-1:0] entry_q;
  tree_level_t level_q;
  logic [WALK_LEVELS-1:0] defined_q;
  logic [WALK_LEVELS-1:0] zero_q;
  tree_entry_t parent_q;
  tree_entry_t new_entry_q;
  logic [WRITES_W-1:0] writes_q;
  logic job_open_q;

  logic [WALK_LEVEL_W-1:0] level;
  assign level = level_q[WALK_LEVEL_W-1:0];

  // Lowest level that is checked: the counter block for a verify walk, the first claimed level
  // for an update walk
  tree_level_t check_bottom;
  assign check_bottom = update_q ? bottom_q + 1'b1 : '0;

  // Zeroization ends every hash, so an aborted walk only waits for its reads and streamed line
  logic all_tagged;
  assign all_tagged = &((arrived_i & (tag_valid_i |{WALK_LEVELS{abort_q}})) | ~defined_q);

  // Check of one level against its parent entry

  tree_entry_t parent;
  logic check_zero;
  logic check_read_err;
  logic check_mismatch;
  logic check_bad;
  logic check_last;

  always_comb begin
    parent = parent_q;
    if (level_q == top_q) begin
      parent = trusted_valid_q ? trusted_q : root_i[pos_of(page_q, level_q)];
    end
  end

  assign check_zero = (parent == '0);
  assign check_read_err = !check_zero && err_i[level];
  assign check_mismatch = !check_zero && !err_i[level] && (entry_of_tag(tag_i[level]) != parent);
  assign check_bad = check_read_err || check_mismatch || abort_q;
  assign check_last = (level_q == check_bottom);

  // Controls

  logic in_check;
  logic define_fire;
  logic job_fire;
  logic own_b;
  logic tag_ready;
  logic write_fire;
  logic define_done;
  logic rebuild_done;
  logic insert_done;
  logic insert_skip;
  logic patch_fire;
  logic unpin_fire;
  logic drained;
  logic b_fault;
  logic no_check;

  assign in_check = (state_q == WALK_CHECK);
  assign define_fire = define_valid_o && define_ready_i;
  assign job_fire = job_valid_o && job_ready_i;
  assign own_b = b_valid_i && (b_index_i[$bits(node_index_t)-1-:WALK_SLOT_W] == WALK_SLOT_W'(SLOT));
  assign tag_ready = tag_valid_i[level] || abort_q;
  assign write_fire = (state_q == WALK_WRITE) && job_fire;
  assign define_done = (level_q > top_q) || abort_q;
  assign rebuild_done = (level_q > top_q);
  assign insert_done = (level_q > top_q) || abort_q;
  assign insert_skip = !update_q && zero_q[level];

  // The lowest rebuilt node of an update walk may push a dirty victim into the walk's own
  // eviction entry, so it waits until that entry is held for it after its write's B
  logic insert_push;
  logic insert_wait;
  assign insert_push = update_q && (level_q == bottom_q + 1'b1);
  assign insert_wait = insert_push && hold_q && !held_i;
  assign patch_fire = (state_q == WALK_PATCH) && node_req_valid_o && node_req_grant_i && !abort_q;
  assign unpin_fire = (state_q == WALK_DRAIN) && node_req_valid_o && node_req_grant_i;
  assign drained = (state_q == WALK_DRAIN) && (writes_q == '0) && !job_open_q && !node_pending_i
      && !pinned_q;
  assign no_check = update_q && (top_q == bottom_q);

  walk_state_e after_drain;
  logic ending_q;
  assign after_drain = (update_q && !reported_q) ? WALK_REPORT : WALK_IDLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
    end else if (flush_i) begin
      state_q <= WALK_IDLE;
    end else begin
      unique case (state_q)
        WALK_IDLE: begin
          if (start_valid_i) begin
            state_q <= (start_i.aborted && !start_i.update) ? WALK_FILL : WALK_DEFINE;
          end
        end
        WALK_DEFINE: if (define_done) state_q <= WALK_WAIT;
        WALK_WAIT: begin
          if (all_tagged) begin
            if (abort_q) state_q <= update_q ? WALK_DRAIN : WALK_FILL;
            else state_q <= no_check ? WALK_ENTRY : WALK_CHECK_WAIT;
          end
        end
        WALK_CHECK_WAIT: if (check_grant_i) state_q <= WALK_CHECK;
        WALK_CHECK: begin
          if (check_bad) begin
            state_q <= update_q ? WALK_DRAIN : WALK_FILL;
          end else if (check_last) begin
            state_q <= update_q ? WALK_ENTRY : WALK_FILL;
          end
        end
        WALK_FILL: if (job_fire) state_q <= WALK_FILL_WAIT;
        WALK_FILL_WAIT: if (job_done_i) state_q <= (fail_q || abort_q) ? WALK_DRAIN : WALK_INSERT;
        WALK_ENTRY: begin
          if (abort_q) state_q <= WALK_DRAIN;
          else if (rebuild_done) state_q <= WALK_PATCH;
          else state_q <= WALK_HASH;
        end
        WALK_HASH: begin
          if (abort_q) state_q <= WALK_DRAIN;
          else if (job_fire) state_q <= WALK_WRITE;
        end
        WALK_WRITE: begin
          if (abort_q) state_q <= WALK_DRAIN;
          else if (job_fire) state_q <= WALK_TAG_WAIT;
        end
        WALK_TAG_WAIT: begin
          if (abort_q) state_q <= WALK_DRAIN;
          else if (tag_ready) state_q <= WALK_ENTRY;
        end
        WALK_PATCH: begin
          if (abort_q) state_q <= WALK_DRAIN;
          else if (!trusted_valid_q || (patch_sent_q && !node_pending_i)) state_q <= WALK_REPORT;
        end
        WALK_REPORT: begin
          if (report_grant_i) state_q <= ending_q ? WALK_IDLE : WALK_WRITES;
        end
        WALK_WRITES: begin
          if (abort_q || drop_q) state_q <= WALK_DRAIN;
          else if (writes_q == '0) state_q <= WALK_INSERT;
        end
        WALK_INSERT: if (insert_done) state_q <= WALK_DRAIN;
        WALK_DRAIN: if (drained) state_q <= after_drain;
        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  // Walk registers

  logic start;
  assign start = (state_q == WALK_IDLE) && start_valid_i;

  always_ff @(posedge clk_i) begin
    if (start) begin
      update_q <= start_i.update;
      page_q <= start_i.page;
      bottom_q <= start_i.bottom;
      top_q <= start_i.aborted ? start_i.bottom : start_i.top;
      trusted_valid_q <= start_i.trusted_valid;
      trusted_q <= start_i.trusted;
      anchor_line_q <= start_i.anchor_line;
      mshr_q <= start_i.mshr;
      entry_q <= start_i.entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (start) begin
      level_q <= start_i.update ? start_i.bottom + 1'b1 : '0;
    end else if ((state_q == WALK_DEFINE && define_fire)
                 || (state_q == WALK_INSERT && !insert_done && (job_fire || insert_skip))
                 || (state_q == WALK_TAG_WAIT && tag_ready)) begin
      level_q <= level_q + 1'b1;
    end else if (state_q == WALK_WAIT && all_tagged) begin
      level_q <= no_check ? bottom_q + 1'b1 : top_q;
    end else if (in_check && !check_bad && check_last) begin
      level_q <= update_q ? check_bottom : tree_level_t'(1);
    end else if (in_check && !check_bad && !check_last) begin
      level_q <= level_q - 1'b1;
    end else if (state_q == WALK_FILL_WAIT) begin
      level_q <= tree_level_t'(1);
    end else if (state_q == WALK_WRITES) begin
      level_q <= bottom_q + 1'b1;
    end
  end

  // Parent entry of the level below, and the new entry going up
  always_ff @(posedge clk_i) begin
    if (in_check) begin
      parent_q <= check_zero ? '0 : entry_i[level];
      zero_q[level] <= check_zero;
    end
    if (state_q == WALK_WAIT && all_tagged) begin
      new_entry_q <= entry_of_tag(tag_i[bottom_q[WALK_LEVEL_W-1:0]]);
    end else if (state_q == WALK_TAG_WAIT && tag_ready) begin
      new_entry_q <= entry_of_tag(tag_i[level]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defined_q <= '0;
    end else if (start) begin
      defined_q <= start_i.update ? WALK_LEVELS'(1) << start_i.bottom : '0;
    end else if (define_fire) begin
      defined_q[level] <= 1'b1;
    end
  end

  // A failed update walk leaves its line to be dropped, since the fail state follows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
      fail_q <= 1'b0;
    end else if (start) begin
      drop_q <= start_i.aborted;
      fail_q <= start_i.aborted;
    end else begin
      if ((in_check && check_bad) || b_fault) drop_q <= 1'b1;
      if (in_check && check_bad) fail_q <= 1'b1;
    end
  end

  // Zeroization ends running walks without touching the tree or reporting the failed checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else if (flush_i || start) begin
      abort_q <= start && (start_i.aborted || abort_i);
    end else if (abort_i && state_q != WALK_IDLE) begin
      abort_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pinned_q <= 1'b0;
      patch_sent_q <= 1'b0;
      reported_q <= 1'b0;
      ending_q <= 1'b0;
      hold_q <= 1'b0;
    end else if (flush_i) begin
      pinned_q <= 1'b0;
      patch_sent_q <= 1'b0;
      reported_q <= 1'b0;
      ending_q <= 1'b0;
      hold_q <= 1'b0;
    end else if (start) begin
      pinned_q <= start_i.pinned;
      patch_sent_q <= 1'b0;
      reported_q <= 1'b0;
      ending_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      if (drained) ending_q <= 1'b1;
      if (patch_fire || unpin_fire) pinned_q <= 1'b0;
      if (patch_fire) patch_sent_q <= 1'b1;
      if (state_q == WALK_REPORT && report_grant_i) begin
        reported_q <= 1'b1;
        hold_q <= report_hold_o;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
    end else if (flush_i) begin
      writes_q <= '0;
    end else if (write_fire || own_b) begin
      writes_q <= writes_q + WRITES_W'(write_fire) - WRITES_W'(own_b);
    end
  end

  // The last insert of a walk may still be reading its buffer when the walk drains
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
    end else if (flush_i) begin
      job_open_q <= 1'b0;
    end else if (job_fire || job_done_i) begin
      job_open_q <= job_fire;
    end
  end

  // Buffer setup. The line of an update walk comes from the eviction buffer, not from memory.
  assign define_valid_o = (state_q == WALK_DEFINE) && !define_done;
  assign define_index_o = {WALK_SLOT_W'(SLOT), level};
  assign define_line_o = level_base(
      cfg_i.ctr_base_line, cfg_i.tree_base_line, level
  ) + node_of(
      page_q, level_q
  );
  assign define_entry_pos_o = (level_q == '0) ? '0 : pos_of(page_q, level_q - 1'b1);
  assign define_read_o = 1'b1;

  // A rebuilt level takes the new entry of the level below in place of the one it was read with
  assign entry_write_o = (state_q == WALK_ENTRY) && !rebuild_done && !abort_q;
  assign entry_write_level_o = level;
  assign entry_write_value_o = new_entry_q;

  assign release_o = (drained && (after_drain == WALK_IDLE))
      || (state_q == WALK_REPORT && report_grant_i && ending_q);

  // Patch of the pinned ancestor, or an unpin when the walk ends without one

  logic [ENTRY_POS_W-1:0] patch_pos;
  assign patch_pos = pos_of(page_q, top_q);

  always_comb begin
    node_req_valid_o = (state_q == WALK_PATCH && trusted_valid_q && !patch_sent_q && !abort_q)
        || (state_q == WALK_DRAIN && pinned_q && !node_pending_i);
    node_req_o = '{
        op: META_OP_PATCH,
        cls: META_CLASS_TREE,
        line_addr: anchor_line_q,
        word: BEAT_W'(patch_pos >> 1),
        wmask: patch_pos[0] ? 2'b10 : 2'b01,
        wdata: {new_entry_q, new_entry_q},
        tag: META_TAG_W'(SLOT)
    };
    node_req_owner_o = '{
        launcher: 1'b0,
        slot: WALK_SLOT_W'(SLOT),
        kind: NODE_REQ_PATCH,
        level: WALK_LEVEL_W'(top_q + 1'b1)
    };
    if (state_q == WALK_DRAIN) begin
      node_req_o.op = META_OP_UNPIN;
      node_req_o.wdata = '0;
      node_req_owner_o.kind = NODE_REQ_UNPIN;
    end
  end

  // Jobs

  always_comb begin
    job_o = '{
        kind: JOB_HASH,
        index: {WALK_SLOT_W'(SLOT), level},
        zero: zero_q[level],
        replace: 1'b1,
        push: 1'b0,
        fail: 1'b0,
        mshr: mshr_q
    };
    if (state_q == WALK_FILL) begin
      job_o.kind = JOB_FILL;
      job_o.index = {WALK_SLOT_W'(SLOT), WALK_LEVEL_W'(0)};
      job_o.zero = zero_q[0];
      job_o.replace = 1'b0;
      job_o.fail = fail_q || abort_q;
    end else if (state_q == WALK_INSERT) begin
      job_o.kind = JOB_INSERT;
      job_o.replace = update_q;
      job_o.zero = update_q && zero_q[level];
      job_o.push = insert_push;
    end else if (state_q == WALK_WRITE) begin
      job_o.kind = JOB_WRITE;
    end
  end

  assign job_valid_o = (state_q == WALK_FILL) || (state_q == WALK_HASH && !abort_q)
      || (state_q == WALK_WRITE && !abort_q)
      || (state_q == WALK_INSERT && !insert_done && !insert_skip && !insert_wait && !abort_i);

  assign check_request_o = (state_q == WALK_CHECK_WAIT);

  // The root changes once every claimed level below it has its new entry
  assign root_write_o = (state_q == WALK_PATCH) && !trusted_valid_q && !abort_q;
  assign root_write_pos_o = patch_pos;
  assign root_write_entry_o = new_entry_q;

  // End of an update walk: done once the ancestor holds the new entry, drop when it failed
  assign report_valid_o = (state_q == WALK_REPORT);
  assign report_drop_o = drop_q || abort_q;
  assign report_entry_o = entry_q;
  assign report_hold_o = update_q && !drop_q && !abort_q && (top_q > bottom_q);

  // Faults: a failed check, or an error response to a node write of this walk

  assign b_fault = own_b && b_err_i;

  always_comb begin
    fault_valid_o = (in_check && (check_read_err || check_mismatch) && !abort_q) || b_fault;
    fault_o = '{
        fault_type:
        update_q
        ?
        FAULT_TREE_UPDATE
        :
        check_read_err
        ?
        FAULT_META_READ
        :
        FAULT_TREE_VERIFY,
        addr: {line_i[level], LINE_OFFSET_W'(0)},
        write: 1'b0,
        id: '0,
        level: level_q,
        fatal: update_q
    };
    if (!(in_check && (check_read_err || check_mismatch))) begin
      fault_o.fault_type = FAULT_META_WRITE;
      fault_o.addr = {line_i[b_index_i[WALK_LEVEL_W-1:0]], LINE_OFFSET_W'(0)};
      fault_o.level = TREE_LEVEL_W'(b_index_i[WALK_LEVEL_W-1:0]);
      fault_o.fatal = 1'b1;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{
    cfg_i.protect,
    cfg_i.fail,
    cfg_i.region_base,
    cfg_i.region_log2,
    cfg_i.meta_base,
    cfg_i.mac_base_line,
    cfg_i.tree_depth,
    unpin_fire
  };

  assign in_check_o = in_check;
  assign idle_o = (state_q == WALK_IDLE);
  assign update_o = update_q && !idle_o;
  assign pinned_o = pinned_q && !idle_o;

endmodule
