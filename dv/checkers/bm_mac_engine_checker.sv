// MAC engine assertions, bound into bm_mac_engine
module bm_mac_engine_checker
  import bm_pkg::*;
#(
    parameter int unsigned RESULT_LIMIT = 64,
    parameter int unsigned GEN_LIMIT    = 256
) (
    input logic                                                          clk_i,
    input logic                                                          rst_ni,
    input logic                                                          ctrl_mac_key_load_i,
    input logic                                                          ctrl_mac_zeroize_i,
    input logic                                                          mac_ctrl_key_ready_o,
    input logic                                                          chk_mac_open_valid_i,
    input chk_slot_t                                                     chk_mac_open_slot_i,
    input logic                                                          chk_mac_mask_valid_i,
    input chk_slot_t                                                     chk_mac_mask_slot_i,
    input logic                                                          mac_chk_mask_ready_o,
    input logic                                                          chk_mac_tag_valid_i,
    input chk_slot_t                                                     chk_mac_tag_slot_i,
    input logic                                                          mem_mac_rbeat_valid_i,
    input chk_slot_t                                                     mem_mac_rbeat_slot_i,
    input logic          [                             1:0]              mem_mac_rbeat_index_i,
    input logic                                                          mac_chk_result_valid_o,
    input chk_slot_t                                                     mac_chk_result_slot_o,
    input logic                                                          gen_mac_beat_valid_i,
    input mac_gen_beat_t                                                 gen_mac_beat_i,
    input logic                                                          mac_gen_beat_ready_o,
    input logic                                                          mac_gen_valid_o,
    input chk_slot_t                                                     mac_gen_rsp_dest,
    input logic                                                          mac_mem_rready_hold_o,
    input logic                                                          gen_head_valid,
    input logic                                                          mask_done_valid,
    input chk_slot_t                                                     mask_done_slot,
    input logic          [                    AES_ROUNDS:0][BLOCK_W-1:0] round_keys,
    input block_t                                                        hash_key,
    input block_t        [              BEATS_PER_LINE-1:0]              beat_power,
    input block_t                                                        length_hash,
    input logic          [               NUM_CHK_SLOTS-1:0][        3:0] slot_parts,
    input logic          [               NUM_CHK_SLOTS-1:0]              slot_pending,
    input logic                                                          mac_ctrl_busy_o,
    input logic                                                          clock_enable,
    input logic                                                          key_busy,
    input logic                                                          multiplier_load,
    input logic                                                          gen_intake_load,
    input logic          [                             2:0]              mask_core_enable,
    input logic                                                          mask_queue_load,
    input logic                                                          check_slot_load,
    input logic                                                          hold_load,
    // registers that hold key-derived or checked data
    input tag_t                                                          read_sum,
    input block_t                                                        gen_sum,
    input logic          [                   2*BLOCK_W-2:0]              product_wide,
    input logic          [     2*$bits(mac_gen_beat_t)-1:0]              gen_queue,
    input tag_t          [               NUM_CHK_SLOTS-1:0]              slot_sums,
    input logic          [               NUM_CHK_SLOTS-1:0]              slot_match,
    input tag_t                                                          fast_sum,
    input block_t        [                             2:0]              mask_state,
    input tag_t          [                             2:0]              mask_post,
    input logic          [2*(BLOCK_W+TAG_W+CHK_SLOT_W)-1:0]              mask_gen_queue,
    input tag_t                                                          gen_result_tag
);

  localparam int unsigned NUM_SLOTS = NUM_CHK_SLOTS;
  localparam int unsigned RESULT_AGE_W = $clog2(RESULT_LIMIT + 1);
  localparam int unsigned GEN_AGE_W = $clog2(GEN_LIMIT + 1);
  localparam int unsigned GEN_LINES = 8;
  localparam int unsigned GEN_LINES_SHARED = 6;
  localparam int unsigned GEN_PTR_W = $clog2(GEN_LINES);
  localparam logic [1:0] LAST_BEAT = 2'd3;
  localparam int unsigned IDLE_CYCLES = 16;

  default clocking @(posedge clk_i);
  endclocking

  // The assertions sample rst_ni synchronously while the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  logic read_beat;
  logic mask_accept;
  logic gen_accept;

  assign read_beat   = mem_mac_rbeat_valid_i && mac_ctrl_key_ready_o;
  assign mask_accept = chk_mac_mask_valid_i && mac_chk_mask_ready_o;
  assign gen_accept  = gen_mac_beat_valid_i && mac_gen_beat_ready_o;

  // Parts of every check seen at the ports
  logic [NUM_SLOTS-1:0] expect_q;
  logic [NUM_SLOTS-1:0] mask_in_q;
  logic [NUM_SLOTS-1:0] tag_in_q;
  logic [NUM_SLOTS-1:0] hash_in_q;
  logic [NUM_SLOTS-1:0] late;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic opened;
    logic result;
    logic [RESULT_AGE_W-1:0] age_q;

    assign opened = chk_mac_open_valid_i && mac_ctrl_key_ready_o && chk_mac_open_slot_i == CHK_SLOT_W'(s);
    assign result = mac_chk_result_valid_o && mac_chk_result_slot_o == CHK_SLOT_W'(s);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        expect_q[s]  <= 1'b0;
        mask_in_q[s] <= 1'b0;
        tag_in_q[s]  <= 1'b0;
        hash_in_q[s] <= 1'b0;
      end else if (ctrl_mac_zeroize_i) begin
        expect_q[s]  <= 1'b0;
        mask_in_q[s] <= 1'b0;
        tag_in_q[s]  <= 1'b0;
        hash_in_q[s] <= 1'b0;
      end else if (opened) begin
        expect_q[s]  <= 1'b1;
        mask_in_q[s] <= 1'b0;
        tag_in_q[s]  <= 1'b0;
        hash_in_q[s] <= 1'b0;
      end else begin
        if (result) expect_q[s] <= 1'b0;
        if (mask_done_valid && mask_done_slot == CHK_SLOT_W'(s)) mask_in_q[s] <= 1'b1;
        if (chk_mac_tag_valid_i && mac_ctrl_key_ready_o && chk_mac_tag_slot_i == CHK_SLOT_W'(s)) begin
          tag_in_q[s] <= 1'b1;
        end
        if (read_beat && mem_mac_rbeat_index_i == LAST_BEAT
            && mem_mac_rbeat_slot_i == CHK_SLOT_W'(s)) begin
          hash_in_q[s] <= 1'b1;
        end
      end
    end

    // Age of a check whose parts are all in
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q <= '0;
      end else if (!(expect_q[s] && mask_in_q[s] && tag_in_q[s] && hash_in_q[s]) || result) begin
        age_q <= '0;
      end else if (age_q != RESULT_AGE_W'(RESULT_LIMIT)) begin
        age_q <= age_q + RESULT_AGE_W'(1);
      end
    end

    assign late[s] = (age_q == RESULT_AGE_W'(RESULT_LIMIT));
  end

  // Check results
  a_result_for_open_slot :
  assert property (mac_chk_result_valid_o |-> expect_q[mac_chk_result_slot_o]);

  a_result_after_all_parts :
  assert property (mac_chk_result_valid_o |-> mask_in_q[mac_chk_result_slot_o]
      && tag_in_q[mac_chk_result_slot_o] && hash_in_q[mac_chk_result_slot_o]);

  a_result_in_bound :
  assert property (late == '0);

  a_fast_result :
  assert property (read_beat && mem_mac_rbeat_index_i == LAST_BEAT
      && expect_q[mem_mac_rbeat_slot_i] && mask_in_q[mem_mac_rbeat_slot_i]
      && tag_in_q[mem_mac_rbeat_slot_i] && !ctrl_mac_zeroize_i
      |=> mac_chk_result_valid_o && mac_chk_result_slot_o == $past(
      mem_mac_rbeat_slot_i
  ));

  a_mask_slot_range :
  assert property (mask_accept |-> chk_mac_mask_slot_i < CHK_SLOT_W'(NUM_SLOTS));

  a_open_slot_range :
  assert property (chk_mac_open_valid_i |-> chk_mac_open_slot_i < CHK_SLOT_W'(NUM_SLOTS));

  // Every accepted mask request is computed within a bound
  logic [7:0] mask_count_q;
  logic [RESULT_AGE_W-1:0] mask_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_count_q <= '0;
      mask_age_q   <= '0;
    end else if (ctrl_mac_zeroize_i) begin
      mask_count_q <= '0;
      mask_age_q   <= '0;
    end else begin
      mask_count_q <= mask_count_q + 8'(mask_accept) - 8'(mask_done_valid);
      if (mask_count_q == '0 || mask_done_valid) begin
        mask_age_q <= '0;
      end else if (mask_age_q != RESULT_AGE_W'(RESULT_LIMIT)) begin
        mask_age_q <= mask_age_q + RESULT_AGE_W'(1);
      end
    end
  end

  a_mask_done_has_request :
  assert property (mask_done_valid |-> mask_count_q != '0);

  a_mask_in_bound :
  assert property (mask_age_q != RESULT_AGE_W'(RESULT_LIMIT));

  // Read beats: in order, one line at a time, never in a held cycle
  logic [1:0] read_expect_q;
  chk_slot_t read_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_expect_q <= '0;
      read_slot_q   <= '0;
    end else if (!mac_ctrl_key_ready_o) begin
      read_expect_q <= '0;
    end else if (read_beat) begin
      read_expect_q <= mem_mac_rbeat_index_i + 2'd1;
      read_slot_q   <= mem_mac_rbeat_slot_i;
    end
  end

  a_read_beat_order :
  assert property (read_beat |-> mem_mac_rbeat_index_i == read_expect_q);

  a_read_line_whole :
  assert property (read_beat && mem_mac_rbeat_index_i != '0 |-> mem_mac_rbeat_slot_i == read_slot_q);

  a_read_beat_open_slot :
  assert property (read_beat |-> expect_q[mem_mac_rbeat_slot_i]);

  a_no_beat_in_hold :
  assert property (mac_mem_rready_hold_o |-> !mem_mac_rbeat_valid_i);

  // Read-channel hold
  a_hold_spacing :
  assert property (mac_mem_rready_hold_o |=> !mac_mem_rready_hold_o [* 7]);

  a_hold_only_for_generation :
  assert property (mac_mem_rready_hold_o |-> gen_head_valid);

  // Generation beats: in order, fields fixed over the line
  logic [1:0] gen_expect_q;
  mac_gen_beat_t gen_line_fields;
  mac_gen_beat_t gen_first_q;

  always_comb begin
    gen_line_fields = gen_mac_beat_i;
    gen_line_fields.data = '0;
    gen_line_fields.beat = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_expect_q <= '0;
    end else if (!mac_ctrl_key_ready_o) begin
      gen_expect_q <= '0;
    end else if (gen_accept) begin
      gen_expect_q <= gen_expect_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_accept && gen_mac_beat_i.beat == '0) begin
      gen_first_q <= gen_line_fields;
    end
  end

  a_gen_beat_order :
  assert property (gen_accept |-> gen_mac_beat_i.beat == gen_expect_q);

  a_gen_line_fields :
  assert property (gen_accept && gen_mac_beat_i.beat != '0 |-> gen_line_fields == gen_first_q);

  // Generation responses: one per line, in line order, within a bound. Lines still in the engine
  // when its key goes are dropped without a response.
  chk_slot_t [GEN_LINES-1:0] gen_dest_q;
  logic [GEN_PTR_W:0] gen_count_q;
  logic [GEN_PTR_W-1:0] gen_read_q;
  logic [GEN_PTR_W-1:0] gen_write_q;
  logic [GEN_AGE_W-1:0] gen_age_q;
  logic gen_line_in;

  assign gen_line_in = gen_accept && gen_mac_beat_i.beat == LAST_BEAT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_count_q <= '0;
      gen_read_q  <= '0;
      gen_write_q <= '0;
    end else if (ctrl_mac_zeroize_i || !mac_ctrl_key_ready_o) begin
      gen_count_q <= '0;
      gen_read_q  <= '0;
      gen_write_q <= '0;
    end else begin
      gen_count_q <= gen_count_q + (GEN_PTR_W + 1)'(gen_line_in) - (GEN_PTR_W + 1)'(mac_gen_valid_o);
      if (gen_line_in) gen_write_q <= gen_write_q + GEN_PTR_W'(1);
      if (mac_gen_valid_o) gen_read_q <= gen_read_q + GEN_PTR_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_line_in) gen_dest_q[gen_write_q] <= gen_mac_beat_i.dest;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_age_q <= '0;
    end else if (gen_count_q == '0 || mac_gen_valid_o || ctrl_mac_zeroize_i) begin
      gen_age_q <= '0;
    end else if (gen_age_q != GEN_AGE_W'(GEN_LIMIT)) begin
      gen_age_q <= gen_age_q + GEN_AGE_W'(1);
    end
  end

  a_gen_rsp_has_line :
  assert property (mac_gen_valid_o |-> gen_count_q != '0);

  a_gen_rsp_in_order :
  assert property (mac_gen_valid_o |-> mac_gen_rsp_dest == gen_dest_q[gen_read_q]);

  a_gen_rsp_in_bound :
  assert property (gen_age_q != GEN_AGE_W'(GEN_LIMIT));

  a_gen_lines_bound :
  assert property (gen_count_q < (GEN_PTR_W + 1)'(GEN_LINES));

  // bm_mac_share keeps the source of at most this many lines
  a_gen_lines_share_bound :
  assert property (gen_count_q <= (GEN_PTR_W + 1)'(GEN_LINES_SHARED));

  // Keys
  a_zeroize_clears :
  assert property (ctrl_mac_zeroize_i |=> round_keys == '0 && hash_key == '0 && beat_power == '0
      && length_hash == '0 && !mac_ctrl_key_ready_o && slot_parts == '0 && slot_pending == '0);

  // The check slots are cleared in the cycle after the zeroize pulse, so every register below is
  // zero one cycle later, unless a new key load has started by then.
  a_zeroize_clears_hash :
  assert property (ctrl_mac_zeroize_i ##1 !ctrl_mac_key_load_i
      |=> read_sum == '0 && gen_sum == '0 && product_wide == '0);

  a_zeroize_clears_gen_queues :
  assert property (ctrl_mac_zeroize_i ##1 !ctrl_mac_key_load_i
      |=> gen_queue == '0 && mask_gen_queue == '0 && gen_result_tag == '0);

  a_zeroize_clears_slot_sums :
  assert property (ctrl_mac_zeroize_i ##1 !ctrl_mac_key_load_i
      |=> slot_sums == '0 && slot_match == '0 && fast_sum == '0);

  a_zeroize_clears_mask_cores :
  assert property (ctrl_mac_zeroize_i ##1 !ctrl_mac_key_load_i
      |=> mask_state == '0 && mask_post == '0);

  a_zeroize_keys_stay_clear :
  assert property (ctrl_mac_zeroize_i ##1 !ctrl_mac_key_load_i
      |=> round_keys == '0 && hash_key == '0 && beat_power == '0 && length_hash == '0);

  a_load_drops_ready :
  assert property (ctrl_mac_key_load_i |=> !mac_ctrl_key_ready_o);

  a_no_intake_without_key :
  assert property (!mac_ctrl_key_ready_o |-> !mac_chk_mask_ready_o && !mac_gen_beat_ready_o);

  a_no_hold_without_key :
  assert property (!mac_ctrl_key_ready_o && !$past(
      mac_ctrl_key_ready_o
  ) |-> !mac_mem_rready_hold_o);

  // Unit clock gate
  logic quiet;

  assign quiet = !ctrl_mac_key_load_i && !ctrl_mac_zeroize_i && !chk_mac_open_valid_i
      && !chk_mac_mask_valid_i && !chk_mac_tag_valid_i && !mem_mac_rbeat_valid_i
      && !gen_mac_beat_valid_i;

  a_gate_covers_keys :
  assert property (ctrl_mac_key_load_i || ctrl_mac_zeroize_i || key_busy |-> clock_enable);

  a_gate_covers_multiplier :
  assert property (multiplier_load |-> clock_enable);

  a_gate_covers_gen_intake :
  assert property (gen_intake_load |-> clock_enable);

  a_gate_covers_mask_cores :
  assert property (mask_core_enable != '0 || mask_queue_load |-> clock_enable);

  a_gate_covers_check_slots :
  assert property (check_slot_load |-> clock_enable);

  a_gate_covers_hold :
  assert property (hold_load |-> clock_enable);

  a_gate_follows_busy :
  assert property (quiet && $past(quiet) && !mac_ctrl_busy_o |-> !clock_enable);

  // A mask backlog, queued check results or a key derivation can outlast 16 quiet cycles, so
  // the gate only has to be closed by then if the engine reports no work left.
  /* verilator lint_off TICKCOUNT */
  a_gate_closes_when_quiet :
  assert property (quiet [* IDLE_CYCLES] |-> !clock_enable || mac_ctrl_busy_o);
  /* verilator lint_on TICKCOUNT */

  c_gate_closed_after_check :
  cover property (mac_chk_result_valid_o ##1 !clock_enable);

endmodule
