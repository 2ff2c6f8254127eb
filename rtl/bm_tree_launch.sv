// Walk launcher of the tree engine. It takes one verify or update request at a time, probes its
// path for the lowest ancestor on chip, claims every node below that ancestor together with a
// free slot, and probes the path again under the claims, pinning the ancestor for an update walk.
// Only a second probe that agrees with the first starts the walk, so a slot never holds an entry
// older than its claims. Every request the cache shows as waiting gets an age, and the oldest one
// holds a reservation: once three other walks have started ahead of it, only its own walk and
// those of its outstanding ancestors may start. A failed attempt hands the request back to the
// cache until a walk releases its claims or a node's eviction entry frees.
module bm_tree_launch
  import bm_pkg::*;
  import bm_tree_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic abort_i,
    input cfg_t cfg_i,

    // Verify and update requests
    input  logic                           verify_valid_i,
    input  line_addr_t                     verify_line_i,
    input  logic        [ TREE_MSHR_W-1:0] verify_mshr_i,
    output logic                           verify_ready_o,
    input  logic                           update_valid_i,
    input  line_addr_t                     update_line_i,
    input  tree_level_t                    update_level_i,
    input  logic        [TREE_ENTRY_W-1:0] update_entry_i,
    output logic                           update_ready_o,
    input  logic                           evict_free_i,
    output logic                           verify_pass_o,
    output logic        [ TREE_MSHR_W-1:0] verify_pass_mshr_o,
    output logic                           update_pass_o,
    output logic        [TREE_ENTRY_W-1:0] update_pass_entry_o,

    // Waiting requests and the reservation of the oldest
    input  logic        [        NUM_MSHRS-1:0] verify_wait_i,
    input  line_addr_t  [        NUM_MSHRS-1:0] verify_wait_line_i,
    input  logic        [NUM_EVICT_ENTRIES-1:0] update_wait_i,
    input  line_addr_t  [NUM_EVICT_ENTRIES-1:0] update_wait_line_i,
    input  tree_level_t [NUM_EVICT_ENTRIES-1:0] update_wait_level_i,
    output logic                                verify_prefer_valid_o,
    output logic        [      TREE_MSHR_W-1:0] verify_prefer_mshr_o,
    output logic        [NUM_EVICT_ENTRIES-1:0] update_prefer_o,
    output logic                                attempt_o,

    // Slots
    input  logic        [WALK_SLOTS-1:0] slot_idle_i,
    input  logic        [WALK_SLOTS-1:0] slot_release_i,
    output logic        [WALK_SLOTS-1:0] start_valid_o,
    output walk_start_t                  start_o,
    output line_addr_t                   start_line_o,
    input  logic                         stream_busy_i,

    // Probes and unpins
    output logic            node_req_valid_o,
    output meta_req_t       node_req_o,
    output node_req_owner_t node_req_owner_o,
    input  logic            node_req_grant_i,
    input  logic            node_rsp_valid_i,
    input  node_req_owner_t node_rsp_owner_i,
    input  meta_rsp_t       node_rsp_i,

    // Claims, for the checker
    output logic        [WALK_SLOTS-1:0] claim_valid_o,
    output line_addr_t  [WALK_SLOTS-1:0] claim_page_o,
    output tree_level_t [WALK_SLOTS-1:0] claim_low_o,
    output tree_level_t [WALK_SLOTS-1:0] claim_high_o,

    output logic busy_o
);

  localparam int unsigned PENDING_W = 4;
  localparam int unsigned REQUESTERS = NUM_MSHRS + NUM_EVICT_ENTRIES;
  localparam int unsigned REQUESTER_W = $clog2(REQUESTERS);
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam logic [WALK_SLOT_W-1:0] AHEAD_MAX = WALK_SLOT_W'(WALK_SLOTS - 1);

  typedef enum logic [2:0] {
    LAUNCH_IDLE   = 3'd0,
    LAUNCH_PAGE   = 3'd1,
    LAUNCH_FIRST  = 3'd2,
    LAUNCH_CLAIM  = 3'd3,
    LAUNCH_GRANT  = 3'd4,
    LAUNCH_SECOND = 3'd5,
    LAUNCH_COMMIT = 3'd6,
    LAUNCH_UNPIN  = 3'd7
  } launch_state_e;

  launch_state_e state_q;

  logic cand_update_q;
  line_addr_t cand_line_q;
  line_addr_t cand_page_q;
  line_addr_t cand_base_q;
  tree_level_t cand_bottom_q;
  logic [TREE_MSHR_W-1:0] cand_mshr_q;
  logic [TREE_ENTRY_W-1:0] cand_entry_q;
  logic [WALK_SLOT_W-1:0] slot_q;
  logic last_update_q;
  logic cand_oldest_q;
  logic cand_heir_q;

  tree_level_t top_level;
  assign top_level = cfg_i.tree_depth - 1'b1;

  // Claims of the slots

  logic [WALK_SLOTS-1:0] claim_valid_q;
  line_addr_t [WALK_SLOTS-1:0] claim_page_q;
  tree_level_t [WALK_SLOTS-1:0] claim_low_q;
  tree_level_t [WALK_SLOTS-1:0] claim_high_q;

  // Probe sequencing, shared by both passes

  tree_level_t probe_level_q;
  tree_level_t probe_last_q;
  tree_level_t path_level_q;
  line_addr_t [WALK_LEVELS-1:0] path_line_q;
  line_addr_t probe_line;
  logic [PENDING_W-1:0] pending_q;
  logic probes_sent;
  logic probes_done;
  logic probing;
  logic probe_fire;

  assign probing = (state_q == LAUNCH_FIRST) || (state_q == LAUNCH_SECOND);
  assign probe_fire = node_req_valid_o && node_req_grant_i && (state_q != LAUNCH_UNPIN);

  // The oldest request probes its first pass one level at a time with pinning probes, so that the
  // first ancestor it finds stays on chip until its second pass
  logic pin_first;
  assign pin_first = cand_oldest_q && (state_q == LAUNCH_FIRST);

  // Results of the two passes

  logic found_q;
  tree_level_t hit_level_q;
  logic outstanding_q;
  logic stale_q;
  logic pinned_q;
  logic free_seen_q;
  logic release_seen_q;
  logic events_seen;
  tree_entry_t trusted_q;
  line_addr_t anchor_line_q;
  logic conflict_q;
  logic [WALK_SLOTS-1:0] collide_q;

  // The first pass stops at its first hit, and the answers of the levels below it are all on
  // their way by then
  assign probes_sent = (probe_level_q > probe_last_q)
      || (state_q == LAUNCH_FIRST && (found_q || (pin_first && outstanding_q)));
  assign probes_done = probes_sent && (pending_q == '0) && !node_rsp_valid_i;

  tree_level_t answer_level;
  logic answer_hit;
  logic answer_out;
  logic answer_first;
  logic answer_second;
  tree_level_t anchor_level;
  logic answer_half;

  assign answer_level = tree_level_t'(node_rsp_owner_i.level);
  assign answer_hit = !node_rsp_i.miss;
  assign answer_out = node_rsp_i.outstanding;
  assign answer_first = node_rsp_valid_i && (state_q == LAUNCH_FIRST)
      && (node_rsp_owner_i.kind == NODE_REQ_PROBE);
  assign answer_second = node_rsp_valid_i && (state_q == LAUNCH_SECOND)
      && (node_rsp_owner_i.kind == NODE_REQ_PROBE);
  assign anchor_level = found_q ? hit_level_q : cfg_i.tree_depth;
  logic [ENTRY_POS_W-1:0] answer_pos;
  assign answer_pos  = pos_of(cand_page_q, answer_level - 1'b1);
  assign answer_half = answer_pos[0];

  // Candidate choice. The two channels take turns, and the reservation of the oldest waiting
  // request holds back the others.

  logic update_usable;
  logic verify_usable;
  logic take_update;
  logic take_verify;
  logic [WALK_SLOTS-1:0] slot_free;
  logic slot_found;
  logic [WALK_SLOT_W-1:0] slot_next;

  assign slot_free = slot_idle_i & ~claim_valid_q;

  always_comb begin
    slot_found = 1'b0;
    slot_next  = '0;
    for (int s = WALK_SLOTS - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        slot_found = 1'b1;
        slot_next  = WALK_SLOT_W'(s);
      end
    end
  end

  // Waiting requests in age order. Miss registers are requesters 0 to 7 and eviction entries 8 to
  // 15. older_q[i][j] is set when i began to wait before j.

  logic [REQUESTERS-1:0] wait_now;
  logic [REQUESTERS-1:0] wait_q;
  logic [REQUESTERS-1:0] wait_rise;
  logic [REQUESTERS-1:0][REQUESTERS-1:0] older_q;

  assign wait_now  = abort_i ? '0 : {update_wait_i, verify_wait_i};
  assign wait_rise = wait_now & ~wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (flush_i) begin
      wait_q <= '0;
    end else if (wait_now != wait_q) begin
      wait_q <= wait_now;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (|wait_rise) begin
      for (int i = 0; i < REQUESTERS; i++) begin
        for (int j = 0; j < REQUESTERS; j++) begin
          if (wait_rise[i]) begin
            older_q[i][j] <= wait_rise[j] && (j > i);
          end else if (wait_rise[j]) begin
            older_q[i][j] <= wait_q[i];
          end
        end
      end
    end
  end

  logic [REQUESTERS-1:0] oldest;
  logic oldest_found;
  logic [REQUESTER_W-1:0] oldest_index;

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_oldest
    logic [REQUESTERS-1:0] ahead;
    for (genvar q = 0; q < REQUESTERS; q++) begin : g_ahead
      assign ahead[q] = wait_q[q] && older_q[q][r];
    end
    assign oldest[r] = wait_q[r] && !(|ahead);
  end

  always_comb begin
    oldest_found = 1'b0;
    oldest_index = '0;
    for (int r = REQUESTERS - 1; r >= 0; r--) begin
      if (oldest[r]) begin
        oldest_found = 1'b1;
        oldest_index = REQUESTER_W'(r);
      end
    end
  end

  logic oldest_valid_q;
  logic [REQUESTER_W-1:0] oldest_q;
  logic oldest_change;
  logic oldest_valid;
  logic oldest_update;
  logic [TREE_ENTRY_W-1:0] oldest_slot;

  assign oldest_change = (oldest_found != oldest_valid_q) || (oldest_index != oldest_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_valid_q <= 1'b0;
      oldest_q <= '0;
    end else if (flush_i) begin
      oldest_valid_q <= 1'b0;
    end else if (oldest_change) begin
      oldest_valid_q <= oldest_found;
      oldest_q <= oldest_index;
    end
  end

  // The reservation ends in the first fail cycle
  assign oldest_valid  = oldest_valid_q && !abort_i;
  assign oldest_update = oldest_q[REQUESTER_W-1];
  assign oldest_slot   = oldest_q[TREE_ENTRY_W-1:0];

  // Path of the oldest request. An eviction entry whose line lies on it inherits the age of the
  // oldest, so that the line the oldest waits for is never held back by its reservation. The
  // path is rebuilt over four cycles after the oldest changes, and heirs count only after that.

  line_addr_t oldest_line_q;
  tree_level_t oldest_level_q;
  line_addr_t oldest_base_q;
  line_addr_t oldest_page_q;
  line_addr_t [WALK_LEVELS-1:1] oldest_path_q;
  logic [NUM_EVICT_ENTRIES-1:0] heir_q;
  logic [2:0] settle_q;
  logic settled;
  logic [NUM_EVICT_ENTRIES-1:0] heir;

  always_ff @(posedge clk_i) begin
    if (oldest_valid_q) begin
      oldest_line_q <= oldest_update ? update_wait_line_i[oldest_slot]
          : verify_wait_line_i[oldest_slot];
      oldest_level_q <= oldest_update ? update_wait_level_i[oldest_slot] : '0;
      oldest_base_q <= level_base(
          cfg_i.ctr_base_line,
          cfg_i.tree_base_line,
          oldest_update ? update_wait_level_i[oldest_slot][WALK_LEVEL_W-1:0] : '0
      );
      oldest_page_q <= (oldest_line_q - oldest_base_q) << (3 * oldest_level_q);
    end
  end

  for (genvar k = 1; k < WALK_LEVELS; k++) begin : g_oldest_path
    always_ff @(posedge clk_i) begin
      if (oldest_valid_q) begin
        oldest_path_q[k] <= level_base(cfg_i.ctr_base_line, cfg_i.tree_base_line,
                                       WALK_LEVEL_W'(k)) + node_of(oldest_page_q, tree_level_t'(k));
      end
    end
  end

  for (genvar e = 0; e < NUM_EVICT_ENTRIES; e++) begin : g_heir
    logic [WALK_LEVEL_W-1:0] level;
    assign level = update_wait_level_i[e][WALK_LEVEL_W-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        heir_q[e] <= 1'b0;
      end else if (heir_q[e] || oldest_valid_q) begin
        heir_q[e] <= oldest_valid_q && update_wait_i[e]
            && (update_wait_level_i[e] > oldest_level_q) && (level != '0)
            && (update_wait_line_i[e] == oldest_path_q[level]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (oldest_change || flush_i) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = (settle_q == 3'(SETTLE_CYCLES));
  assign heir = heir_q & {NUM_EVICT_ENTRIES{settled && oldest_valid}};

  // Walks of other requests that started while the oldest waited. The count restarts whenever
  // another request becomes the oldest.
  logic [WALK_SLOT_W-1:0] ahead_q;
  logic room;
  logic verify_oldest;
  logic update_oldest;
  logic update_heir;

  assign room = !oldest_valid || (ahead_q < AHEAD_MAX);
  assign verify_oldest = oldest_valid && !oldest_update && (oldest_slot == verify_mshr_i);
  assign update_oldest = oldest_valid && oldest_update && (oldest_slot == update_entry_i);
  assign update_heir = heir[update_entry_i];

  assign verify_prefer_valid_o = oldest_valid && !oldest_update;
  assign verify_prefer_mshr_o = oldest_slot;
  assign update_prefer_o = heir | ({NUM_EVICT_ENTRIES{oldest_valid && oldest_update}}
      & (NUM_EVICT_ENTRIES'(1) << oldest_slot));

  assign update_usable = update_valid_i && !stream_busy_i
      && (abort_i || room || update_oldest || update_heir);
  assign verify_usable = verify_valid_i && (abort_i || room || verify_oldest);
  assign take_update = (state_q == LAUNCH_IDLE) && slot_found && update_usable
      && (!verify_usable || !last_update_q);
  assign take_verify = (state_q == LAUNCH_IDLE) && slot_found && verify_usable && !take_update;

  // Zeroization starts no probe. Requests are then handed to a slot at once, which answers a
  // verify walk with an error and drops an update.
  logic abort_take;
  assign abort_take = abort_i && (take_update || take_verify);

  // Commit, once the second pass agrees and the channel still offers the same request

  logic same_request;
  logic commit_ok;
  logic unpin_fire;
  logic unpin_done;

  assign same_request = cand_update_q
      ? (update_valid_i && update_line_i == cand_line_q && update_entry_i == cand_entry_q)
      : (verify_valid_i && verify_line_i == cand_line_q && verify_mshr_i == cand_mshr_q);
  assign commit_ok = (state_q == LAUNCH_COMMIT) && !stale_q && !outstanding_q && same_request
      && !abort_i && !(cand_update_q && stream_busy_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else if (oldest_change || flush_i) begin
      ahead_q <= '0;
    end else if (commit_ok && !cand_oldest_q && !cand_heir_q && oldest_valid_q
                 && ahead_q < AHEAD_MAX) begin
      ahead_q <= ahead_q + 1'b1;
    end
  end
  assign unpin_fire = (state_q == LAUNCH_UNPIN) && node_req_valid_o && node_req_grant_i;
  assign unpin_done = (state_q == LAUNCH_UNPIN) && !pinned_q && (pending_q == '0)
      && !node_rsp_valid_i;

  // An attempt that fails hands its request back, unless a walk released its claims or a node's
  // entry freed while it ran, in which case the request is simply offered again
  logic first_done;
  logic first_fail;
  logic grant_ok;
  logic grant_fail;
  logic commit_fail;
  logic fail;
  logic fail_pass;
  logic pass_pending_q;
  logic pass_fire;

  assign first_done = (state_q == LAUNCH_FIRST) && probes_done;
  assign first_fail = first_done && (outstanding_q || abort_i);
  assign grant_ok = (state_q == LAUNCH_GRANT) && !conflict_q && slot_free[slot_q];
  assign grant_fail = (state_q == LAUNCH_GRANT) && !grant_ok;
  assign commit_fail = (state_q == LAUNCH_COMMIT) && !commit_ok;
  assign fail = first_fail || grant_fail || commit_fail;
  assign fail_pass = !abort_i && (first_fail || grant_fail
      || (commit_fail && same_request && (stale_q || outstanding_q)));
  assign events_seen = free_seen_q || release_seen_q;
  assign pass_fire = !events_seen && ((fail && !pinned_q && fail_pass)
      || (unpin_done && pass_pending_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_pending_q <= 1'b0;
    end else if (fail || unpin_done) begin
      pass_pending_q <= fail && fail_pass;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LAUNCH_IDLE;
    end else if (flush_i) begin
      state_q <= LAUNCH_IDLE;
    end else begin
      unique case (state_q)
        LAUNCH_IDLE: begin
          if ((take_update || take_verify) && !abort_i) state_q <= LAUNCH_PAGE;
        end
        LAUNCH_PAGE: state_q <= LAUNCH_FIRST;
        LAUNCH_FIRST: begin
          if (first_fail) state_q <= pinned_q ? LAUNCH_UNPIN : LAUNCH_IDLE;
          else if (first_done) state_q <= LAUNCH_CLAIM;
        end
        LAUNCH_CLAIM: state_q <= LAUNCH_GRANT;
        LAUNCH_GRANT: begin
          if (grant_ok) state_q <= LAUNCH_SECOND;
          else state_q <= pinned_q ? LAUNCH_UNPIN : LAUNCH_IDLE;
        end
        LAUNCH_SECOND: if (probes_done) state_q <= LAUNCH_COMMIT;
        LAUNCH_COMMIT: begin
          if (commit_ok) state_q <= LAUNCH_IDLE;
          else state_q <= LAUNCH_UNPIN;
        end
        LAUNCH_UNPIN: if (unpin_done) state_q <= LAUNCH_IDLE;
        default: state_q <= LAUNCH_IDLE;
      endcase
    end
  end

  // Candidate registers

  logic take;
  assign take = take_update || take_verify;

  line_addr_t take_base;
  assign take_base = take_update ? level_base(
      cfg_i.ctr_base_line, cfg_i.tree_base_line, update_level_i[WALK_LEVEL_W-1:0]
  ) : cfg_i.ctr_base_line;

  always_ff @(posedge clk_i) begin
    if (take) begin
      cand_update_q <= take_update;
      cand_line_q   <= take_update ? update_line_i : verify_line_i;
      cand_bottom_q <= take_update ? update_level_i : '0;
      cand_base_q   <= take_base;
      cand_mshr_q   <= verify_mshr_i;
      cand_entry_q  <= update_entry_i;
      slot_q        <= slot_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_oldest_q <= 1'b0;
      cand_heir_q   <= 1'b0;
    end else if (take) begin
      cand_oldest_q <= !abort_i && (take_update ? update_oldest : verify_oldest);
      cand_heir_q   <= !abort_i && take_update && update_heir;
    end
  end

  // The path is named by the index of its leftmost counter block, so that a node of level b
  // and a counter block share one node function. The base of the candidate's level is picked at
  // the take, which keeps the level multiplexer out of the subtraction.
  always_ff @(posedge clk_i) begin
    if (state_q == LAUNCH_PAGE) begin
      cand_page_q <= (cand_line_q - cand_base_q) << (3 * cand_bottom_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_update_q <= 1'b0;
    end else if (take) begin
      last_update_q <= take_update;
    end
  end

  // Hand-back

  assign verify_pass_o = pass_fire && !cand_update_q;
  assign verify_pass_mshr_o = cand_mshr_q;
  assign update_pass_o = pass_fire && cand_update_q;
  assign update_pass_entry_o = cand_entry_q;

  // Probe sequencing. The lines of the path are computed one level a cycle into a table, which
  // keeps the address adder out of the path into the cache request register, and a probe goes
  // out every cycle once its line is in the table.

  logic pass_start;
  assign pass_start = (state_q == LAUNCH_PAGE) || grant_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_level_q <= '0;
      probe_last_q  <= '0;
    end else if (pass_start) begin
      probe_level_q <= cand_bottom_q + 1'b1;
      probe_last_q  <= (state_q == LAUNCH_PAGE || !found_q) ? top_level : hit_level_q;
    end else if (probe_fire) begin
      probe_level_q <= probe_level_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_level_q <= '0;
    end else if (state_q == LAUNCH_PAGE) begin
      path_level_q <= cand_bottom_q + 1'b1;
    end else if (path_level_q <= top_level) begin
      path_level_q <= path_level_q + 1'b1;
    end
  end

  // Base of the level in the table's next row, picked a cycle ahead
  line_addr_t path_base_q;
  logic [WALK_LEVEL_W-1:0] path_next_level;

  assign path_next_level = (state_q == LAUNCH_PAGE) ? cand_bottom_q[WALK_LEVEL_W-1:0] + 1'b1
      : path_level_q[WALK_LEVEL_W-1:0] + 1'b1;

  always_ff @(posedge clk_i) begin
    if (state_q == LAUNCH_PAGE || path_level_q <= top_level) begin
      path_base_q <= level_base(cfg_i.ctr_base_line, cfg_i.tree_base_line, path_next_level);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q != LAUNCH_PAGE && path_level_q <= top_level) begin
      path_line_q[path_level_q[WALK_LEVEL_W-1:0]] <= path_base_q +
          node_of(cand_page_q, path_level_q);
    end
  end

  assign probe_line = path_line_q[probe_level_q[WALK_LEVEL_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (flush_i) begin
      pending_q <= '0;
    end else if ((node_req_valid_o && node_req_grant_i) || node_rsp_valid_i) begin
      pending_q <= pending_q + PENDING_W'(node_req_valid_o && node_req_grant_i)
          - PENDING_W'(node_rsp_valid_i);
    end
  end

  logic pin_level;
  assign pin_level = cand_update_q && (state_q == LAUNCH_SECOND) && found_q
      && (probe_level_q == hit_level_q) && !pinned_q;

  logic probe_quiet;
  assign probe_quiet = (pending_q == '0) && !node_rsp_valid_i;

  always_comb begin
    node_req_valid_o = (probing && probe_level_q < path_level_q && !probes_sent
        && (!pin_first || probe_quiet))
        || ((state_q == LAUNCH_UNPIN) && pinned_q && probe_quiet);
    node_req_o = '{
        op: (pin_level || pin_first) ? META_OP_PIN_PROBE : META_OP_PROBE,
        cls: META_CLASS_TREE,
        line_addr: probe_line,
        word: BEAT_W'(pos_of(cand_page_q, probe_level_q - 1'b1) >> 1),
        wmask: 2'b11,
        wdata: (pin_level || pin_first) ? AXI_DATA_W'(probe_level_q) : '0,
        tag: META_TAG_W'(slot_q)
    };
    node_req_owner_o = '{
        launcher: 1'b1,
        slot: slot_q,
        kind: NODE_REQ_PROBE,
        level: probe_level_q[WALK_LEVEL_W-1:0]
    };
    if (state_q == LAUNCH_UNPIN) begin
      node_req_o.op = META_OP_UNPIN;
      node_req_o.line_addr = anchor_line_q;
      node_req_owner_o.kind = NODE_REQ_UNPIN;
    end
  end

  // Pass results

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= 1'b0;
      hit_level_q <= '0;
      outstanding_q <= 1'b0;
      stale_q <= 1'b0;
      pinned_q <= 1'b0;
      free_seen_q <= 1'b0;
      release_seen_q <= 1'b0;
    end else if (flush_i) begin
      found_q <= 1'b0;
      outstanding_q <= 1'b0;
      stale_q <= 1'b0;
      pinned_q <= 1'b0;
      free_seen_q <= 1'b0;
      release_seen_q <= 1'b0;
    end else begin
      if (state_q == LAUNCH_PAGE) begin
        found_q <= 1'b0;
        outstanding_q <= 1'b0;
        pinned_q <= 1'b0;
      end else if (answer_first && !found_q) begin
        if (answer_out) outstanding_q <= 1'b1;
        if (answer_hit) begin
          found_q <= 1'b1;
          hit_level_q <= answer_level;
          if (cand_oldest_q) pinned_q <= 1'b1;
        end
      end
      if (grant_ok) begin
        stale_q <= 1'b0;
        outstanding_q <= 1'b0;
      end else if (answer_second) begin
        if (answer_out) outstanding_q <= 1'b1;
        if (answer_level == anchor_level ? !answer_hit : answer_hit) stale_q <= 1'b1;
        if (answer_level == anchor_level && answer_hit && cand_update_q) pinned_q <= 1'b1;
      end else if (node_rsp_valid_i && node_rsp_owner_i.kind == NODE_REQ_UNPIN) begin
        pinned_q <= 1'b0;
      end
      if (state_q == LAUNCH_PAGE || evict_free_i) begin
        free_seen_q <= evict_free_i;
      end
      if (state_q == LAUNCH_PAGE || (|slot_release_i)) begin
        release_seen_q <= |slot_release_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((answer_second && answer_level == anchor_level)
        || (answer_first && !found_q && answer_hit)) begin
      trusted_q <= answer_half ? node_rsp_i.rdata[AXI_DATA_W-1:TAG_W] : node_rsp_i.rdata[TAG_W-1:0];
      anchor_line_q <= path_line_q[answer_level[WALK_LEVEL_W-1:0]];
    end
  end

  // Claims collide on a level that both ranges hold, on a node that both paths share

  logic [WALK_SLOTS-1:0] collide;
  tree_level_t claim_low;
  tree_level_t claim_high;

  assign claim_low  = cand_bottom_q + 1'b1;
  assign claim_high = anchor_level - 1'b1;

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_collide
    logic [WALK_LEVELS-1:0] level_hit;
    for (genvar k = 1; k < WALK_LEVELS; k++) begin : g_level
      assign level_hit[k] = (node_of(
          claim_page_q[s], tree_level_t'(k)
      ) == node_of(
          cand_page_q, tree_level_t'(k)
      )) && (tree_level_t'(k) >= claim_low_q[s]) && (tree_level_t'(k) <= claim_high_q[s]) &&
          (tree_level_t'(k) >= claim_low) && (tree_level_t'(k) <= claim_high);
    end
    assign level_hit[0] = 1'b0;
    assign collide[s]   = claim_valid_q[s] && (|level_hit);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collide_q <= '0;
    end else if (state_q == LAUNCH_CLAIM) begin
      collide_q <= collide;
    end
  end

  // A claim released since the check leaves no release to wait for, so the launch is simply
  // tried again
  assign conflict_q = |collide_q;

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_claim
    logic claim_here;
    logic drop_here;

    assign claim_here = grant_ok && (slot_q == WALK_SLOT_W'(s)) && (claim_low <= claim_high);
    assign drop_here  = slot_release_i[s] || (unpin_done && slot_q == WALK_SLOT_W'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        claim_valid_q[s] <= 1'b0;
      end else if (flush_i) begin
        claim_valid_q[s] <= 1'b0;
      end else if (claim_here || drop_here) begin
        claim_valid_q[s] <= claim_here;
      end
    end

    always_ff @(posedge clk_i) begin
      if (claim_here) begin
        claim_page_q[s] <= cand_page_q;
        claim_low_q[s]  <= claim_low;
        claim_high_q[s] <= claim_high;
      end
    end
  end

  // Hand-off

  assign verify_ready_o = (commit_ok && !cand_update_q) || (abort_take && take_verify);
  assign update_ready_o = (commit_ok && cand_update_q) || (abort_take && take_update);

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_start
    assign start_valid_o[s] = (commit_ok && slot_q == WALK_SLOT_W'(s))
        || (abort_take && slot_next == WALK_SLOT_W'(s));
  end

  always_comb begin
    start_o = '{
        update: cand_update_q,
        aborted: 1'b0,
        page: cand_page_q,
        bottom: cand_bottom_q,
        top: anchor_level - 1'b1,
        trusted_valid: found_q,
        trusted: trusted_q,
        anchor_line: anchor_line_q,
        pinned: pinned_q,
        mshr: cand_mshr_q,
        entry: cand_entry_q
    };
    if (abort_take) begin
      start_o = '{
          update: take_update,
          aborted: 1'b1,
          page: '0,
          bottom: take_update ? update_level_i : '0,
          top: '0,
          trusted_valid: 1'b0,
          trusted: '0,
          anchor_line: '0,
          pinned: 1'b0,
          mshr: verify_mshr_i,
          entry: update_entry_i
      };
    end
  end

  assign start_line_o = abort_take ? update_line_i : cand_line_q;

  assign claim_valid_o = claim_valid_q;
  assign claim_page_o = claim_page_q;
  assign claim_low_o = claim_low_q;
  assign claim_high_o = claim_high_q;

  assign attempt_o = take && !abort_i;

  assign busy_o = (state_q != LAUNCH_IDLE) || (pending_q != '0) || (|claim_valid_q)
      || (|wait_q) || oldest_valid_q || (|heir_q);

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.protect, cfg_i.fail, cfg_i.region_base, cfg_i.region_log2,
                           cfg_i.meta_base, cfg_i.mac_base_line, answer_pos[ENTRY_POS_W-1:1], node_rsp_i.tag, node_rsp_i.err, unpin_fire, node_rsp_owner_i.slot,
                           node_rsp_owner_i.launcher};

endmodule
