// Pad engine assertions, bound into bm_pad_engine
module bm_pad_engine_checker
  import bm_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    ctrl_pad_key_load_i,
    input logic                                    ctrl_pad_zeroize_i,
    input logic                                    pad_ctrl_key_ready_o,
    input logic                                    req_pad_valid_i,
    input pad_dest_t                               req_pad_dest_i,
    input logic                                    pad_req_ready_o,
    input logic                                    pad_rsp_valid_o,
    input pad_rsp_t                                pad_rsp_o,
    input logic                                    pad_ctrl_busy_o,
    input logic                                    key_busy,
    input logic      [AES_ROUNDS:0]                stage_enable,
    input logic      [AES_ROUNDS:0]                pad_stage_valid_q,
    input logic      [AES_ROUNDS:0][  BLOCK_W-1:0] pad_stage_state_q,
    input logic      [AES_ROUNDS:0][AES_KEY_W-1:0] round_keys,
    input logic                                    clock_enable
);

  localparam int unsigned LATENCY = AES_ROUNDS + 1;
  localparam int unsigned COUNT_W = $clog2(LATENCY + 1) + 1;
  localparam int unsigned IDLE_CYCLES = 16;

  logic req_accept;
  logic [COUNT_W-1:0] outstanding_q;

  assign req_accept = req_pad_valid_i && pad_req_ready_o;

  default clocking @(posedge clk_i);
  endclocking

  // The assertions sample rst_ni synchronously while the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // A history of eleven cycles is the pipeline latency itself
  /* verilator lint_off TICKCOUNT */

  // Request and response accounting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (ctrl_pad_zeroize_i) begin
      outstanding_q <= '0;
    end else if (req_accept || pad_rsp_valid_o) begin
      outstanding_q <= outstanding_q + COUNT_W'(req_accept) - COUNT_W'(pad_rsp_valid_o);
    end
  end

  a_rsp_has_request :
  assert property (pad_rsp_valid_o |-> outstanding_q != '0);

  a_outstanding_bound :
  assert property (outstanding_q <= COUNT_W'(LATENCY));

  a_outstanding_matches_stages :
  assert property (outstanding_q == COUNT_W'($countones(pad_stage_valid_q)));

  a_busy_while_outstanding :
  assert property (outstanding_q != '0 |-> pad_ctrl_busy_o);

  a_idle_when_empty :
  assert property (outstanding_q == '0 && !key_busy |-> !pad_ctrl_busy_o);

  // Fixed latency, in order
  a_fixed_latency :
  assert property (req_accept ##1 (!ctrl_pad_zeroize_i) [* LATENCY - 1] |=> pad_rsp_valid_o);

  a_rsp_dest :
  assert property (pad_rsp_valid_o |-> pad_rsp_o.dest == $past(req_pad_dest_i, LATENCY));

  a_rsp_only_at_latency :
  assert property (pad_rsp_valid_o |-> $past(req_accept, LATENCY));

  // Stage registers load only behind a valid block
  a_seed_enable :
  assert property (stage_enable[0] == req_accept);

  for (genvar i = 0; i <= AES_ROUNDS; i++) begin : g_stage
    if (i > 0) begin : g_round_enable
      a_round_enable :
      assert property (stage_enable[i] == pad_stage_valid_q[i-1]);
    end

    a_valid_implies_enable :
    assert property (pad_stage_valid_q[i] |-> $past(stage_enable[i]));

    a_state_held :
    assert property (!stage_enable[i] && !ctrl_pad_zeroize_i && !$isunknown(
        pad_stage_state_q[i]
    ) |=> $stable(
        pad_stage_state_q[i]
    ));
  end

  // Key handling
  a_ready_needs_key :
  assert property (pad_req_ready_o
      |-> pad_ctrl_key_ready_o && !key_busy && !ctrl_pad_key_load_i && !ctrl_pad_zeroize_i);

  a_rsp_needs_key :
  assert property (pad_rsp_valid_o |-> $past(pad_ctrl_key_ready_o, LATENCY));

  a_load_drops_ready :
  assert property (ctrl_pad_key_load_i && !ctrl_pad_zeroize_i
      |=> !pad_ctrl_key_ready_o && key_busy);

  a_expansion_time :
  assert property (ctrl_pad_key_load_i && !ctrl_pad_zeroize_i
      ##1 (!ctrl_pad_key_load_i && !ctrl_pad_zeroize_i) [* AES_ROUNDS]
      |=> pad_ctrl_key_ready_o && !key_busy);

  a_round_keys_held :
  assert property (!key_busy && !ctrl_pad_key_load_i && !ctrl_pad_zeroize_i |=> $stable(
      round_keys
  ));

  // Zeroize
  a_zeroize_clears :
  assert property (ctrl_pad_zeroize_i
      |=> round_keys == '0 && !pad_ctrl_key_ready_o && !key_busy && pad_stage_valid_q == '0);

  // Every stage holds a pad in the making, so every stage state must be gone with the keys
  a_zeroize_clears_stages :
  assert property (ctrl_pad_zeroize_i |=> pad_stage_state_q == '0);

  a_zeroize_no_rsp :
  assert property (ctrl_pad_zeroize_i |=> !pad_rsp_valid_o);

  // Known control outputs
  a_outputs_known :
  assert property (!$isunknown(
      {pad_rsp_valid_o, pad_req_ready_o, pad_ctrl_key_ready_o, pad_ctrl_busy_o}
  ));

  a_rsp_known :
  assert property (pad_rsp_valid_o |-> !$isunknown(pad_rsp_o));

  // Unit clock gate
  logic quiet;

  assign quiet = !req_pad_valid_i && !ctrl_pad_key_load_i && !ctrl_pad_zeroize_i;

  a_gate_covers_stages :
  assert property (stage_enable != '0 || pad_stage_valid_q != '0 |-> clock_enable);

  a_gate_covers_keys :
  assert property (ctrl_pad_key_load_i || ctrl_pad_zeroize_i || key_busy |-> clock_enable);

  a_gate_closes_when_quiet :
  assert property (quiet [* IDLE_CYCLES] |-> !clock_enable);

  /* verilator lint_on TICKCOUNT */

  // Cover points
  c_gate_closed_after_work :
  cover property (pad_rsp_valid_o ##1 !clock_enable);

  c_full_pipeline :
  cover property (pad_stage_valid_q == '1);

  c_zeroize_in_flight :
  cover property (ctrl_pad_zeroize_i && pad_stage_valid_q != '0);

  c_back_to_back_rsp :
  cover property (pad_rsp_valid_o ##1 pad_rsp_valid_o);

endmodule
