// Round-robin share of the pad engine between the tracker and the sequencer, one block a turn
module bm_pad_share
  import bm_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     trk_pad_valid_i,
    input  pad_req_t trk_pad_req_i,
    output logic     pad_trk_ready_o,
    input  logic     seq_pad_valid_i,
    input  pad_req_t seq_pad_req_i,
    output logic     pad_seq_ready_o,
    output logic     req_pad_valid_o,
    output pad_req_t req_pad_req_o,
    input  logic     pad_req_ready_i
);

  logic prefer_seq_q;
  logic pick_seq;
  logic turn;

  // A source's ready looks only at the other source, never at its own valid.
  assign pick_seq = seq_pad_valid_i && (!trk_pad_valid_i || prefer_seq_q);
  assign req_pad_valid_o = trk_pad_valid_i || seq_pad_valid_i;
  assign req_pad_req_o = pick_seq ? seq_pad_req_i : trk_pad_req_i;
  assign pad_trk_ready_o = pad_req_ready_i && !(seq_pad_valid_i && prefer_seq_q);
  assign pad_seq_ready_o = pad_req_ready_i && !(trk_pad_valid_i && !prefer_seq_q);

  // Pointer, loaded only when it changes
  assign turn = req_pad_valid_o && pad_req_ready_i && (prefer_seq_q == pick_seq);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_seq_q <= 1'b0;
    end else if (turn) begin
      prefer_seq_q <= !pick_seq;
    end
  end

endmodule
