// Two-flop synchronizer
module bm_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  logic [WIDTH-1:0] stage_q;
  logic [WIDTH-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= RESET_VALUE;
      data_q  <= RESET_VALUE;
    end else begin
      stage_q <= data_i;
      data_q  <= stage_q;
    end
  end

  assign data_o = data_q;

endmodule
