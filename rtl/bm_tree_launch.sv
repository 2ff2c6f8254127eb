// Walk launcher of the tree engine. It takes one verify or update request at a time, probes its
// path for the lowest ancestor on chip, claims every node below that ancestor together with a
// free slot, and probes the path again under the claims, pinning the ancestor for an update walk.
// Only a second probe that agrees with the first starts the walk, so a slot never holds an entry
// older than its claims. A path that meets an outstanding line is retried after an eviction entry
// frees, and a claim that collides after a slot releases its own, and the request waits outside
// the slots meanwhile.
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

  // Results of the two passes

  logic found_q;
  tree_level_t hit_level_q;
  logic outstanding_q;
  logic stale_q;
  logic pinned_q;
  logic free_seen_q;
  tree_entry_t trusted_q;
  line_addr_t anchor_line_q;
  logic conflict_q;
  logic [WALK_SLOTS-1:0] collide_q;
  logic conflict_held;

  // The first pass stops at its first hit, and the answers of the levels below it are all on
  // their way by then
  assign probes_sent = (probe_level_q > probe_last_q) || (state_q == LAUNCH_FIRST && found_q);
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

  // Candidate choice. The two channels take turns, and a channel whose request is waiting for a
  // free entry or a released claim is passed over.

  logic update_wait_free_q;
  logic update_wait_claim_q;
  line_addr_t update_blocked_line_q;
  logic verify_wait_free_q;
  logic verify_wait_claim_q;
  line_addr_t verify_blocked_line_q;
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

  assign update_usable = update_valid_i && !stream_busy_i && (abort_i || !((update_wait_free_q
      || update_wait_claim_q) && update_blocked_line_q == update_line_i));
  assign verify_usable = verify_valid_i && (abort_i || !((verify_wait_free_q
      || verify_wait_claim_q) && verify_blocked_line_q == verify_line_i));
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
  assign unpin_fire = (state_q == LAUNCH_UNPIN) && node_req_valid_o && node_req_grant_i;
  assign unpin_done = (state_q == LAUNCH_UNPIN) && !pinned_q && (pending_q == '0)
      && !node_rsp_valid_i;

  // A path that meets an outstanding line waits for the next free entry, unless one freed since
  // its probes went out
  logic first_blocked;
  logic first_done;
  logic grant_ok;
  logic grant_fail;

  assign first_done = (state_q == LAUNCH_FIRST) && probes_done;
  assign first_blocked = first_done && outstanding_q;
  assign grant_ok = (state_q == LAUNCH_GRANT) && !conflict_q && slot_free[slot_q];
  assign grant_fail = (state_q == LAUNCH_GRANT) && !grant_ok;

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
          if (first_done) state_q <= (outstanding_q || abort_i) ? LAUNCH_IDLE : LAUNCH_CLAIM;
        end
        LAUNCH_CLAIM: state_q <= LAUNCH_GRANT;
        LAUNCH_GRANT: state_q <= grant_ok ? LAUNCH_SECOND : LAUNCH_IDLE;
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

  // Blocked channels

  logic block_free;
  logic block_claim;
  logic block_free_update;
  logic block_claim_update;
  logic block_free_verify;
  logic block_claim_verify;
  assign block_free = first_blocked && !free_seen_q;
  assign block_claim = grant_fail && conflict_held;
  assign block_free_update = block_free && cand_update_q;
  assign block_claim_update = block_claim && cand_update_q;
  assign block_free_verify = block_free && !cand_update_q;
  assign block_claim_verify = block_claim && !cand_update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_wait_free_q  <= 1'b0;
      update_wait_claim_q <= 1'b0;
      verify_wait_free_q  <= 1'b0;
      verify_wait_claim_q <= 1'b0;
    end else if (flush_i) begin
      update_wait_free_q  <= 1'b0;
      update_wait_claim_q <= 1'b0;
      verify_wait_free_q  <= 1'b0;
      verify_wait_claim_q <= 1'b0;
    end else begin
      // A withdrawn request forgets that it was waiting. Both reasons share the blocked line, so
      // a new block clears the other reason, which may belong to another line.
      if (evict_free_i || !update_valid_i || (block_free_update || block_claim_update)) begin
        update_wait_free_q <= block_free_update && !evict_free_i && update_valid_i;
      end
      if ((|slot_release_i) || !update_valid_i || (block_free_update || block_claim_update)) begin
        update_wait_claim_q <= block_claim_update && !(|slot_release_i) && update_valid_i;
      end
      if (evict_free_i || !verify_valid_i || (block_free_verify || block_claim_verify)) begin
        verify_wait_free_q <= block_free_verify && !evict_free_i && verify_valid_i;
      end
      if ((|slot_release_i) || !verify_valid_i || (block_free_verify || block_claim_verify)) begin
        verify_wait_claim_q <= block_claim_verify && !(|slot_release_i) && verify_valid_i;
      end
    end
  end

  // A blocked request is handed back, so that the cache offers the next one meanwhile
  assign verify_pass_o = block_free_verify || block_claim_verify;
  assign verify_pass_mshr_o = cand_mshr_q;
  assign update_pass_o = block_free_update || block_claim_update;
  assign update_pass_entry_o = cand_entry_q;

  always_ff @(posedge clk_i) begin
    if ((block_free || block_claim) && cand_update_q) begin
      update_blocked_line_q <= cand_line_q;
    end
    if ((block_free || block_claim) && !cand_update_q) begin
      verify_blocked_line_q <= cand_line_q;
    end
  end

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
      && (probe_level_q == hit_level_q);

  always_comb begin
    node_req_valid_o = (probing && probe_level_q < path_level_q && !probes_sent)
        || ((state_q == LAUNCH_UNPIN) && pinned_q && pending_q == '0 && !node_rsp_valid_i);
    node_req_o = '{
        op: pin_level ? META_OP_PIN_PROBE : META_OP_PROBE,
        cls: META_CLASS_TREE,
        line_addr: probe_line,
        word: BEAT_W'(pos_of(cand_page_q, probe_level_q - 1'b1) >> 1),
        wmask: 2'b11,
        wdata: pin_level ? AXI_DATA_W'(probe_level_q) : '0,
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
    end else if (flush_i) begin
      found_q <= 1'b0;
      outstanding_q <= 1'b0;
      stale_q <= 1'b0;
      pinned_q <= 1'b0;
      free_seen_q <= 1'b0;
    end else begin
      if (state_q == LAUNCH_PAGE) begin
        found_q <= 1'b0;
        outstanding_q <= 1'b0;
        free_seen_q <= 1'b0;
      end else if (answer_first && !found_q) begin
        if (answer_out) outstanding_q <= 1'b1;
        if (answer_hit) begin
          found_q <= 1'b1;
          hit_level_q <= answer_level;
        end
      end
      if (grant_ok) begin
        stale_q <= 1'b0;
        outstanding_q <= 1'b0;
        pinned_q <= 1'b0;
        free_seen_q <= 1'b0;
      end else if (answer_second) begin
        if (answer_out) outstanding_q <= 1'b1;
        if (answer_level == anchor_level ? !answer_hit : answer_hit) stale_q <= 1'b1;
        if (answer_level == anchor_level && answer_hit && cand_update_q) pinned_q <= 1'b1;
      end else if (node_rsp_valid_i && node_rsp_owner_i.kind == NODE_REQ_UNPIN) begin
        pinned_q <= 1'b0;
      end
      if (evict_free_i) begin
        free_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_second && answer_level == anchor_level) begin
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
  assign conflict_held = |(collide_q & claim_valid_q & ~slot_release_i);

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

  assign busy_o = (state_q != LAUNCH_IDLE) || (pending_q != '0) || (|claim_valid_q)
      || update_wait_free_q || update_wait_claim_q || verify_wait_free_q || verify_wait_claim_q;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.protect, cfg_i.fail, cfg_i.region_base, cfg_i.region_log2,
                           cfg_i.meta_base, cfg_i.mac_base_line, answer_pos[ENTRY_POS_W-1:1], node_rsp_i.tag, node_rsp_i.err, unpin_fire, node_rsp_owner_i.slot,
                           node_rsp_owner_i.launcher};

endmodule
