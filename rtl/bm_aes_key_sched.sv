// AES-128 key expansion, one round key a cycle.
// A load captures the cipher key as round key 0 and then derives round keys 1 to 10 from the
// previous one, each into its own register, so the eleven keys stay put between loads.
// Zeroize clears every round key and drops ready in the next cycle, and also aborts a running
// expansion.
module bm_aes_key_sched (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                load_i,
    input  logic [127:0]        key_i,
    input  logic                zeroize_i,
    output logic [ 10:0][127:0] round_keys_o,
    output logic                ready_o,
    output logic                busy_o
);

  localparam int unsigned NUM_ROUNDS = 10;
  localparam int unsigned STEP_W = 4;

  logic [STEP_W-1:0] step_q;
  logic busy_q;
  logic ready_q;
  logic last_step;

  logic [NUM_ROUNDS:0][127:0] round_keys_q;
  logic [NUM_ROUNDS:0] round_key_load;
  logic [127:0] previous_key;
  logic [127:0] next_key;
  logic [31:0] rotated_word;
  logic [31:0] substituted_word;
  logic [7:0] round_constant;

  // Expansion control
  assign last_step = step_q == STEP_W'(NUM_ROUNDS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      ready_q <= 1'b0;
      step_q  <= '0;
    end else if (zeroize_i) begin
      busy_q  <= 1'b0;
      ready_q <= 1'b0;
      step_q  <= '0;
    end else if (load_i) begin
      busy_q  <= 1'b1;
      ready_q <= 1'b0;
      step_q  <= STEP_W'(1);
    end else if (busy_q) begin
      busy_q  <= !last_step;
      ready_q <= last_step;
      step_q  <= step_q + STEP_W'(1);
    end
  end

  // Round constant of the key being derived
  always_comb begin
    case (step_q)
      4'd1: round_constant = 8'h01;
      4'd2: round_constant = 8'h02;
      4'd3: round_constant = 8'h04;
      4'd4: round_constant = 8'h08;
      4'd5: round_constant = 8'h10;
      4'd6: round_constant = 8'h20;
      4'd7: round_constant = 8'h40;
      4'd8: round_constant = 8'h80;
      4'd9: round_constant = 8'h1b;
      4'd10: round_constant = 8'h36;
      default: round_constant = 8'h00;
    endcase
  end

  // Next round key
  always_comb begin
    previous_key = '0;
    for (int i = 0; i < NUM_ROUNDS; i++) begin
      if (step_q == STEP_W'(i + 1)) previous_key = round_keys_q[i];
    end
  end

  assign rotated_word = {previous_key[23:0], previous_key[31:24]};

  for (genvar b = 0; b < 4; b++) begin : g_sub_word
    bm_aes_sbox u_sbox (
        .in_i (rotated_word[8*b+:8]),
        .out_o(substituted_word[8*b+:8])
    );
  end

  assign next_key[127:96] = previous_key[127:96] ^ substituted_word ^ {round_constant, 24'h0};
  assign next_key[95:64]  = previous_key[95:64] ^ next_key[127:96];
  assign next_key[63:32]  = previous_key[63:32] ^ next_key[95:64];
  assign next_key[31:0]   = previous_key[31:0] ^ next_key[63:32];

  // Round key registers
  for (genvar i = 0; i <= NUM_ROUNDS; i++) begin : g_round_key
    if (i == 0) begin : g_cipher_key
      assign round_key_load[i] = load_i;
    end else begin : g_derived_key
      assign round_key_load[i] = busy_q && step_q == STEP_W'(i);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        round_keys_q[i] <= '0;
      end else if (zeroize_i) begin
        round_keys_q[i] <= '0;
      end else if (round_key_load[i]) begin
        round_keys_q[i] <= (i == 0) ? key_i : next_key;
      end
    end
  end

  assign round_keys_o = round_keys_q;
  assign ready_o = ready_q;
  assign busy_o = busy_q;

endmodule
