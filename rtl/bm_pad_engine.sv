// Counter-mode pad generator: AES-128 under Kenc, one block a cycle, eleven cycles from request
// to pad. The seed stage builds the 128-bit counter block from the request and adds round key 0,
// and each of the ten round stages behind it applies one full round. Every stage register loads
// only when the stage in front of it holds a valid block, and the unit clock runs only while a
// request is taken, a stage is full or the key schedule is working.
module bm_pad_engine
  import bm_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     ctrl_pad_key_load_i,
    input  aes_key_t ctrl_pad_key_i,
    input  logic     ctrl_pad_zeroize_i,
    output logic     pad_ctrl_key_ready_o,
    input  logic     req_pad_valid_i,
    input  pad_req_t req_pad_req_i,
    output logic     pad_req_ready_o,
    output logic     pad_rsp_valid_o,
    output pad_rsp_t pad_rsp_o,
    output logic     pad_ctrl_busy_o
);

  localparam int unsigned SEED_ZERO_W = BLOCK_W - LINE_ADDR_W - MAJOR_W - MINOR_W - BEAT_W;
  localparam int unsigned BLOCK_BYTES = BLOCK_W / 8;

  logic [AES_ROUNDS:0][AES_KEY_W-1:0] round_keys;
  logic key_ready;
  logic key_busy;

  logic req_accept;
  block_t seed;

  logic clock_enable;
  logic clk_gated;

  logic [AES_ROUNDS:0] stage_enable;
  logic [AES_ROUNDS:0] pad_stage_valid_q;
  block_t [AES_ROUNDS:0] pad_stage_state_q;
  pad_dest_t [AES_ROUNDS:0] pad_stage_dest_q;
  block_t [AES_ROUNDS:1] round_state;

  // Unit clock gate
  assign clock_enable = req_accept || (|pad_stage_valid_q) || key_busy || ctrl_pad_key_load_i
      || ctrl_pad_zeroize_i;

  bm_clock_gate u_clock_gate (
      .clk_i        (clk_i),
      .enable_i     (clock_enable),
      .test_enable_i(1'b0),
      .clk_o        (clk_gated)
  );

  // Round keys
  bm_aes_key_sched u_key_sched (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .load_i      (ctrl_pad_key_load_i),
      .key_i       (ctrl_pad_key_i),
      .zeroize_i   (ctrl_pad_zeroize_i),
      .round_keys_o(round_keys),
      .ready_o     (key_ready),
      .busy_o      (key_busy)
  );

  // Request intake
  assign pad_req_ready_o = key_ready && !key_busy && !ctrl_pad_key_load_i && !ctrl_pad_zeroize_i;
  assign req_accept = req_pad_valid_i && pad_req_ready_o;

  assign seed = {
    req_pad_req_i.line_addr,
    req_pad_req_i.major,
    req_pad_req_i.minor,
    req_pad_req_i.block,
    SEED_ZERO_W'(0)
  };

  // Stage enables follow valid
  assign stage_enable[0] = req_accept;
  for (genvar i = 1; i <= AES_ROUNDS; i++) begin : g_stage_enable
    assign stage_enable[i] = pad_stage_valid_q[i-1];
  end

  // Stage valids
  for (genvar i = 0; i <= AES_ROUNDS; i++) begin : g_stage_valid
    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        pad_stage_valid_q[i] <= 1'b0;
      end else if (ctrl_pad_zeroize_i) begin
        pad_stage_valid_q[i] <= 1'b0;
      end else if (stage_enable[i] || pad_stage_valid_q[i]) begin
        pad_stage_valid_q[i] <= stage_enable[i];
      end
    end
  end

  // Seed stage. Zeroize clears every stage state, because each holds a pad in the making.
  always_ff @(posedge clk_gated) begin
    if (ctrl_pad_zeroize_i) begin
      pad_stage_state_q[0] <= '0;
    end else if (stage_enable[0]) begin
      pad_stage_state_q[0] <= seed ^ round_keys[0];
    end
  end

  always_ff @(posedge clk_gated) begin
    if (stage_enable[0]) begin
      pad_stage_dest_q[0] <= req_pad_req_i.dest;
    end
  end

  // Round stages
  for (genvar i = 1; i <= AES_ROUNDS; i++) begin : g_round
    bm_aes_round u_round (
        .state_i    (pad_stage_state_q[i-1]),
        .round_key_i(round_keys[i]),
        .final_i    (1'(i == AES_ROUNDS)),
        .state_o    (round_state[i])
    );

    always_ff @(posedge clk_gated) begin
      if (ctrl_pad_zeroize_i) begin
        pad_stage_state_q[i] <= '0;
      end else if (stage_enable[i]) begin
        pad_stage_state_q[i] <= round_state[i];
      end
    end

    always_ff @(posedge clk_gated) begin
      if (stage_enable[i]) begin
        pad_stage_dest_q[i] <= pad_stage_dest_q[i-1];
      end
    end
  end

  // Response in AXI lane order
  for (genvar k = 0; k < BLOCK_BYTES; k++) begin : g_lane
    assign pad_rsp_o.pad[8*k+:8] = pad_stage_state_q[AES_ROUNDS][BLOCK_W-8-8*k+:8];
  end

  assign pad_rsp_o.dest = pad_stage_dest_q[AES_ROUNDS];
  assign pad_rsp_valid_o = pad_stage_valid_q[AES_ROUNDS];

  assign pad_ctrl_key_ready_o = key_ready;
  assign pad_ctrl_busy_o = |pad_stage_valid_q || key_busy;

endmodule
