// Pad share assertions, bound into bm_pad_share
module bm_pad_share_checker
  import bm_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     trk_pad_valid_i,
    input pad_req_t trk_pad_req_i,
    input logic     pad_trk_ready_o,
    input logic     seq_pad_valid_i,
    input pad_req_t seq_pad_req_i,
    input logic     pad_seq_ready_o,
    input logic     req_pad_valid_o,
    input pad_req_t req_pad_req_o,
    input logic     pad_req_ready_i
);

  localparam chk_slot_t SEQ_SLOT_FIRST = chk_slot_t'(CHK_SLOT_REENC_BASE);
  localparam chk_slot_t SEQ_SLOT_LAST = chk_slot_t'(NUM_CHK_SLOTS - 1);

  default clocking @(posedge clk_i);
  endclocking

  // The assertions sample rst_ni synchronously while the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  logic trk_accept;
  logic seq_accept;
  logic last_seq_q;
  logic any_accept_q;

  assign trk_accept = trk_pad_valid_i && pad_trk_ready_o;
  assign seq_accept = seq_pad_valid_i && pad_seq_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seq_q   <= 1'b0;
      any_accept_q <= 1'b0;
    end else if (trk_accept || seq_accept) begin
      last_seq_q   <= seq_accept;
      any_accept_q <= 1'b1;
    end
  end

  // One request a cycle, passed unchanged
  a_one_winner :
  assert property (!(trk_accept && seq_accept));

  a_engine_accept :
  assert property (req_pad_valid_o && pad_req_ready_i |-> trk_accept || seq_accept);

  a_valid_from_source :
  assert property (req_pad_valid_o == (trk_pad_valid_i || seq_pad_valid_i));

  a_trk_passes :
  assert property (trk_accept |-> pad_req_ready_i && req_pad_req_o == trk_pad_req_i);

  a_seq_passes :
  assert property (seq_accept |-> pad_req_ready_i && req_pad_req_o == seq_pad_req_i);

  // Turns alternate while both ask
  a_turns :
  assert property (trk_pad_valid_i && seq_pad_valid_i && pad_req_ready_i && any_accept_q
      |-> seq_accept != last_seq_q);

  // Slot ranges
  a_trk_slot_range :
  assert property (trk_pad_valid_i |-> trk_pad_req_i.dest.slot < SEQ_SLOT_FIRST);

  a_seq_slot_range :
  assert property (seq_pad_valid_i
      |-> seq_pad_req_i.dest.slot >= SEQ_SLOT_FIRST && seq_pad_req_i.dest.slot <= SEQ_SLOT_LAST);

  c_both_ask :
  cover property (trk_pad_valid_i && seq_pad_valid_i && pad_req_ready_i);

endmodule
