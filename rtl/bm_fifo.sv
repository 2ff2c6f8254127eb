// Flop FIFO whose output data and valid come straight from registers
module bm_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_valid_i,
    input  logic [  WIDTH-1:0] push_data_i,
    output logic               push_ready_o,
    output logic               pop_valid_o,
    output logic [  WIDTH-1:0] pop_data_o,
    input  logic               pop_ready_i,
    output logic [COUNT_W-1:0] count_o
);

  // The head entry lives in the output register and the others in a ring behind it, so a push
  // into an empty FIFO is visible on the output one cycle later.
  localparam int unsigned RING_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int unsigned RING_PTR_W = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1;

  logic push;
  logic pop;
  logic head_valid_q;
  logic [WIDTH-1:0] head_q;
  logic [COUNT_W-1:0] count_q;
  logic ring_empty;
  logic head_refill;
  logic head_from_ring;
  logic head_from_push;
  logic ring_push;
  logic [WIDTH-1:0] ring_data;

  assign push = push_valid_i && push_ready_o;
  assign pop = head_valid_q && pop_ready_i;

  assign ring_empty = (count_q == COUNT_W'(head_valid_q));
  assign head_refill = pop || !head_valid_q;
  assign head_from_ring = head_refill && !ring_empty;
  assign head_from_push = head_refill && ring_empty && push;
  assign ring_push = push && !head_from_push;

  // Occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push || pop) begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign push_ready_o = (count_q != COUNT_W'(DEPTH));
  assign count_o = count_q;

  // Head register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (pop || head_from_push) begin
      head_valid_q <= head_from_ring || head_from_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_from_ring) begin
      head_q <= ring_data;
    end else if (head_from_push) begin
      head_q <= push_data_i;
    end
  end

  assign pop_valid_o = head_valid_q;
  assign pop_data_o  = head_q;

  // Ring behind the head
  if (DEPTH > 1) begin : g_ring
    logic [RING_DEPTH-1:0][WIDTH-1:0] ring_q;
    logic [RING_PTR_W-1:0] write_ptr_q;
    logic [RING_PTR_W-1:0] read_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
      end else if (ring_push) begin
        write_ptr_q <= (write_ptr_q == RING_PTR_W'(RING_DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_ptr_q <= '0;
      end else if (head_from_ring) begin
        read_ptr_q <= (read_ptr_q == RING_PTR_W'(RING_DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
    end

    for (genvar i = 0; i < RING_DEPTH; i++) begin : g_entry
      always_ff @(posedge clk_i) begin
        if (ring_push && write_ptr_q == RING_PTR_W'(i)) begin
          ring_q[i] <= push_data_i;
        end
      end
    end

    assign ring_data = ring_q[read_ptr_q];
  end else begin : g_no_ring
    logic unused_ring_push;
    assign unused_ring_push = ring_push;
    assign ring_data = push_data_i;
  end

endmodule
