// One walk slot of the tree engine. A verify walk reads the counter block and every ancestor
// below the root, waits for their tags, then checks from the root down, each node against its
// parent's entry, where a zero entry makes everything below it read as zero. It then fills the
// cache with the block, or with an error. An update walk takes a dirty counter block from the
// eviction buffer instead, checks its ancestors the same way, and then rebuilds the path
// upwards, hashing and writing back every ancestor with its new entry and finally the root.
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
    input  logic                         start_valid_i,
    input  logic                         start_update_i,
    input  line_addr_t                   start_line_i,
    input  logic       [TREE_MSHR_W-1:0] start_mshr_i,
    output logic                         idle_o,
    output logic                         update_o,

    // Buffer setup and release
    output logic                          define_valid_o,
    output node_index_t                   define_index_o,
    output line_addr_t                    define_line_o,
    output logic        [ENTRY_POS_W-1:0] define_entry_pos_o,
    output logic                          define_read_o,
    input  logic                          define_ready_i,
    output logic                          release_o,
    // Status of this slot's buffers
    input  logic        [WALK_LEVELS-1:0] arrived_i,
    input  logic        [WALK_LEVELS-1:0] err_i,
    input  logic        [WALK_LEVELS-1:0] tag_valid_i,
    input  tag_t        [WALK_LEVELS-1:0] tag_i,
    input  tree_entry_t [WALK_LEVELS-1:0] entry_i,
    input  line_addr_t  [WALK_LEVELS-1:0] line_i,

    // Check turn and root
    output logic                          check_request_o,
    input  logic                          check_grant_i,
    output logic                          in_check_o,
    input  tree_entry_t [ TREE_ARITY-1:0] root_i,
    output logic                          root_write_o,
    output logic        [ENTRY_POS_W-1:0] root_write_pos_o,
    output tree_entry_t                   root_write_entry_o,

    // Line jobs
    output logic        job_valid_o,
    output line_job_t   job_o,
    input  logic        job_ready_i,
    input  logic        job_done_i,
    input  logic        b_valid_i,
    input  logic        b_err_i,
    input  node_index_t b_index_i,

    output logic   update_done_o,
    output logic   update_drop_o,
    output logic   fault_valid_o,
    output fault_t fault_o
);

  localparam int unsigned LEVEL_CTR_W = TREE_LEVEL_W;
  localparam int unsigned WRITES_W = $clog2(WALK_LEVELS + 1);

  typedef enum logic [3:0] {
    WALK_IDLE       = 4'd0,
    WALK_DEFINE     = 4'd1,
    WALK_WAIT       = 4'd2,
    WALK_CHECK_WAIT = 4'd3,
    WALK_CHECK      = 4'd4,
    WALK_FILL       = 4'd5,
    WALK_FILL_WAIT  = 4'd6,
    WALK_HASH       = 4'd7,
    WALK_WRITE      = 4'd8,
    WALK_TAG_WAIT   = 4'd9,
    WALK_DRAIN      = 4'd10
  } walk_state_e;

  walk_state_e state_q;
  logic update_q;
  logic fail_q;
  logic drop_q;
  line_addr_t page_q;
  logic [TREE_MSHR_W-1:0] mshr_q;
  logic [LEVEL_CTR_W-1:0] level_q;
  logic [WALK_LEVELS-1:0] zero_q;
  tree_entry_t parent_q;
  tree_entry_t new_entry_q;
  logic [WRITES_W-1:0] writes_q;
  logic abort_q;

  logic [LEVEL_CTR_W-1:0] top_level;
  logic [LEVEL_CTR_W-1:0] bottom_level;
  logic [WALK_LEVELS-1:0] needed;
  logic all_tagged;

  assign top_level = cfg_i.tree_depth - 1'b1;
  assign bottom_level = LEVEL_CTR_W'(update_q);

  // Node of a level on the walk's path and its entry slot in the parent
  function automatic line_addr_t node_of(line_addr_t page, logic [LEVEL_CTR_W-1:0] level);
    return page >> (3 * level);
  endfunction

  function automatic logic [ENTRY_POS_W-1:0] pos_of(line_addr_t page,
                                                    logic [LEVEL_CTR_W-1:0] level);
    return ENTRY_POS_W'(node_of(page, level));
  endfunction

  line_addr_t level_base;
  assign level_base = (level_q == '0) ? cfg_i.ctr_base_line : cfg_i.tree_base_line[level_q[2:0]];

  assign needed[0]  = 1'b1;
  for (genvar k = 1; k < WALK_LEVELS; k++) begin : g_needed
    assign needed[k] = (LEVEL_CTR_W'(k) <= top_level);
  end

  // Zeroization ends every hash, so an aborted walk only waits for its reads
  assign all_tagged = &((arrived_i & (tag_valid_i |{WALK_LEVELS{abort_q}})) | ~needed);

  // Check of one level against its parent entry

  tree_entry_t parent;
  logic check_zero;
  logic check_read_err;
  logic check_mismatch;
  logic check_bad;
  logic check_last;

  assign parent = (level_q == top_level) ? root_i[pos_of(page_q, level_q)] : parent_q;
  assign check_zero = (parent == '0);
  assign check_read_err = !check_zero && err_i[level_q[2:0]];
  assign check_mismatch = !check_zero && !err_i[level_q[2:0]] && (entry_of_tag(
      tag_i[level_q[2:0]]
  ) != parent);
  assign check_bad = check_read_err || check_mismatch || abort_q;
  assign check_last = (level_q == bottom_level);

  // Controls

  logic in_check;
  logic define_fire;
  logic job_fire;
  logic own_b;
  logic tag_ready;
  logic write_fire;
  logic drained;
  logic b_fault;

  assign in_check = (state_q == WALK_CHECK);
  assign define_fire = define_valid_o && define_ready_i;
  assign job_fire = job_valid_o && job_ready_i;
  assign own_b = b_valid_i && (b_index_i[$bits(node_index_t)-1-:WALK_SLOT_W] == WALK_SLOT_W'(SLOT));
  assign tag_ready = tag_valid_i[level_q[2:0]] || abort_q;
  assign write_fire = (state_q == WALK_WRITE) && job_fire;
  assign drained = (state_q == WALK_DRAIN) && (writes_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
    end else if (flush_i) begin
      state_q <= WALK_IDLE;
    end else begin
      unique case (state_q)
        WALK_IDLE: if (start_valid_i) state_q <= WALK_DEFINE;
        WALK_DEFINE: begin
          if (define_fire && level_q == top_level) state_q <= WALK_WAIT;
        end
        WALK_WAIT: if (all_tagged) state_q <= WALK_CHECK_WAIT;
        WALK_CHECK_WAIT: if (check_grant_i) state_q <= WALK_CHECK;
        WALK_CHECK: begin
          if (check_bad) begin
            state_q <= update_q ? WALK_DRAIN : WALK_FILL;
          end else if (check_last) begin
            state_q <= update_q ? WALK_HASH : WALK_FILL;
          end
        end
        WALK_FILL: if (job_fire) state_q <= WALK_FILL_WAIT;
        WALK_FILL_WAIT: if (job_done_i) state_q <= WALK_IDLE;
        WALK_HASH: begin
          if (abort_q) state_q <= WALK_DRAIN;
          else if (job_fire) state_q <= WALK_WRITE;
        end
        WALK_WRITE: begin
          if (abort_q) state_q <= WALK_DRAIN;
          else if (job_fire) state_q <= WALK_TAG_WAIT;
        end
        WALK_TAG_WAIT: begin
          if (abort_q || (tag_ready && level_q == top_level)) state_q <= WALK_DRAIN;
          else if (tag_ready) state_q <= WALK_HASH;
        end
        WALK_DRAIN: if (drained) state_q <= WALK_IDLE;
        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  // Walk registers

  logic start;
  assign start = (state_q == WALK_IDLE) && start_valid_i;

  always_ff @(posedge clk_i) begin
    if (start) begin
      update_q <= start_update_i;
      page_q   <= start_line_i - cfg_i.ctr_base_line;
      mshr_q   <= start_mshr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (start) begin
      level_q <= '0;
    end else if ((state_q == WALK_DEFINE && define_fire && level_q != top_level)
                 || (state_q == WALK_TAG_WAIT && tag_ready && level_q != top_level)) begin
      level_q <= level_q + 1'b1;
    end else if (state_q == WALK_WAIT && all_tagged) begin
      level_q <= top_level;
    end else if (in_check && !check_bad && check_last && update_q) begin
      level_q <= LEVEL_CTR_W'(1);
    end else if (in_check && !check_bad && !check_last) begin
      level_q <= level_q - 1'b1;
    end
  end

  // Parent entry of the level below, and the new entry going up
  always_ff @(posedge clk_i) begin
    if (in_check) begin
      parent_q <= check_zero ? '0 : entry_i[level_q[2:0]];
      zero_q[level_q[2:0]] <= check_zero;
    end
    if (in_check && check_last && update_q) begin
      new_entry_q <= entry_of_tag(tag_i[0]);
    end else if (state_q == WALK_TAG_WAIT && tag_ready) begin
      new_entry_q <= entry_of_tag(tag_i[level_q[2:0]]);
    end
  end

  // A failed update walk leaves its line to be dropped, since the fail state follows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
    end else if (start || (in_check && check_bad) || b_fault) begin
      drop_q <= !start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= 1'b0;
    end else if (start || (in_check && check_bad)) begin
      fail_q <= !start;
    end
  end

  // Zeroization ends running walks without touching the tree or reporting the failed checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else if (flush_i || (state_q == WALK_IDLE && !abort_i)) begin
      abort_q <= 1'b0;
    end else if (abort_i && state_q != WALK_IDLE) begin
      abort_q <= 1'b1;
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

  // Buffer setup. An update walk does not read its own counter block, and it reads the
  // ancestors only once that block has been streamed in, so the two never share the store's
  // write port.
  assign define_valid_o = (state_q == WALK_DEFINE) && !(update_q && level_q != '0 && !arrived_i[0]);
  assign define_index_o = {WALK_SLOT_W'(SLOT), level_q[2:0]};
  assign define_line_o = level_base + node_of(page_q, level_q);
  assign define_entry_pos_o = (level_q == '0) ? '0 : pos_of(page_q, level_q - 1'b1);
  assign define_read_o = !(update_q && level_q == '0);

  assign release_o = (state_q == WALK_FILL_WAIT && job_done_i) || drained;

  // Jobs

  always_comb begin
    job_o = '{
        kind: JOB_HASH,
        index: {WALK_SLOT_W'(SLOT), level_q[2:0]},
        zero: zero_q[level_q[2:0]],
        replace: 1'b1,
        replace_pos: pos_of(page_q, level_q - 1'b1),
        replace_entry: new_entry_q,
        fail: 1'b0,
        mshr: mshr_q
    };
    if (state_q == WALK_FILL) begin
      job_o.kind = JOB_FILL;
      job_o.index = {WALK_SLOT_W'(SLOT), 3'd0};
      job_o.zero = zero_q[0];
      job_o.replace = 1'b0;
      job_o.fail = fail_q;
    end else if (state_q == WALK_WRITE) begin
      job_o.kind = JOB_WRITE;
    end
  end

  assign job_valid_o = (state_q == WALK_FILL) || (state_q == WALK_HASH) || (state_q == WALK_WRITE);

  assign check_request_o = (state_q == WALK_CHECK_WAIT);

  // The root entry changes only once every ancestor below it has its new entry
  assign root_write_o = (state_q == WALK_TAG_WAIT) && tag_ready && (level_q == top_level)
      && !abort_q;
  assign root_write_pos_o = pos_of(page_q, level_q);
  assign root_write_entry_o = entry_of_tag(tag_i[level_q[2:0]]);

  assign update_done_o = update_q && drained;
  assign update_drop_o = drop_q || abort_q;

  // Faults: a failed check, or an error response to a write-back of this walk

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
        addr: {line_i[level_q[2:0]], LINE_OFFSET_W'(0)},
        write: 1'b0,
        id: '0,
        level: level_q,
        fatal: update_q
    };
    if (!(in_check && (check_read_err || check_mismatch))) begin
      fault_o.fault_type = FAULT_META_WRITE;
      fault_o.addr = {line_i[b_index_i[2:0]], LINE_OFFSET_W'(0)};
      fault_o.level = TREE_LEVEL_W'(b_index_i[2:0]);
      fault_o.fatal = 1'b1;
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^{
    cfg_i.protect,
    cfg_i.fail,
    cfg_i.region_base,
    cfg_i.region_log2,
    cfg_i.meta_base,
    cfg_i.mac_base_line
  };

  assign in_check_o = in_check;
  assign idle_o = (state_q == WALK_IDLE);
  assign update_o = update_q && !idle_o;

endmodule
