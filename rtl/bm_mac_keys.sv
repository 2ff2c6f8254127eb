// Kmac key load: round keys, the hash key H = E(Kmac, 0), the beat powers H^2 to H^5 and L*H.
// After the round keys are expanded we borrow a mask core for H and then the multiplier for the
// five products, one every two cycles, and only then report the key ready. Zeroize clears all of
// it in one cycle and aborts a load in progress.
module bm_mac_keys
  import bm_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       load_i,
    input  aes_key_t                                   key_i,
    input  logic                                       zeroize_i,
    output logic     [      AES_ROUNDS:0][BLOCK_W-1:0] round_keys_o,
    // hash key through a mask core
    output logic                                       hash_key_valid_o,
    input  logic                                       hash_key_ready_i,
    input  logic                                       hash_key_result_valid_i,
    input  block_t                                     hash_key_result_i,
    // powers through the multiplier, second operand H
    output logic                                       mul_valid_o,
    output block_t                                     mul_operand_o,
    input  logic                                       mul_result_valid_i,
    input  block_t                                     mul_result_i,
    output block_t                                     hash_key_o,
    output block_t   [BEATS_PER_LINE-1:0]              beat_power_o,
    output block_t                                     length_hash_o,
    output logic                                       ready_o,
    output logic                                       busy_o
);

  // GCM length block of a line: 512 bits of additional data, no text
  localparam block_t LENGTH_BLOCK = {64'd512, 64'd0};
  localparam int unsigned NUM_STEPS = BEATS_PER_LINE + 1;
  localparam int unsigned STEP_W = $clog2(NUM_STEPS);

  typedef enum logic [2:0] {
    KEY_EMPTY,
    KEY_EXPAND,
    KEY_HASH_REQUEST,
    KEY_HASH_WAIT,
    KEY_POWERS,
    KEY_READY
  } key_state_e;

  key_state_e state_q;
  key_state_e state_d;
  logic [STEP_W-1:0] step_q;
  logic product_wait_q;
  logic sched_ready;
  logic sched_busy;
  logic hash_key_load;
  logic product_issue;
  logic product_store;
  logic last_step;

  block_t hash_key_q;
  block_t length_hash_q;
  // Beat b of a line is multiplied by H^(5-b)
  block_t [BEATS_PER_LINE-1:0] power_q;

  bm_aes_key_sched u_key_sched (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (load_i && !zeroize_i),
      .key_i       (key_i),
      .zeroize_i   (zeroize_i),
      .round_keys_o(round_keys_o),
      .ready_o     (sched_ready),
      .busy_o      (sched_busy)
  );

  // Derivation sequence
  assign hash_key_valid_o = (state_q == KEY_HASH_REQUEST);
  assign hash_key_load = (state_q == KEY_HASH_WAIT) && hash_key_result_valid_i;
  assign product_issue = (state_q == KEY_POWERS) && !product_wait_q;
  assign product_store = (state_q == KEY_POWERS) && product_wait_q && mul_result_valid_i;
  assign last_step = (step_q == STEP_W'(NUM_STEPS - 1));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      KEY_EXPAND: if (sched_ready && !sched_busy) state_d = KEY_HASH_REQUEST;
      KEY_HASH_REQUEST: if (hash_key_ready_i) state_d = KEY_HASH_WAIT;
      KEY_HASH_WAIT: if (hash_key_result_valid_i) state_d = KEY_POWERS;
      KEY_POWERS: if (product_store && last_step) state_d = KEY_READY;
      default: ;
    endcase
    if (load_i) state_d = KEY_EXPAND;
    if (zeroize_i) state_d = KEY_EMPTY;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= KEY_EMPTY;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      product_wait_q <= 1'b0;
    end else if (zeroize_i || load_i) begin
      step_q <= '0;
      product_wait_q <= 1'b0;
    end else if (product_issue) begin
      product_wait_q <= 1'b1;
    end else if (product_store) begin
      step_q <= last_step ? '0 : step_q + STEP_W'(1);
      product_wait_q <= 1'b0;
    end
  end

  // Products: H^2, H^3, H^4, H^5, then L*H
  always_comb begin
    mul_operand_o = LENGTH_BLOCK;
    if (step_q == '0) begin
      mul_operand_o = hash_key_q;
    end else begin
      for (int i = 1; i < BEATS_PER_LINE; i++) begin
        if (step_q == STEP_W'(i)) mul_operand_o = power_q[BEATS_PER_LINE-i];
      end
    end
  end

  assign mul_valid_o = product_issue;

  // Derived values
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_key_q <= '0;
    end else if (zeroize_i) begin
      hash_key_q <= '0;
    end else if (hash_key_load) begin
      hash_key_q <= hash_key_result_i;
    end
  end

  for (genvar b = 0; b < BEATS_PER_LINE; b++) begin : g_power
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        power_q[b] <= '0;
      end else if (zeroize_i) begin
        power_q[b] <= '0;
      end else if (product_store && step_q == STEP_W'(BEATS_PER_LINE - 1 - b)) begin
        power_q[b] <= mul_result_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_hash_q <= '0;
    end else if (zeroize_i) begin
      length_hash_q <= '0;
    end else if (product_store && last_step) begin
      length_hash_q <= mul_result_i;
    end
  end

  assign hash_key_o = hash_key_q;
  assign beat_power_o = power_q;
  assign length_hash_o = length_hash_q;
  assign ready_o = (state_q == KEY_READY);
  assign busy_o = (state_q != KEY_EMPTY) && (state_q != KEY_READY);

endmodule
