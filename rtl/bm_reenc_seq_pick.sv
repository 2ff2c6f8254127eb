// Round-robin pick among the sequencer's line slots that holds its choice until it is taken
module bm_reenc_seq_pick #(
    parameter  int unsigned NUM_REQS = 4,
    localparam int unsigned INDEX_W  = $clog2(NUM_REQS)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic [NUM_REQS-1:0] want_i,
    input  logic                take_i,
    output logic                valid_o,
    output logic [ INDEX_W-1:0] index_o
);

  logic held_q;
  logic [INDEX_W-1:0] held_index_q;
  logic [NUM_REQS-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic grant_valid;
  logic advance;

  bm_rr_arb #(
      .NUM_REQS(NUM_REQS)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (want_i),
      .advance_i    (advance),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  assign valid_o = held_q ? want_i[held_index_q] : grant_valid;
  assign index_o = held_q ? held_index_q : grant_index;
  assign advance = take_i && !held_q;

  // A held want only drops at its take or a clear, but a hold is released in any case so that the
  // pick can never stick on an empty request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (clear_i || valid_o || held_q) begin
      held_q <= !clear_i && valid_o && !take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i || valid_o || held_q) begin
      held_index_q <= index_o;
    end
  end

  logic unused_grant;
  assign unused_grant = ^grant;

endmodule
