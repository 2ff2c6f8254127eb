// GMAC engine for data-line tag checks, data-tag generation and tree-node tags under Kmac.
// One two-stage GF(2^128) multiplier multiplies every beat by a fixed power of H as it arrives,
// downstream read beats first and generation beats in the cycles they leave free. Read beats
// feed the per-slot checks, whose masks and stored tags arrive on their own, and generation lines
// go to the mask cores once hashed. We hold the downstream read channel for single cycles when
// generation beats would otherwise wait.
module bm_mac_engine
  import bm_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // keys
    input  logic                  ctrl_mac_key_load_i,
    input  aes_key_t              ctrl_mac_key_i,
    input  logic                  ctrl_mac_zeroize_i,
    output logic                  mac_ctrl_key_ready_o,
    // data-line checks
    input  logic                  chk_mac_open_valid_i,
    input  chk_slot_t             chk_mac_open_slot_i,
    input  logic                  chk_mac_mask_valid_i,
    input  mac_chk_req_t          chk_mac_mask_i,
    output logic                  mac_chk_mask_ready_o,
    input  logic                  chk_mac_tag_valid_i,
    input  chk_slot_t             chk_mac_tag_slot_i,
    input  tag_t                  chk_mac_tag_i,
    input  logic                  mem_mac_rbeat_valid_i,
    input  chk_slot_t             mem_mac_rbeat_slot_i,
    input  logic          [  1:0] mem_mac_rbeat_index_i,
    input  logic          [127:0] mem_mac_rbeat_data_i,
    output logic                  mac_chk_result_valid_o,
    output chk_slot_t             mac_chk_result_slot_o,
    output logic                  mac_chk_result_match_o,
    // tag generation
    input  logic                  gen_mac_beat_valid_i,
    input  mac_gen_beat_t         gen_mac_beat_i,
    output logic                  mac_gen_beat_ready_o,
    output logic                  mac_gen_valid_o,
    output mac_gen_rsp_t          mac_gen_rsp_o,
    // multiplier slot for generation
    output logic                  mac_mem_rready_hold_o,
    output logic                  mac_ctrl_busy_o
);

  localparam int unsigned GEN_BEAT_DEPTH = 2;
  localparam int unsigned GEN_LINE_DEPTH = 2;
  localparam int unsigned GEN_LINE_W = $clog2(GEN_LINE_DEPTH + 1);
  localparam int unsigned HOLD_GAP = 8;
  localparam int unsigned HOLD_GAP_W = $clog2(HOLD_GAP);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_LINE - 1);
  localparam int unsigned NODE_PAD_W = BLOCK_W - LINE_ADDR_W - TREE_LEVEL_W;
  localparam int unsigned J0_PAD_W = 7;
  localparam logic [31:0] J0_COUNTER = 32'd1;

  typedef struct packed {
    mac_kind_e kind;
    line_addr_t line_addr;
    major_t major;
    minor_t minor;
    logic [TREE_LEVEL_W-1:0] level;
    chk_slot_t dest;
  } gen_line_t;

  // Beats and tags arrive in AXI lane order, byte 0 in bits 7:0, and we hold blocks with byte 0
  // on top.
  function automatic block_t block_of_beat(logic [AXI_DATA_W-1:0] beat);
    block_t block;
    for (int k = 0; k < BLOCK_W / 8; k++) begin
      block[BLOCK_W-8-8*k+:8] = beat[8*k+:8];
    end
    return block;
  endfunction

  function automatic tag_t swap_tag(tag_t value);
    tag_t swapped;
    for (int k = 0; k < TAG_W / 8; k++) begin
      swapped[TAG_W-8-8*k+:8] = value[8*k+:8];
    end
    return swapped;
  endfunction

  logic clock_enable;
  logic clk_gated;

  // Keys and powers
  logic key_ready;
  logic key_busy;
  logic [AES_ROUNDS:0][BLOCK_W-1:0] round_keys;
  logic hash_key_valid;
  logic hash_key_ready;
  logic hash_key_result_valid;
  block_t hash_key_result;
  logic key_mul_valid;
  block_t key_mul_operand;
  block_t hash_key;
  block_t [BEATS_PER_LINE-1:0] beat_power;
  block_t length_hash;

  logic stage_key_q;
  logic stage_read_q;
  logic stage_gen_q;
  logic [BEAT_W-1:0] stage_beat_q;
  logic mul_valid;
  block_t product;

  bm_mac_keys u_keys (
      .clk_i                  (clk_gated),
      .rst_ni                 (rst_ni),
      .load_i                 (ctrl_mac_key_load_i),
      .key_i                  (ctrl_mac_key_i),
      .zeroize_i              (ctrl_mac_zeroize_i),
      .round_keys_o           (round_keys),
      .hash_key_valid_o       (hash_key_valid),
      .hash_key_ready_i       (hash_key_ready),
      .hash_key_result_valid_i(hash_key_result_valid),
      .hash_key_result_i      (hash_key_result),
      .mul_valid_o            (key_mul_valid),
      .mul_operand_o          (key_mul_operand),
      .mul_result_valid_i     (stage_key_q && mul_valid),
      .mul_result_i           (product),
      .hash_key_o             (hash_key),
      .beat_power_o           (beat_power),
      .length_hash_o          (length_hash),
      .ready_o                (key_ready),
      .busy_o                 (key_busy)
  );

  assign mac_ctrl_key_ready_o = key_ready;

  // Generation beat intake
  logic gen_push;
  logic gen_head_valid;
  mac_gen_beat_t gen_head;
  logic gen_pop;
  logic [BEAT_W-1:0] gen_expect_q;
  logic [GEN_LINE_W-1:0] gen_lines_q;
  logic gen_line_room;
  logic gen_dispatch;

  // Two-entry beat queue, head in entry 0. Zeroize empties it and clears both entries, because
  // a tree node waiting here holds child tags.
  mac_gen_beat_t [GEN_BEAT_DEPTH-1:0] gen_queue_q;
  logic [GEN_BEAT_DEPTH-1:0] gen_queue_valid_q;
  logic gen_queue_shift;
  logic [GEN_BEAT_DEPTH-1:0] gen_queue_write;

  assign gen_line_room = (gen_lines_q != GEN_LINE_W'(GEN_LINE_DEPTH));
  assign mac_gen_beat_ready_o = key_ready && !gen_queue_valid_q[GEN_BEAT_DEPTH-1]
      && (gen_expect_q != LAST_BEAT || gen_line_room);
  assign gen_push = gen_mac_beat_valid_i && mac_gen_beat_ready_o;

  assign gen_queue_shift = gen_pop && gen_queue_valid_q[1];
  assign gen_queue_write[0] = gen_push && (gen_pop ? !gen_queue_valid_q[1] : !gen_queue_valid_q[0]);
  assign gen_queue_write[1] = gen_push && gen_queue_valid_q[0] && !gen_pop;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_queue_valid_q <= '0;
    end else if (ctrl_mac_zeroize_i) begin
      gen_queue_valid_q <= '0;
    end else if (gen_push || gen_pop) begin
      gen_queue_valid_q[0] <= gen_queue_valid_q[1] || (gen_queue_valid_q[0] && !gen_pop)
          || gen_push;
      gen_queue_valid_q[1] <= gen_queue_write[1] || (gen_queue_valid_q[1] && !gen_pop);
    end
  end

  always_ff @(posedge clk_gated) begin
    if (ctrl_mac_zeroize_i) begin
      gen_queue_q[0] <= '0;
    end else if (gen_queue_shift || gen_queue_write[0]) begin
      gen_queue_q[0] <= gen_queue_shift ? gen_queue_q[1] : gen_mac_beat_i;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (ctrl_mac_zeroize_i) begin
      gen_queue_q[1] <= '0;
    end else if (gen_queue_write[1]) begin
      gen_queue_q[1] <= gen_mac_beat_i;
    end
  end

  assign gen_head_valid = gen_queue_valid_q[0];
  assign gen_head = gen_queue_q[0];

  // A line counts from the intake of its last beat until its block leaves for a mask core, so
  // the block queue in the mask unit never overflows. Both counters restart while the key is
  // not ready, because the queues then drain without counting. They load only when that changes
  // them, so the engine can stop its clock with no key.
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_expect_q <= '0;
    end else if (!key_ready && gen_expect_q != '0) begin
      gen_expect_q <= '0;
    end else if (gen_push) begin
      gen_expect_q <= gen_expect_q + BEAT_W'(1);
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_lines_q <= '0;
    end else if (!key_ready && gen_lines_q != '0) begin
      gen_lines_q <= '0;
    end else if ((gen_push && gen_expect_q == LAST_BEAT) || gen_dispatch) begin
      gen_lines_q <= gen_lines_q + GEN_LINE_W'(gen_push && gen_expect_q == LAST_BEAT)
          - GEN_LINE_W'(gen_dispatch);
    end
  end

  // Multiplier operands: key load, then read beats, then generation beats
  logic read_issue;
  logic gen_issue;
  logic [BEAT_W-1:0] issue_beat;
  block_t operand_a;
  block_t operand_b;

  assign read_issue = mem_mac_rbeat_valid_i && key_ready;
  assign gen_issue = gen_head_valid && key_ready && !read_issue;
  assign gen_pop = gen_issue || (gen_head_valid && !key_ready);
  assign issue_beat = read_issue ? mem_mac_rbeat_index_i : gen_head.beat;

  assign operand_a = (block_of_beat(
      mem_mac_rbeat_data_i
  ) & {BLOCK_W{read_issue}}) | (block_of_beat(
      gen_head.data
  ) & {BLOCK_W{gen_issue}}) | (key_mul_operand & {BLOCK_W{key_mul_valid}});

  always_comb begin
    operand_b = hash_key;
    if (!key_mul_valid) begin
      operand_b = beat_power[issue_beat];
    end
  end

  bm_gf128_mul u_mul (
      .clk_i    (clk_gated),
      .rst_ni   (rst_ni),
      .valid_i  (read_issue || gen_issue || key_mul_valid),
      .a_i      (operand_a),
      .b_i      (operand_b),
      .clear_i  (ctrl_mac_zeroize_i),
      .valid_o  (mul_valid),
      .product_o(product)
  );

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_key_q  <= 1'b0;
      stage_read_q <= 1'b0;
      stage_gen_q  <= 1'b0;
      stage_beat_q <= '0;
    end else if (read_issue || gen_issue || key_mul_valid || mul_valid) begin
      stage_key_q  <= key_mul_valid;
      stage_read_q <= read_issue;
      stage_gen_q  <= gen_issue;
      stage_beat_q <= issue_beat;
    end
  end

  // Read-beat hash, first 64 bits only
  tag_t read_sum_q;
  tag_t read_product;
  tag_t read_hash;
  logic read_accumulate;

  assign read_product = product[BLOCK_W-1-:TAG_W];
  assign read_hash = read_sum_q ^ read_product;
  assign read_accumulate = stage_read_q && mul_valid && stage_beat_q != LAST_BEAT;

  always_ff @(posedge clk_gated) begin
    if (ctrl_mac_zeroize_i) begin
      read_sum_q <= '0;
    end else if (read_accumulate) begin
      read_sum_q <= (stage_beat_q == '0) ? read_product : read_hash;
    end
  end

  // Generation hash and the block it sends to a mask core
  block_t gen_sum_q;
  block_t gen_hash;
  logic gen_accumulate;
  logic gen_finish;
  gen_line_t gen_line_q;
  block_t gen_block;
  tag_t gen_post;

  assign gen_hash = gen_sum_q ^ product;
  assign gen_accumulate = stage_gen_q && mul_valid && stage_beat_q != LAST_BEAT;
  assign gen_finish = stage_gen_q && mul_valid && stage_beat_q == LAST_BEAT && key_ready;

  always_ff @(posedge clk_gated) begin
    if (ctrl_mac_zeroize_i) begin
      gen_sum_q <= '0;
    end else if (gen_accumulate) begin
      gen_sum_q <= (stage_beat_q == '0) ? product : gen_hash;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (gen_issue && gen_head.beat == LAST_BEAT) begin
      gen_line_q <= '{
          kind: gen_head.kind,
          line_addr: gen_head.line_addr,
          major: gen_head.major,
          minor: gen_head.minor,
          level: gen_head.level,
          dest: gen_head.dest
      };
    end
  end

  always_comb begin
    if (gen_line_q.kind == MAC_KIND_DATA) begin
      gen_block = {
        gen_line_q.line_addr, gen_line_q.major, gen_line_q.minor, J0_PAD_W'(0), J0_COUNTER
      };
      gen_post = gen_hash[BLOCK_W-1-:TAG_W] ^ length_hash[BLOCK_W-1-:TAG_W];
    end else begin
      gen_block = gen_hash ^ length_hash ^ {gen_line_q.line_addr, gen_line_q.level, NODE_PAD_W'(0)};
      gen_post = '0;
    end
  end

  // Masks
  logic mask_result_valid;
  chk_slot_t mask_result_slot;
  tag_t mask_result;
  logic mask_busy;

  bm_mac_mask u_mask (
      .clk_i               (clk_gated),
      .rst_ni              (rst_ni),
      .enable_i            (key_ready),
      .zeroize_i           (ctrl_mac_zeroize_i),
      .round_keys_i        (round_keys),
      .check_valid_i       (chk_mac_mask_valid_i),
      .check_req_i         (chk_mac_mask_i),
      .check_ready_o       (mac_chk_mask_ready_o),
      .check_result_valid_o(mask_result_valid),
      .check_result_slot_o (mask_result_slot),
      .check_result_mask_o (mask_result),
      .gen_valid_i         (gen_finish),
      .gen_block_i         (gen_block),
      .gen_post_i          (gen_post),
      .gen_dest_i          (gen_line_q.dest),
      .gen_dispatch_o      (gen_dispatch),
      .gen_result_valid_o  (mac_gen_valid_o),
      .gen_result_o        (mac_gen_rsp_o),
      .key_valid_i         (hash_key_valid),
      .key_ready_o         (hash_key_ready),
      .key_result_valid_o  (hash_key_result_valid),
      .key_result_o        (hash_key_result),
      .busy_o              (mask_busy)
  );

  // Check slots
  logic check_busy;

  bm_mac_check u_check (
      .clk_i            (clk_gated),
      .rst_ni           (rst_ni),
      .enable_i         (key_ready),
      .zeroize_i        (ctrl_mac_zeroize_i),
      .length_hash_i    (length_hash[BLOCK_W-1-:TAG_W]),
      .open_valid_i     (chk_mac_open_valid_i),
      .open_slot_i      (chk_mac_open_slot_i),
      .tag_valid_i      (chk_mac_tag_valid_i),
      .tag_slot_i       (chk_mac_tag_slot_i),
      .tag_i            (swap_tag(chk_mac_tag_i)),
      .mask_valid_i     (mask_result_valid),
      .mask_slot_i      (mask_result_slot),
      .mask_i           (mask_result),
      .last_beat_valid_i(read_issue && mem_mac_rbeat_index_i == LAST_BEAT),
      .last_beat_slot_i (mem_mac_rbeat_slot_i),
      .hash_i           (read_hash),
      .result_valid_o   (mac_chk_result_valid_o),
      .result_slot_o    (mac_chk_result_slot_o),
      .result_match_o   (mac_chk_result_match_o),
      .busy_o           (check_busy)
  );

  // Read-channel hold. A generation beat that loses the multiplier to a read beat asks for the
  // next cycle, and holds are at least eight cycles apart.
  logic hold_q;
  logic [HOLD_GAP_W-1:0] hold_gap_q;
  logic hold_wanted;
  logic hold_gap_full;

  assign hold_gap_full = (hold_gap_q == HOLD_GAP_W'(HOLD_GAP - 1));
  assign hold_wanted = gen_head_valid && read_issue && hold_gap_full && !hold_q
      && !ctrl_mac_zeroize_i;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else if (hold_wanted || hold_q) begin
      hold_q <= hold_wanted;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_gap_q <= HOLD_GAP_W'(HOLD_GAP - 1);
    end else if (hold_q) begin
      hold_gap_q <= HOLD_GAP_W'(1);
    end else if (!hold_gap_full) begin
      hold_gap_q <= hold_gap_q + HOLD_GAP_W'(1);
    end
  end

  assign mac_mem_rready_hold_o = hold_q;

  assign mac_ctrl_busy_o = key_busy || mask_busy || check_busy || gen_head_valid || mul_valid
      || (gen_lines_q != '0) || hold_q || !hold_gap_full;

  // Unit clock gate
  assign clock_enable = ctrl_mac_key_load_i || ctrl_mac_zeroize_i || chk_mac_open_valid_i
      || chk_mac_mask_valid_i || chk_mac_tag_valid_i || mem_mac_rbeat_valid_i
      || gen_mac_beat_valid_i || mac_ctrl_busy_o || (gen_expect_q != '0 && !key_ready);

  bm_clock_gate u_clock_gate (
      .clk_i        (clk_i),
      .enable_i     (clock_enable),
      .test_enable_i(1'b0),
      .clk_o        (clk_gated)
  );

endmodule
