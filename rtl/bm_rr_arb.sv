// Round-robin arbiter; the pointer moves past the winner when its grant is taken
module bm_rr_arb #(
    parameter  int unsigned NUM_REQS = 4,
    localparam int unsigned INDEX_W  = (NUM_REQS > 1) ? $clog2(NUM_REQS) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [NUM_REQS-1:0] req_i,
    input  logic                advance_i,
    output logic [NUM_REQS-1:0] grant_o,
    output logic [ INDEX_W-1:0] grant_index_o,
    output logic                grant_valid_o
);

  logic [INDEX_W-1:0] pointer_q;
  logic [NUM_REQS-1:0] upper_mask;
  logic [NUM_REQS-1:0] upper_req;
  logic [INDEX_W-1:0] upper_index;
  logic upper_found;
  logic [INDEX_W-1:0] any_index;

  // Requests at or above the pointer win first
  assign upper_mask = {NUM_REQS{1'b1}} << pointer_q;

  assign upper_req  = req_i & upper_mask;

  always_comb begin
    upper_found = 1'b0;
    upper_index = '0;
    for (int i = NUM_REQS - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        upper_found = 1'b1;
        upper_index = INDEX_W'(i);
      end
    end
  end

  always_comb begin
    any_index = '0;
    for (int i = NUM_REQS - 1; i >= 0; i--) begin
      if (req_i[i]) begin
        any_index = INDEX_W'(i);
      end
    end
  end

  assign grant_valid_o = |req_i;
  assign grant_index_o = upper_found ? upper_index : any_index;

  for (genvar i = 0; i < NUM_REQS; i++) begin : g_grant
    assign grant_o[i] = grant_valid_o && (grant_index_o == INDEX_W'(i));
  end

  // Pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (advance_i && grant_valid_o) begin
      pointer_q <= (grant_index_o == INDEX_W'(NUM_REQS - 1)) ? '0 : grant_index_o + 1'b1;
    end
  end

endmodule
