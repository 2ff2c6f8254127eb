// Sequencer pick checker
module bm_reenc_seq_pick_checker #(
    parameter int unsigned NUM_REQS = 4,
    parameter int unsigned INDEX_W  = 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                clear_i,
    input logic [NUM_REQS-1:0] want_i,
    input logic                take_i,
    input logic                valid_o,
    input logic [ INDEX_W-1:0] index_o,
    input logic                held_q
);

  // A choice is held only after it was offered and not taken
  a_hold_after_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> $past(valid_o && !take_i && !clear_i))
  else $error("pick holds a choice it did not offer");

  // The offered index always wants
  a_offer_wants :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> want_i[index_o])
  else $error("pick offers an index that does not want");

endmodule
