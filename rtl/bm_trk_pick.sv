// Round-robin choice among trackers into one registered request
module bm_trk_pick #(
    parameter  int unsigned NUM_SLOTS     = 16,
    parameter  int unsigned WIDTH         = 8,
    // reset the payload register too, for a request that leaves the block
    parameter  bit          RESET_PAYLOAD = 1'b0,
    parameter  bit          LOAD_EMPTY    = 1'b0,
    localparam int unsigned SLOT_W        = $clog2(NUM_SLOTS)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            drop_i,
    input  logic [NUM_SLOTS-1:0]            req_i,
    input  logic [NUM_SLOTS-1:0][WIDTH-1:0] payload_i,
    output logic [NUM_SLOTS-1:0]            take_o,
    output logic                            out_valid_o,
    output logic [   SLOT_W-1:0]            out_slot_o,
    output logic [    WIDTH-1:0]            out_payload_o,
    input  logic                            out_ready_i
);

  logic [NUM_SLOTS-1:0] grant;
  logic [SLOT_W-1:0] grant_index;
  logic grant_valid;
  logic out_free;
  logic load;
  logic out_valid_q;
  logic [SLOT_W-1:0] out_slot_q;
  logic [WIDTH-1:0] out_payload_q;

  bm_rr_arb #(
      .NUM_REQS(NUM_SLOTS)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .advance_i    (load),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  // With LOAD_EMPTY the register is refilled only once it is empty, which takes the consumer's
  // ready off the take outputs at the price of a gap between two requests
  assign out_free = !out_valid_q || (out_ready_i && !LOAD_EMPTY);
  assign load = grant_valid && out_free && !drop_i;
  assign take_o = grant & {NUM_SLOTS{load}};

  // A dropped request is withdrawn, for a consumer that takes nothing more
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (load || (out_valid_q && (out_ready_i || drop_i))) begin
      out_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_slot_q <= grant_index;
    end
  end

  if (RESET_PAYLOAD) begin : g_payload_reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_payload_q <= '0;
      end else if (load) begin
        out_payload_q <= payload_i[grant_index];
      end
    end
  end else begin : g_payload
    always_ff @(posedge clk_i) begin
      if (load) begin
        out_payload_q <= payload_i[grant_index];
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_slot_o = out_slot_q;
  assign out_payload_o = out_payload_q;

endmodule
