// Per-ID queues of slot numbers, kept as linked lists with one head and tail per ID
module bm_id_queue #(
    parameter int unsigned NUM_IDS = 64,
    parameter int unsigned NUM_SLOTS = 32,
    localparam int unsigned ID_W = $clog2(NUM_IDS),
    localparam int unsigned SLOT_W = $clog2(NUM_SLOTS)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [  ID_W-1:0] push_id_i,
    input  logic [SLOT_W-1:0] push_slot_i,
    input  logic              push_flag_i,
    input  logic [  ID_W-1:0] lookup_id_i,
    input  logic              pop_i,
    output logic              head_valid_o,
    output logic [SLOT_W-1:0] head_slot_o,
    output logic              head_flag_o
);

  logic [NUM_IDS-1:0] list_valid_q;
  logic [NUM_IDS-1:0][SLOT_W-1:0] head_q;
  logic [NUM_IDS-1:0][SLOT_W-1:0] tail_q;
  logic [NUM_IDS-1:0] head_flag_q;
  logic [NUM_SLOTS-1:0][SLOT_W-1:0] next_q;
  logic [NUM_SLOTS-1:0] flag_q;

  logic push_onto_list;
  logic [SLOT_W-1:0] push_tail;
  logic [SLOT_W-1:0] pop_head;
  logic [SLOT_W-1:0] pop_next;
  logic pop_last;

  // Head of the looked-up ID, which is also the one popped
  assign pop_head = head_q[lookup_id_i];
  assign pop_next = next_q[pop_head];
  assign pop_last = (pop_head == tail_q[lookup_id_i]);

  assign head_valid_o = list_valid_q[lookup_id_i];
  assign head_slot_o = pop_head;
  assign head_flag_o = head_flag_q[lookup_id_i];

  assign push_tail = tail_q[push_id_i];
  assign push_onto_list = push_i && list_valid_q[push_id_i];

  // Per-ID head and tail
  for (genvar i = 0; i < NUM_IDS; i++) begin : g_id
    logic push_here;
    logic pop_here;
    logic empty_after_pop;
    logic head_from_push;
    logic head_from_next;

    assign push_here = push_i && (push_id_i == ID_W'(i));
    assign pop_here = pop_i && (lookup_id_i == ID_W'(i));
    assign empty_after_pop = pop_here && pop_last;
    assign head_from_push = push_here && (!list_valid_q[i] || empty_after_pop);
    assign head_from_next = pop_here && !pop_last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        list_valid_q[i] <= 1'b0;
      end else if (push_here || pop_here) begin
        list_valid_q[i] <= push_here || !empty_after_pop;
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_from_push) begin
        head_q[i] <= push_slot_i;
        head_flag_q[i] <= push_flag_i;
      end else if (head_from_next) begin
        head_q[i] <= pop_next;
        head_flag_q[i] <= flag_q[pop_next];
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_here) begin
        tail_q[i] <= push_slot_i;
      end
    end
  end

  // Per-slot link and flag
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (push_onto_list && push_tail == SLOT_W'(s)) begin
        next_q[s] <= push_slot_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_i && push_slot_i == SLOT_W'(s)) begin
        flag_q[s] <= push_flag_i;
      end
    end
  end

endmodule
