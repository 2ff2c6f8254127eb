// One walk slot of the tree engine. A verify walk reads the counter block at once and probes the
// cache for the ancestors, lowest first. It reads only the levels below the lowest ancestor on
// chip, checks them top down from the entry that ancestor holds (or the root), then fills the cache
// with the block and inserts the nodes it verified. An update walk takes a dirty counter block
// from the eviction buffer, copies the ancestors on chip word by word, reads and checks the others,
// then rebuilds the path upwards, writing every ancestor to memory and patching the copies on chip.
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

    // Probes and patches to the cache, and the answers to this slot's probes
    output logic            node_req_valid_o,
    output meta_req_t       node_req_o,
    output node_req_owner_t node_req_owner_o,
    input  logic            node_req_grant_i,
    input  logic            node_rsp_valid_i,
    input  node_req_owner_t node_rsp_owner_i,
    input  meta_rsp_t       node_rsp_i,
    input  logic            node_pending_i,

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
  localparam logic [BEAT_W-1:0] LAST_WORD = BEAT_W'(BEATS_PER_LINE - 1);

  typedef enum logic [3:0] {
    WALK_IDLE       = 4'd0,
    WALK_DEFINE     = 4'd1,
    WALK_PROBE      = 4'd2,
    WALK_FETCH      = 4'd3,
    WALK_WAIT       = 4'd4,
    WALK_CHECK_WAIT = 4'd5,
    WALK_CHECK      = 4'd6,
    WALK_FILL       = 4'd7,
    WALK_FILL_WAIT  = 4'd8,
    WALK_INSERT     = 4'd9,
    WALK_HASH       = 4'd10,
    WALK_WRITE      = 4'd11,
    WALK_STORE      = 4'd12,
    WALK_TAG_WAIT   = 4'd13,
    WALK_DRAIN      = 4'd14
  } walk_state_e;

  walk_state_e state_q;
  logic update_q;
  logic fail_q;
  logic drop_q;
  line_addr_t page_q;
  logic [TREE_MSHR_W-1:0] mshr_q;
  logic [LEVEL_CTR_W-1:0] level_q;
  logic [LEVEL_CTR_W-1:0] top_q;
  logic [WALK_LEVELS-1:0] fetch_q;
  logic [WALK_LEVELS-1:0] zero_q;
  logic hit_q;
  tree_entry_t trusted_q;
  logic [LEVEL_CTR_W-1:0] probe_level_q;
  logic [BEAT_W-1:0] probe_word_q;
  tree_entry_t parent_q;
  tree_entry_t new_entry_q;
  logic [WRITES_W-1:0] writes_q;
  logic job_open_q;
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

  function automatic line_addr_t level_base(line_addr_t ctr_base,
                                            logic [TREE_DEPTH_MAX-1:1][LINE_ADDR_W-1:0] tree_base,
                                            logic [WALK_LEVEL_W-1:0] level);
    logic [TREE_DEPTH_MAX-1:0][LINE_ADDR_W-1:0] bases;
    bases = {tree_base, ctr_base};
    return bases[level];
  endfunction

  // Word and half of the parent's line that hold the entry of a level's node
  function automatic logic [BEAT_W-1:0] word_of(line_addr_t page, logic [LEVEL_CTR_W-1:0] level);
    return BEAT_W'(pos_of(page, level) >> 1);
  endfunction

  function automatic logic half_of(line_addr_t page, logic [LEVEL_CTR_W-1:0] level);
    return 1'(pos_of(page, level));
  endfunction

  // Levels read from memory up to the highest one that is checked
  assign needed[0] = 1'b1;
  for (genvar k = 1; k < WALK_LEVELS; k++) begin : g_needed
    assign needed[k] = fetch_q[k] && (LEVEL_CTR_W'(k) <= top_q);
  end

  // Zeroization ends every hash, so an aborted walk only waits for its reads
  assign all_tagged = &((arrived_i & (tag_valid_i |{WALK_LEVELS{abort_q}})) | ~needed);

  // Check of one level against its parent entry. A level that an update walk copied from the
  // cache is trusted as it is.

  tree_entry_t parent;
  logic trusted_level;
  logic check_zero;
  logic check_read_err;
  logic check_mismatch;
  logic check_bad;
  logic check_last;

  always_comb begin
    parent = parent_q;
    if (level_q == top_q) begin
      parent = hit_q ? trusted_q : root_i[pos_of(page_q, level_q)];
    end
  end

  assign trusted_level = !fetch_q[level_q[2:0]];
  assign check_zero = !trusted_level && (parent == '0);
  assign check_read_err = !trusted_level && !check_zero && err_i[level_q[2:0]];
  assign check_mismatch = !trusted_level && !check_zero && !err_i[level_q[2:0]] && (entry_of_tag(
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
  logic fetch_done;
  logic fetch_skip;
  logic probes_sent;
  logic insert_done;
  logic insert_skip;
  logic store_on_chip;
  logic store_fire;

  assign in_check = (state_q == WALK_CHECK);
  assign define_fire = define_valid_o && define_ready_i;
  assign job_fire = job_valid_o && job_ready_i;
  assign own_b = b_valid_i && (b_index_i[$bits(node_index_t)-1-:WALK_SLOT_W] == WALK_SLOT_W'(SLOT));
  assign tag_ready = tag_valid_i[level_q[2:0]] || abort_q;
  assign write_fire = (state_q == WALK_WRITE) && job_fire;
  assign drained = (state_q == WALK_DRAIN) && (writes_q == '0) && !job_open_q && !node_pending_i;
  assign fetch_done = (level_q > top_q);
  assign fetch_skip = update_q && !fetch_q[level_q[2:0]];
  assign probes_sent = (probe_level_q > top_level);
  assign insert_done = (level_q > top_q) || abort_q;
  assign insert_skip = zero_q[level_q[2:0]];
  assign store_on_chip = !fetch_q[level_q[2:0]];
  assign store_fire = store_on_chip ? node_req_grant_i : job_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
    end else if (flush_i) begin
      state_q <= WALK_IDLE;
    end else begin
      unique case (state_q)
        WALK_IDLE: if (start_valid_i) state_q <= WALK_DEFINE;
        WALK_DEFINE: begin
          if (define_fire && (!update_q || level_q == top_level)) begin
            state_q <= update_q ? WALK_PROBE : WALK_FETCH;
          end
        end
        WALK_PROBE: if (probes_sent && !node_pending_i) state_q <= WALK_FETCH;
        WALK_FETCH: if (fetch_done) state_q <= WALK_WAIT;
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
        WALK_FILL_WAIT: if (job_done_i) state_q <= fail_q ? WALK_DRAIN : WALK_INSERT;
        WALK_INSERT: if (insert_done) state_q <= WALK_DRAIN;
        WALK_HASH: begin
          if (abort_q) state_q <= WALK_DRAIN;
          else if (job_fire) state_q <= WALK_WRITE;
        end
        WALK_WRITE: begin
          if (abort_q) state_q <= WALK_DRAIN;
          else if (job_fire) state_q <= WALK_STORE;
        end
        WALK_STORE: begin
          if (abort_q) state_q <= WALK_DRAIN;
          else if (store_fire) state_q <= WALK_TAG_WAIT;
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
    end else if ((state_q == WALK_DEFINE && define_fire)
                 || (state_q == WALK_FETCH && !fetch_done && (define_fire || fetch_skip))
                 || (state_q == WALK_INSERT && !insert_done && (job_fire || insert_skip))
                 || (state_q == WALK_TAG_WAIT && tag_ready && level_q != top_level)) begin
      level_q <= level_q + 1'b1;
    end else if (state_q == WALK_PROBE) begin
      level_q <= LEVEL_CTR_W'(1);
    end else if (state_q == WALK_WAIT && all_tagged) begin
      level_q <= top_q;
    end else if (in_check && !check_bad && check_last && update_q) begin
      level_q <= LEVEL_CTR_W'(1);
    end else if (in_check && !check_bad && !check_last) begin
      level_q <= level_q - 1'b1;
    end else if (state_q == WALK_FILL_WAIT) begin
      level_q <= LEVEL_CTR_W'(1);
    end
  end

  // Probes. A verify walk asks for the word holding its child's entry on each level, lowest
  // first, and stops at the first answer that hits. An update walk copies all four words of every
  // level, and a level with any word missing is read from memory instead.

  logic probe_active;
  logic probe_skip;
  logic probe_fire;
  logic probe_step;
  line_addr_t probe_line_q;
  logic probe_line_valid_q;
  logic [BEAT_W-1:0] probe_word;
  logic answer_half;
  logic [LEVEL_CTR_W-1:0] answer_level;
  logic answer_hit;

  // The other words of a level that has already missed are not asked for
  assign probe_skip = update_q && state_q == WALK_PROBE && !probes_sent
      && probe_word_q != '0 && fetch_q[probe_level_q[2:0]];
  assign probe_active = probe_line_valid_q && (update_q
      ? (state_q == WALK_PROBE && arrived_i[0] && !probes_sent && !probe_skip)
      : ((state_q == WALK_DEFINE || state_q == WALK_FETCH) && probe_level_q <= top_q));
  assign probe_step = probe_skip || (probe_fire && (!update_q || probe_word_q == LAST_WORD));
  assign probe_fire = probe_active && node_req_grant_i;
  assign probe_word = word_of(page_q, probe_level_q - 1'b1);
  assign answer_level = LEVEL_CTR_W'(node_rsp_owner_i.index[WALK_LEVEL_W-1:0]);
  assign answer_half = half_of(page_q, answer_level - 1'b1);
  assign answer_hit = node_rsp_valid_i && !node_rsp_i.miss;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_level_q <= '0;
      probe_word_q  <= '0;
    end else if (start) begin
      probe_level_q <= LEVEL_CTR_W'(1);
      probe_word_q  <= '0;
    end else if (probe_skip) begin
      probe_level_q <= probe_level_q + 1'b1;
      probe_word_q  <= '0;
    end else if (probe_fire) begin
      if (!update_q || probe_word_q == LAST_WORD) begin
        probe_level_q <= probe_level_q + 1'b1;
      end
      probe_word_q <= update_q ? probe_word_q + 1'b1 : '0;
    end
  end

  // The line of the probed level is registered a cycle after the level changes, which keeps the
  // address adder out of the path into the cache request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_line_valid_q <= 1'b0;
    end else if (start || probe_step) begin
      probe_line_valid_q <= 1'b0;
    end else if (state_q != WALK_IDLE && !probe_line_valid_q) begin
      probe_line_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q != WALK_IDLE && !probe_line_valid_q) begin
      probe_line_q <= level_base(cfg_i.ctr_base_line, cfg_i.tree_base_line, probe_level_q[2:0]) +
          node_of(page_q, probe_level_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= '0;
      hit_q   <= 1'b0;
      top_q   <= '0;
    end else if (start) begin
      fetch_q <= WALK_LEVELS'(1);
      hit_q   <= 1'b0;
      top_q   <= top_level;
    end else if (node_rsp_valid_i && (update_q || !hit_q)) begin
      if (node_rsp_i.miss) begin
        fetch_q[answer_level[2:0]] <= 1'b1;
      end else if (!update_q) begin
        hit_q <= 1'b1;
        top_q <= answer_level - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_hit && !update_q && !hit_q) begin
      trusted_q <= answer_half ? node_rsp_i.rdata[AXI_DATA_W-1:TAG_W] : node_rsp_i.rdata[TAG_W-1:0];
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

  // Buffer setup. An update walk names every level first without reading it, so that probed
  // words find their buffer, and reads only the levels that are not on chip.
  assign define_valid_o = (state_q == WALK_DEFINE)
      || (state_q == WALK_FETCH && !fetch_done && fetch_q[level_q[2:0]]);
  assign define_index_o = {WALK_SLOT_W'(SLOT), level_q[2:0]};
  assign define_line_o = level_base(
      cfg_i.ctr_base_line, cfg_i.tree_base_line, level_q[2:0]
  ) + node_of(
      page_q, level_q
  );
  assign define_entry_pos_o = (level_q == '0) ? '0 : pos_of(page_q, level_q - 1'b1);
  assign define_read_o = !(update_q && state_q == WALK_DEFINE);

  assign release_o = drained;

  // Cache requests: probes, and the patch of a level that is on chip

  always_comb begin
    node_req_valid_o = probe_active || (state_q == WALK_STORE && store_on_chip && !abort_q);
    node_req_o = '{
        op: META_OP_PROBE,
        cls: META_CLASS_TREE,
        line_addr: probe_line_q,
        word: update_q ? probe_word_q : probe_word,
        wmask: 2'b11,
        wdata: '0,
        tag: '0
    };
    node_req_owner_o = '{
        kind: NODE_REQ_PROBE,
        index: {WALK_SLOT_W'(SLOT), probe_level_q[2:0]},
        word: node_req_o.word
    };
    if (state_q == WALK_STORE) begin
      node_req_o.op = META_OP_PATCH;
      node_req_o.line_addr = line_i[level_q[2:0]];
      node_req_o.word = job_o.replace_pos[ENTRY_POS_W-1:1];
      node_req_o.wmask = job_o.replace_pos[0] ? 2'b10 : 2'b01;
      node_req_o.wdata = {new_entry_q, new_entry_q};
      node_req_owner_o.kind = NODE_REQ_PATCH;
      node_req_owner_o.index = {WALK_SLOT_W'(SLOT), level_q[2:0]};
      node_req_owner_o.word = job_o.replace_pos[ENTRY_POS_W-1:1];
    end
  end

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
    end else if (state_q == WALK_INSERT) begin
      job_o.kind = JOB_INSERT;
      job_o.zero = 1'b0;
      job_o.replace = 1'b0;
    end else if (state_q == WALK_WRITE) begin
      job_o.kind = JOB_WRITE;
    end else if (state_q == WALK_STORE) begin
      job_o.kind = JOB_INSERT;
    end
  end

  assign job_valid_o = (state_q == WALK_FILL) || (state_q == WALK_HASH)
      || (state_q == WALK_WRITE) || (state_q == WALK_INSERT && !insert_done && !insert_skip)
      || (state_q == WALK_STORE && !store_on_chip && !abort_q);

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

  logic unused_inputs;
  assign unused_inputs = ^{
    cfg_i.protect,
    cfg_i.fail,
    cfg_i.region_base,
    cfg_i.region_log2,
    cfg_i.meta_base,
    cfg_i.mac_base_line,
    node_rsp_owner_i.kind,
    node_rsp_owner_i.index,
    node_rsp_owner_i.word,
    node_rsp_i.tag,
    node_rsp_i.err
  };

  assign in_check_o = in_check;
  assign idle_o = (state_q == WALK_IDLE);
  assign update_o = update_q && !idle_o;

endmodule
