// Tag-mask AES of the MAC engine: three round-iterative AES-128 cores sharing the Kmac round keys.
// Check-slot masks and generation blocks wait in queues of their own, and the two queue heads
// take turns at the lowest free core, behind the hash-key block of a key load. Every core takes
// eleven cycles a block, so results leave in dispatch order and at most one a cycle.
module bm_mac_mask
  import bm_pkg::*;
#(
    parameter int unsigned NUM_CORES   = 3,
    parameter int unsigned CHECK_DEPTH = 4
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     enable_i,
    input  logic                                     zeroize_i,
    input  logic         [AES_ROUNDS:0][BLOCK_W-1:0] round_keys_i,
    // check-slot masks
    input  logic                                     check_valid_i,
    input  mac_chk_req_t                             check_req_i,
    output logic                                     check_ready_o,
    output logic                                     check_result_valid_o,
    output chk_slot_t                                check_result_slot_o,
    output tag_t                                     check_result_mask_o,
    // generation blocks, with room reserved by the caller
    input  logic                                     gen_valid_i,
    input  block_t                                   gen_block_i,
    input  tag_t                                     gen_post_i,
    input  chk_slot_t                                gen_dest_i,
    output logic                                     gen_dispatch_o,
    output logic                                     gen_result_valid_o,
    output mac_gen_rsp_t                             gen_result_o,
    // hash key E(Kmac, 0)
    input  logic                                     key_valid_i,
    output logic                                     key_ready_o,
    output logic                                     key_result_valid_o,
    output block_t                                   key_result_o,
    output logic                                     busy_o
);

  localparam int unsigned GEN_DEPTH = 2;
  localparam int unsigned ROUND_W = 4;
  localparam logic [ROUND_W-1:0] ROUND_IDLE = '0;
  localparam logic [ROUND_W-1:0] ROUND_DONE = ROUND_W'(AES_ROUNDS + 1);
  localparam int unsigned CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned J0_PAD_W = 7;
  localparam logic [31:0] J0_COUNTER = 32'd1;

  typedef enum logic [1:0] {
    DEST_CHECK = 2'd0,
    DEST_GEN   = 2'd1,
    DEST_KEY   = 2'd2
  } dest_e;

  typedef struct packed {
    block_t    block;
    tag_t      post;
    chk_slot_t dest;
  } gen_entry_t;

  function automatic tag_t swap_bytes(tag_t value);
    tag_t swapped;
    for (int k = 0; k < TAG_W / 8; k++) begin
      swapped[8*k+:8] = value[TAG_W-8-8*k+:8];
    end
    return swapped;
  endfunction

  // Request queues
  logic check_head_valid;
  mac_chk_req_t check_head;
  logic check_pop;
  logic gen_head_valid;
  gen_entry_t gen_head;
  gen_entry_t gen_push_entry;
  logic gen_pop;
  logic check_push_ready;
  logic [$clog2(CHECK_DEPTH+1)-1:0] unused_check_count;

  bm_fifo #(
      .WIDTH($bits(mac_chk_req_t)),
      .DEPTH(CHECK_DEPTH)
  ) u_check_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(check_valid_i && enable_i),
      .push_data_i (check_req_i),
      .push_ready_o(check_push_ready),
      .pop_valid_o (check_head_valid),
      .pop_data_o  (check_head),
      .pop_ready_i (check_pop),
      .count_o     (unused_check_count)
  );

  assign check_ready_o  = check_push_ready && enable_i;

  assign gen_push_entry = '{block: gen_block_i, post: gen_post_i, dest: gen_dest_i};

  // Two-entry generation queue, head in entry 0. The caller reserves room, so a push always
  // fits. Zeroize empties it and clears both entries, since they hold hashes under H.
  gen_entry_t [GEN_DEPTH-1:0] gen_queue_q;
  logic [GEN_DEPTH-1:0] gen_queue_valid_q;
  logic gen_queue_shift;
  logic [GEN_DEPTH-1:0] gen_queue_write;

  assign gen_queue_shift = gen_pop && gen_queue_valid_q[1];
  assign gen_queue_write[0] = gen_valid_i
      && (gen_pop ? !gen_queue_valid_q[1] : !gen_queue_valid_q[0]);
  assign gen_queue_write[1] = gen_valid_i && gen_queue_valid_q[0] && !gen_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_queue_valid_q <= '0;
    end else if (zeroize_i) begin
      gen_queue_valid_q <= '0;
    end else if (gen_valid_i || gen_pop) begin
      gen_queue_valid_q[0] <= gen_queue_valid_q[1] || (gen_queue_valid_q[0] && !gen_pop)
          || gen_valid_i;
      gen_queue_valid_q[1] <= gen_queue_write[1] || (gen_queue_valid_q[1] && !gen_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      gen_queue_q[0] <= '0;
    end else if (gen_queue_shift || gen_queue_write[0]) begin
      gen_queue_q[0] <= gen_queue_shift ? gen_queue_q[1] : gen_push_entry;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      gen_queue_q[1] <= '0;
    end else if (gen_queue_write[1]) begin
      gen_queue_q[1] <= gen_push_entry;
    end
  end

  assign gen_head_valid = gen_queue_valid_q[0];
  assign gen_head = gen_queue_q[0];

  // Dispatch
  logic [ROUND_W-1:0] round_q[NUM_CORES];
  logic [NUM_CORES-1:0] core_free;
  logic [NUM_CORES-1:0] core_done;
  logic any_free;
  logic [CORE_W-1:0] free_index;
  logic key_go;
  logic check_go;
  logic gen_go;
  logic dispatch;
  logic prefer_gen_q;
  logic gen_first;
  dest_e dispatch_kind;
  block_t dispatch_block;
  chk_slot_t dispatch_dest;
  tag_t dispatch_post;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_free
    assign core_free[c] = (round_q[c] == ROUND_IDLE) || (round_q[c] == ROUND_DONE);
    assign core_done[c] = (round_q[c] == ROUND_DONE);
  end

  assign any_free = |core_free;

  always_comb begin
    free_index = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (core_free[c]) free_index = CORE_W'(c);
    end
  end

  assign gen_first = gen_head_valid && (!check_head_valid || prefer_gen_q);
  assign key_go = key_valid_i && any_free;
  assign gen_go = enable_i && any_free && !key_valid_i && gen_first;
  assign check_go = enable_i && any_free && !key_valid_i && check_head_valid && !gen_first;
  assign dispatch = key_go || gen_go || check_go;
  assign key_ready_o = any_free;

  // While the key is not ready the queues drain without dispatching.
  assign check_pop = check_go || (check_head_valid && !enable_i);
  assign gen_pop = gen_go || (gen_head_valid && !enable_i);
  assign gen_dispatch_o = gen_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_gen_q <= 1'b0;
    end else if (check_go || gen_go) begin
      prefer_gen_q <= check_go;
    end
  end

  always_comb begin
    dispatch_kind = DEST_CHECK;
    dispatch_block = {
      check_head.line_addr, check_head.major, check_head.minor, J0_PAD_W'(0), J0_COUNTER
    };
    dispatch_dest = check_head.slot;
    dispatch_post = '0;
    if (key_go) begin
      dispatch_kind  = DEST_KEY;
      dispatch_block = '0;
      dispatch_dest  = '0;
    end else if (gen_go) begin
      dispatch_kind  = DEST_GEN;
      dispatch_block = gen_head.block;
      dispatch_dest  = gen_head.dest;
      dispatch_post  = gen_head.post;
    end
  end

  // Cores
  logic [NUM_CORES-1:0] core_enable;
  block_t state_q[NUM_CORES];
  dest_e kind_q[NUM_CORES];
  chk_slot_t dest_q[NUM_CORES];
  tag_t post_q[NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic   start;
    logic   running;
    block_t round_key;
    block_t round_out;

    assign start = dispatch && (free_index == CORE_W'(c));
    assign running = (round_q[c] != ROUND_IDLE) && (round_q[c] != ROUND_DONE);
    assign core_enable[c] = start || running;

    always_comb begin
      round_key = round_keys_i[AES_ROUNDS];
      for (int r = 1; r < AES_ROUNDS; r++) begin
        if (round_q[c] == ROUND_W'(r)) round_key = round_keys_i[r];
      end
    end

    bm_aes_round u_round (
        .state_i    (state_q[c]),
        .round_key_i(round_key),
        .final_i    (round_q[c] == ROUND_W'(AES_ROUNDS)),
        .state_o    (round_out)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        round_q[c] <= ROUND_IDLE;
      end else if (zeroize_i) begin
        round_q[c] <= ROUND_IDLE;
      end else if (start) begin
        round_q[c] <= ROUND_W'(1);
      end else if (running) begin
        round_q[c] <= round_q[c] + ROUND_W'(1);
      end else if (core_done[c]) begin
        round_q[c] <= ROUND_IDLE;
      end
    end

    always_ff @(posedge clk_i) begin
      if (zeroize_i) begin
        state_q[c] <= '0;
      end else if (core_enable[c]) begin
        state_q[c] <= start ? dispatch_block ^ round_keys_i[0] : round_out;
      end
    end

    always_ff @(posedge clk_i) begin
      if (start) begin
        kind_q[c] <= dispatch_kind;
        dest_q[c] <= dispatch_dest;
      end
    end

    always_ff @(posedge clk_i) begin
      if (zeroize_i) begin
        post_q[c] <= '0;
      end else if (start) begin
        post_q[c] <= dispatch_post;
      end
    end
  end

  // Result of the core that finishes this cycle
  block_t result;
  dest_e result_kind;
  chk_slot_t result_dest;
  tag_t result_post;
  logic result_valid;

  always_comb begin
    result = '0;
    result_kind = DEST_CHECK;
    result_dest = '0;
    result_post = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_done[c]) begin
        result = state_q[c];
        result_kind = kind_q[c];
        result_dest = dest_q[c];
        result_post = post_q[c];
      end
    end
  end

  assign result_valid = |core_done;

  assign check_result_valid_o = result_valid && (result_kind == DEST_CHECK);
  assign check_result_slot_o = result_dest;
  assign check_result_mask_o = result[BLOCK_W-1-:TAG_W];

  assign key_result_valid_o = result_valid && (result_kind == DEST_KEY);
  assign key_result_o = result;

  // Generation response
  logic gen_done;
  logic gen_result_valid_q;
  mac_gen_rsp_t gen_result_q;

  // A line that finishes without a key is dropped, like every line still queued then, so the
  // responses that do leave stay in line order for the sources.
  assign gen_done = result_valid && (result_kind == DEST_GEN) && enable_i && !zeroize_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_result_valid_q <= 1'b0;
    end else if (gen_done || gen_result_valid_q) begin
      gen_result_valid_q <= gen_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      gen_result_q.tag <= '0;
    end else if (gen_done) begin
      gen_result_q.tag <= swap_bytes(result[BLOCK_W-1-:TAG_W] ^ result_post);
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_done) begin
      gen_result_q.dest <= result_dest;
    end
  end

  assign gen_result_valid_o = gen_result_valid_q;
  assign gen_result_o = gen_result_q;

  always_comb begin
    busy_o = check_head_valid || gen_head_valid || gen_result_valid_q;
    for (int c = 0; c < NUM_CORES; c++) begin
      busy_o |= (round_q[c] != ROUND_IDLE);
    end
  end

endmodule
