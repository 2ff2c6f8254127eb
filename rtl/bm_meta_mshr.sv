// Miss registers of the metadata cache. Each one owns the way it fills, waits until any dirty
// victim has been copied out and no older access to the way's row is left, then fetches the line
// from memory (or has it moved back from the eviction buffer, or, for a counter block, has the
// tree engine verify it) and writes the beats into the way as they arrive. Once the line is in,
// the decision stage installs it and replays the merged requests, and the register is freed
// after the last replay.
module bm_meta_mshr
  import bm_pkg::*;
#(
    parameter  int unsigned SET_W   = 6,
    localparam int unsigned WAY_W   = $clog2(META_WAYS),
    localparam int unsigned ROW_W   = SET_W + BEAT_W,
    localparam int unsigned MSHR_W  = $clog2(NUM_MSHRS),
    localparam int unsigned ENTRY_W = $clog2(NUM_EVICT_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Decision stage lookup
    input  line_addr_t                            query_line_i,
    output logic                                  match_o,
    output logic       [   MSHR_W-1:0]            match_index_o,
    output logic       [NUM_MSHRS-1:0]            replay_o,
    output logic       [NUM_MSHRS-1:0]            err_o,
    output logic       [NUM_MSHRS-1:0]            take_o,
    output logic       [NUM_MSHRS-1:0]            walk_o,
    output logic       [NUM_MSHRS-1:0][WAY_W-1:0] way_o,
    output line_addr_t [NUM_MSHRS-1:0]            line_o,
    output logic       [NUM_MSHRS-1:0]            done_o,
    output logic                                  free_found_o,
    output logic       [   MSHR_W-1:0]            free_index_o,

    // Decision stage commits
    input  logic                     alloc_valid_i,
    input  line_addr_t               alloc_line_i,
    input  logic       [  WAY_W-1:0] alloc_way_i,
    input  logic                     alloc_take_i,
    input  logic                     alloc_walk_i,
    input  logic       [ENTRY_W-1:0] alloc_entry_i,
    input  logic                     alloc_copy_i,
    input  logic       [ENTRY_W-1:0] alloc_copy_entry_i,
    input  logic                     install_valid_i,
    input  logic       [ MSHR_W-1:0] install_index_i,
    input  logic                     install_free_i,
    input  logic                     release_valid_i,
    input  logic       [ MSHR_W-1:0] release_index_i,
    output logic                     freed_o,

    // Eviction buffer
    input  logic               copy_done_valid_i,
    input  logic [ENTRY_W-1:0] copy_done_entry_i,
    input  logic               move_busy_i,
    output logic               move_start_o,
    output logic [ENTRY_W-1:0] move_entry_o,
    output logic [  WAY_W-1:0] move_way_o,
    output logic [  SET_W-1:0] move_set_o,
    output logic [ MSHR_W-1:0] move_mshr_o,
    input  logic               move_done_valid_i,
    input  logic [ MSHR_W-1:0] move_done_mshr_i,

    // Rows with accesses still to come
    input logic             s2_valid_i,
    input logic [WAY_W-1:0] s2_way_i,
    input logic [SET_W-1:0] s2_set_i,
    input logic             s3_valid_i,
    input logic [WAY_W-1:0] s3_way_i,
    input logic [SET_W-1:0] s3_set_i,

    // Memory
    output logic     cache_mem_ar_valid_o,
    output eng_cmd_t cache_mem_ar_o,
    input  logic     mem_cache_ar_ready_i,
    input  logic     mem_cache_r_valid_i,
    input  eng_r_t   mem_cache_r_i,

    // Verified counter-block fills
    output logic                       cache_tree_verify_valid_o,
    output line_addr_t                 cache_tree_verify_line_o,
    output logic       [   MSHR_W-1:0] cache_tree_verify_mshr_o,
    input  logic                       tree_cache_verify_ready_i,
    input  logic                       tree_cache_verify_pass_i,
    input  logic       [   MSHR_W-1:0] tree_cache_verify_pass_mshr_i,
    input  logic                       tree_cache_walk_release_i,
    input  logic                       evict_free_i,
    output logic       [NUM_MSHRS-1:0] cache_tree_verify_wait_o,
    input  logic                       tree_cache_verify_prefer_valid_i,
    input  logic       [   MSHR_W-1:0] tree_cache_verify_prefer_mshr_i,
    input  logic                       tree_cache_fill_valid_i,
    input  eng_r_t                     tree_cache_fill_i,
    output logic                       cache_tree_fill_ready_o,

    // Fill beats into the data RAMs
    output logic                  fill_valid_o,
    output logic [     WAY_W-1:0] fill_way_o,
    output logic [     ROW_W-1:0] fill_row_o,
    output logic [AXI_DATA_W-1:0] fill_data_o,

    output logic busy_o
);

  typedef enum logic [2:0] {
    MSHR_FREE   = 3'd0,
    MSHR_PREP   = 3'd1,
    MSHR_READY  = 3'd2,
    MSHR_FETCH  = 3'd3,
    MSHR_DONE   = 3'd4,
    MSHR_REPLAY = 3'd5
  } mshr_state_e;

  mshr_state_e [NUM_MSHRS-1:0] state_q;
  line_addr_t [NUM_MSHRS-1:0] line_q;
  logic [NUM_MSHRS-1:0][WAY_W-1:0] way_q;
  logic [NUM_MSHRS-1:0] take_q;
  logic [NUM_MSHRS-1:0] walk_q;
  logic [NUM_MSHRS-1:0][ENTRY_W-1:0] entry_q;
  logic [NUM_MSHRS-1:0] copy_wait_q;
  logic [NUM_MSHRS-1:0][ENTRY_W-1:0] copy_entry_q;
  logic [NUM_MSHRS-1:0] err_q;

  logic [NUM_MSHRS-1:0] busy;
  logic [NUM_MSHRS-1:0] match;
  logic [NUM_MSHRS-1:0] prep_clear;
  logic [NUM_MSHRS-1:0] fetch_ready;
  logic [NUM_MSHRS-1:0] move_ready;
  logic [NUM_MSHRS-1:0] verify_ready;

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_status
    logic [SET_W-1:0] set;
    assign set = line_q[m][SET_W-1:0];
    assign busy[m] = (state_q[m] != MSHR_FREE);
    assign match[m] = busy[m] && (line_q[m] == query_line_i);
    assign replay_o[m] = (state_q[m] == MSHR_REPLAY);
    assign done_o[m] = (state_q[m] == MSHR_DONE);
    assign prep_clear[m] = !copy_wait_q[m]
        && !(s2_valid_i && s2_way_i == way_q[m] && s2_set_i == set)
        && !(s3_valid_i && s3_way_i == way_q[m] && s3_set_i == set);
    assign fetch_ready[m] = (state_q[m] == MSHR_READY) && !take_q[m] && !walk_q[m];
    assign verify_ready[m] = (state_q[m] == MSHR_READY) && !take_q[m] && walk_q[m];
    assign move_ready[m] = (state_q[m] == MSHR_READY) && take_q[m];
  end

  assign err_o  = err_q;
  assign take_o = take_q;
  assign walk_o = walk_q;
  assign way_o  = way_q;
  assign line_o = line_q;

  always_comb begin
    match_o = 1'b0;
    match_index_o = '0;
    free_found_o = 1'b0;
    free_index_o = '0;
    for (int m = NUM_MSHRS - 1; m >= 0; m--) begin
      if (match[m]) begin
        match_o = 1'b1;
        match_index_o = MSHR_W'(m);
      end
      if (!busy[m]) begin
        free_found_o = 1'b1;
        free_index_o = MSHR_W'(m);
      end
    end
  end

  // Fill requests

  logic ar_valid_q;
  eng_cmd_t ar_q;
  logic ar_free;
  logic ar_fire;
  logic ar_found;
  logic [MSHR_W-1:0] ar_index;
  logic ar_issue;

  always_comb begin
    ar_found = 1'b0;
    ar_index = '0;
    for (int m = NUM_MSHRS - 1; m >= 0; m--) begin
      if (fetch_ready[m]) begin
        ar_found = 1'b1;
        ar_index = MSHR_W'(m);
      end
    end
  end

  assign ar_free  = !ar_valid_q || mem_cache_ar_ready_i;
  assign ar_issue = ar_free && ar_found;
  assign ar_fire  = ar_valid_q && mem_cache_ar_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (flush_i) begin
      ar_valid_q <= 1'b0;
    end else if (ar_issue || ar_fire) begin
      ar_valid_q <= ar_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_issue) begin
      ar_q.index <= ENG_INDEX_W'(ar_index);
      ar_q.line_addr <= line_q[ar_index];
    end
  end

  assign cache_mem_ar_valid_o = ar_valid_q;
  assign cache_mem_ar_o = ar_q;

  // Counter-block fills go through the tree engine, taken round robin so that a miss register
  // whose walk is slow to start is not passed over by newer misses. The oldest waiting request,
  // which the tree engine names, goes ahead of the round whenever it is not handed back.

  logic verify_found;
  logic [MSHR_W-1:0] verify_index;
  logic [NUM_MSHRS-1:0] verify_passed_q;
  logic verify_retry;

  // Handed back by the tree engine until a node's entry frees or a walk releases its claims, so
  // that the other miss registers are offered meanwhile
  assign verify_retry = evict_free_i || tree_cache_walk_release_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_passed_q <= '0;
    end else if (flush_i) begin
      verify_passed_q <= '0;
    end else begin
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (verify_retry || !verify_ready[m]) begin
          verify_passed_q[m] <= 1'b0;
        end else if (tree_cache_verify_pass_i && tree_cache_verify_pass_mshr_i == MSHR_W'(m)) begin
          verify_passed_q[m] <= 1'b1;
        end
      end
    end
  end

  logic [NUM_MSHRS-1:0] verify_offer;
  logic verify_prefer;
  logic [MSHR_W-1:0] verify_pointer_q;
  (* keep *) logic [MSHR_W-1:0] verify_pointer_step;
  logic [NUM_MSHRS-1:0] verify_upper;
  logic verify_upper_found;
  logic [MSHR_W-1:0] verify_upper_index;
  logic [MSHR_W-1:0] verify_any_index;
  logic verify_round_found;
  logic [MSHR_W-1:0] verify_round_index;

  assign verify_offer = verify_ready & ~verify_passed_q;
  assign verify_prefer = tree_cache_verify_prefer_valid_i
      && verify_offer[tree_cache_verify_prefer_mshr_i];

  // Round from the pointer up, then from the bottom
  assign verify_upper = verify_offer & ({NUM_MSHRS{1'b1}} << verify_pointer_q);

  always_comb begin
    verify_upper_found = 1'b0;
    verify_upper_index = '0;
    verify_any_index   = '0;
    for (int m = NUM_MSHRS - 1; m >= 0; m--) begin
      if (verify_upper[m]) begin
        verify_upper_found = 1'b1;
        verify_upper_index = MSHR_W'(m);
      end
      if (verify_offer[m]) begin
        verify_any_index = MSHR_W'(m);
      end
    end
  end

  assign verify_round_found = |verify_offer;
  assign verify_round_index = verify_upper_found ? verify_upper_index : verify_any_index;

  // The tree engine's ready comes late, behind the hold buffers of its input, so the pointer's
  // next value is settled without it and the ready only picks it. For that the round is written
  // out here rather than taken from bm_rr_arb, and the step is kept so that synthesis does not
  // merge the ready back into its logic.
  assign verify_pointer_step = !verify_round_found || verify_prefer ? verify_pointer_q
      : (verify_round_index == MSHR_W'(NUM_MSHRS - 1)) ? '0 : verify_round_index + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_pointer_q <= '0;
    end else if (tree_cache_verify_ready_i) begin
      verify_pointer_q <= verify_pointer_step;
    end
  end

  assign verify_found = verify_prefer || verify_round_found;
  assign verify_index = verify_prefer ? tree_cache_verify_prefer_mshr_i : verify_round_index;
  assign cache_tree_verify_wait_o = verify_ready;
  assign cache_tree_verify_valid_o = verify_found;
  assign cache_tree_verify_line_o = line_q[verify_index];
  assign cache_tree_verify_mshr_o = verify_index;

  // Take-back moves, one at a time

  logic move_found;
  logic [MSHR_W-1:0] move_index;

  always_comb begin
    move_found = 1'b0;
    move_index = '0;
    for (int m = NUM_MSHRS - 1; m >= 0; m--) begin
      if (move_ready[m]) begin
        move_found = 1'b1;
        move_index = MSHR_W'(m);
      end
    end
  end

  assign move_start_o = move_found && !move_busy_i;
  assign move_entry_o = entry_q[move_index];
  assign move_way_o   = way_q[move_index];
  assign move_set_o   = line_q[move_index][SET_W-1:0];
  assign move_mshr_o  = move_index;

  // Fill beats are registered once and then always win their way's RAM port. Memory beats
  // cannot wait, so the tree engine's beats take the cycles without one.

  logic beat_valid;
  eng_r_t beat;
  logic [MSHR_W-1:0] beat_mshr;
  logic beat_err;
  logic fill_valid_q;
  logic fill_last_q;
  logic [MSHR_W-1:0] fill_mshr_q;
  logic [WAY_W-1:0] fill_way_q;
  logic [ROW_W-1:0] fill_row_q;
  logic [AXI_DATA_W-1:0] fill_data_q;

  assign cache_tree_fill_ready_o = !mem_cache_r_valid_i;
  assign beat_valid = mem_cache_r_valid_i || tree_cache_fill_valid_i;
  assign beat = mem_cache_r_valid_i ? mem_cache_r_i : tree_cache_fill_i;
  assign beat_mshr = beat.index[MSHR_W-1:0];
  assign beat_err = beat_valid && (beat.resp != AXI_RESP_OKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
    end else if (beat_valid || fill_valid_q) begin
      fill_valid_q <= beat_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid) begin
      fill_last_q <= beat.last;
      fill_mshr_q <= beat_mshr;
      fill_way_q  <= way_q[beat_mshr];
      fill_row_q  <= {line_q[beat_mshr][SET_W-1:0], beat.beat};
      fill_data_q <= beat.data;
    end
  end

  assign fill_valid_o = fill_valid_q;
  assign fill_way_o   = fill_way_q;
  assign fill_row_o   = fill_row_q;
  assign fill_data_o  = fill_data_q;

  // Registers

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_mshr
    logic alloc_here;
    logic ar_here;
    logic move_here;
    (* keep *) logic offer_here;
    logic last_beat_here;
    logic move_done_here;
    logic install_here;
    logic release_here;
    logic copy_done_here;
    (* keep *) mshr_state_e next_held;
    mshr_state_e next_taken;

    assign alloc_here = alloc_valid_i && (free_index_o == MSHR_W'(m));
    assign ar_here = ar_issue && (ar_index == MSHR_W'(m));
    assign move_here = move_start_o && (move_index == MSHR_W'(m));
    assign offer_here = verify_found && (verify_index == MSHR_W'(m)) && !flush_i;
    assign last_beat_here = fill_valid_q && fill_last_q && (fill_mshr_q == MSHR_W'(m));
    assign move_done_here = move_done_valid_i && (move_done_mshr_i == MSHR_W'(m));
    assign install_here = install_valid_i && (install_index_i == MSHR_W'(m));
    assign release_here = release_valid_i && (release_index_i == MSHR_W'(m));
    assign copy_done_here = copy_done_valid_i && (copy_entry_q[m] == copy_done_entry_i);

    // Next state with the offer not taken
    always_comb begin
      next_held = state_q[m];
      if (flush_i) begin
        next_held = MSHR_FREE;
      end else begin
        unique case (state_q[m])
          MSHR_FREE:   if (alloc_here) next_held = MSHR_PREP;
          MSHR_PREP:   if (prep_clear[m]) next_held = MSHR_READY;
          MSHR_READY:  if (ar_here || move_here) next_held = MSHR_FETCH;
          MSHR_FETCH:  if (last_beat_here || move_done_here) next_held = MSHR_DONE;
          MSHR_DONE: begin
            if (install_here) next_held = install_free_i ? MSHR_FREE : MSHR_REPLAY;
          end
          MSHR_REPLAY: if (release_here) next_held = MSHR_FREE;
          default:     next_held = MSHR_FREE;
        endcase
      end
    end

    // Next state with the offer taken. The late ready only picks one of the two, and the keep
    // attributes stop synthesis from merging it back into the state logic.
    assign next_taken = offer_here ? MSHR_FETCH : next_held;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[m] <= MSHR_FREE;
      end else begin
        state_q[m] <= tree_cache_verify_ready_i ? next_taken : next_held;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        line_q[m] <= alloc_line_i;
        way_q[m] <= alloc_way_i;
        take_q[m] <= alloc_take_i;
        walk_q[m] <= alloc_walk_i;
        entry_q[m] <= alloc_entry_i;
        copy_entry_q[m] <= alloc_copy_entry_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_wait_q[m] <= 1'b0;
      end else if (alloc_here || copy_done_here) begin
        copy_wait_q[m] <= alloc_here && alloc_copy_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_q[m] <= 1'b0;
      end else if (alloc_here || (beat_err && beat_mshr == MSHR_W'(m))) begin
        err_q[m] <= !alloc_here;
      end
    end
  end

  assign freed_o = (install_valid_i && install_free_i) || release_valid_i;

  assign busy_o  = (|busy) || fill_valid_q;

endmodule
