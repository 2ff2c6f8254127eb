// Counter manager assertions, bound into bm_ctr_mgr
module bm_ctr_mgr_checker
  import bm_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      trk_ctr_valid_i,
    input ctr_req_t  trk_ctr_req_i,
    input logic      ctr_trk_ready_o,
    input logic      ctr_trk_valid_o,
    input ctr_rsp_t  ctr_trk_rsp_o,
    input logic      ctr_cache_req_valid_o,
    input meta_req_t ctr_cache_req_o,
    input logic      cache_ctr_req_ready_i,
    input logic      cache_ctr_rsp_valid_i,
    input meta_rsp_t cache_ctr_rsp_i,
    input logic      ctr_ctrl_busy_o,
    input logic      cache_req_issue,
    input logic      eval_valid_q,
    input logic      respond_found,
    input logic      clock_enable
);

  localparam int unsigned NUM_SLOTS = 2 ** CHK_SLOT_W;
  localparam int unsigned PART_W = 2;
  localparam int unsigned TAG_ENTRIES = 2 ** (META_TAG_W - PART_W);
  localparam logic [PART_W-1:0] PART_MAJOR = 2'd0;
  localparam logic [PART_W-1:0] PART_WRITE = 2'd2;

  logic req_accept;
  logic cache_fire;
  logic [META_TAG_W-PART_W-1:0] cache_entry;
  logic [PART_W-1:0] cache_part;

  assign req_accept  = trk_ctr_valid_i && ctr_trk_ready_o;
  assign cache_fire  = ctr_cache_req_valid_o && cache_ctr_req_ready_i;
  assign cache_entry = ctr_cache_req_o.tag[META_TAG_W-1:PART_W];
  assign cache_part  = ctr_cache_req_o.tag[PART_W-1:0];

  default clocking @(posedge clk_i);
  endclocking

  // The assertions sample rst_ni synchronously while the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Requests waiting for their response, by slot
  logic [NUM_SLOTS-1:0] slot_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      if (ctr_trk_valid_o) begin
        slot_busy_q[ctr_trk_rsp_o.slot] <= 1'b0;
      end
      if (req_accept) begin
        slot_busy_q[trk_ctr_req_i.slot] <= 1'b1;
      end
    end
  end

  // Increments in flight on the cache port. Requests issue their first read in the order they
  // were accepted, which ties each table entry to its request.
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);

  ctr_req_t [ORDER_DEPTH-1:0] accepted_q;
  logic [ORDER_PTR_W-1:0] accepted_head_q;
  logic [ORDER_PTR_W-1:0] accepted_tail_q;
  logic [ORDER_PTR_W:0] accepted_count_q;
  logic [TAG_ENTRIES-1:0] incr_active_q;
  logic [TAG_ENTRIES-1:0][LINE_ADDR_W-1:0] incr_block_q;
  logic [TAG_ENTRIES-1:0][CHK_SLOT_W-1:0] incr_slot_q;
  logic [TAG_ENTRIES-1:0] incr_overlapped_q;
  logic [TAG_ENTRIES-1:0] read_overlaps;
  logic first_read_fire;
  logic write_fire;
  logic write_block_wrong;
  ctr_req_t front;

  assign front = accepted_q[accepted_head_q];
  assign first_read_fire = cache_fire && ctr_cache_req_o.op == META_OP_READ
      && cache_part == PART_MAJOR;

  assign write_fire = cache_fire && ctr_cache_req_o.op == META_OP_WRITE;

  // A read of the block by another entry inside an increment's window is only harmful if that
  // increment then writes, so the overlap is noted here and judged at the write.
  always_comb begin
    for (int e = 0; e < TAG_ENTRIES; e++) begin
      read_overlaps[e] = cache_fire && ctr_cache_req_o.op == META_OP_READ && incr_active_q[e]
          && incr_block_q[e] == ctr_cache_req_o.line_addr && e != int'(cache_entry);
    end
    write_block_wrong = !incr_active_q[cache_entry]
        || incr_block_q[cache_entry] != ctr_cache_req_o.line_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_head_q  <= '0;
      accepted_tail_q  <= '0;
      accepted_count_q <= '0;
    end else begin
      if (req_accept) begin
        accepted_q[accepted_tail_q] <= trk_ctr_req_i;
        accepted_tail_q <= accepted_tail_q + 1'b1;
      end
      if (first_read_fire) begin
        accepted_head_q <= accepted_head_q + 1'b1;
      end
      accepted_count_q <= accepted_count_q + (ORDER_PTR_W + 1)'(req_accept)
          - (ORDER_PTR_W + 1)'(first_read_fire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      incr_active_q <= '0;
      incr_overlapped_q <= '0;
    end else begin
      if (ctr_trk_valid_o) begin
        for (int e = 0; e < TAG_ENTRIES; e++) begin
          if (incr_active_q[e] && incr_slot_q[e] == ctr_trk_rsp_o.slot) begin
            incr_active_q[e] <= 1'b0;
          end
        end
      end
      incr_overlapped_q <= incr_overlapped_q | read_overlaps;
      if (write_fire) begin
        incr_active_q[cache_entry] <= 1'b0;
      end
      if (first_read_fire && front.op == CTR_OP_INCREMENT) begin
        incr_active_q[cache_entry] <= 1'b1;
        incr_overlapped_q[cache_entry] <= 1'b0;
        incr_block_q[cache_entry] <= ctr_cache_req_o.line_addr;
        incr_slot_q[cache_entry] <= front.slot;
      end
    end
  end

  // Increments whose write the cache has not answered yet, by entry
  logic [TAG_ENTRIES-1:0] write_open_q;
  logic [TAG_ENTRIES-1:0] write_failed_q;
  logic [TAG_ENTRIES-1:0][CHK_SLOT_W-1:0] write_slot_q;
  logic [META_TAG_W-PART_W-1:0] answer_entry;
  logic write_answer;
  logic [TAG_ENTRIES-1:0] rsp_open_write;
  logic [TAG_ENTRIES-1:0] rsp_failed_write;

  assign answer_entry = cache_ctr_rsp_i.tag[META_TAG_W-1:PART_W];
  assign write_answer = cache_ctr_rsp_valid_i && cache_ctr_rsp_i.tag[PART_W-1:0] == PART_WRITE;

  always_comb begin
    for (int e = 0; e < TAG_ENTRIES; e++) begin
      rsp_open_write[e]   = write_open_q[e] && write_slot_q[e] == ctr_trk_rsp_o.slot;
      rsp_failed_write[e] = write_failed_q[e] && write_slot_q[e] == ctr_trk_rsp_o.slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_open_q   <= '0;
      write_failed_q <= '0;
    end else begin
      if (ctr_trk_valid_o) begin
        write_failed_q <= write_failed_q & ~rsp_failed_write;
      end
      if (write_answer) begin
        write_open_q[answer_entry]   <= 1'b0;
        write_failed_q[answer_entry] <= cache_ctr_rsp_i.err;
      end
      if (write_fire) begin
        write_open_q[cache_entry]   <= 1'b1;
        write_failed_q[cache_entry] <= 1'b0;
        write_slot_q[cache_entry]   <= incr_slot_q[cache_entry];
      end
    end
  end

  a_increment_after_write_answer :
  assert property (ctr_trk_valid_o |-> rsp_open_write == '0);

  a_write_error_answered :
  assert property (ctr_trk_valid_o && rsp_failed_write != '0 |-> ctr_trk_rsp_o.err);

  // One response per request
  a_no_slot_reuse :
  assert property (req_accept
      |-> !slot_busy_q[trk_ctr_req_i.slot]
      || (ctr_trk_valid_o && ctr_trk_rsp_o.slot == trk_ctr_req_i.slot));

  a_rsp_has_request :
  assert property (ctr_trk_valid_o |-> slot_busy_q[ctr_trk_rsp_o.slot]);

  // Increments of one block never overlap
  a_no_read_inside_increment :
  assert property (write_fire |-> !incr_overlapped_q[cache_entry] && !read_overlaps[cache_entry]);

  a_read_has_request :
  assert property (first_read_fire |-> accepted_count_q != '0);

  a_accepted_bounded :
  assert property (accepted_count_q < (ORDER_PTR_W + 1)'(ORDER_DEPTH));

  a_write_to_own_block :
  assert property (write_fire |-> cache_part == PART_WRITE && !write_block_wrong);

  a_write_full_word :
  assert property (write_fire |-> ctr_cache_req_o.wmask == 2'b11);

  // MAC lines are only ever prefetched
  a_class_counter :
  assert property (ctr_cache_req_valid_o |-> ctr_cache_req_o.cls == META_CLASS_CTR
      || ctr_cache_req_o.op == META_OP_PREFETCH && ctr_cache_req_o.cls == META_CLASS_MAC);

  // Overflow leaves the counter at its limit
  a_overflow_unchanged :
  assert property (ctr_trk_valid_o && ctr_trk_rsp_o.overflow
      |-> ctr_trk_rsp_o.ctr.minor == '1 && ctr_trk_rsp_o.old_minor == '1);

  // Cache request handshake
  a_cache_req_stable :
  assert property (ctr_cache_req_valid_o && !cache_ctr_req_ready_i
      |=> ctr_cache_req_valid_o && $stable(
      ctr_cache_req_o
  ));

  a_busy_with_work :
  assert property (slot_busy_q != '0 |-> ctr_ctrl_busy_o);

  a_outputs_known :
  assert property (!$isunknown({ctr_trk_ready_o, ctr_trk_valid_o, ctr_cache_req_valid_o}));

  // Unit clock gate
  localparam int unsigned IDLE_CYCLES = 16;

  logic quiet;

  assign quiet = !trk_ctr_valid_i && !cache_ctr_rsp_valid_i && !cache_fire;

  a_gate_covers_intake :
  assert property (req_accept || cache_ctr_rsp_valid_i |-> clock_enable);

  a_gate_covers_cache_req :
  assert property (cache_req_issue || cache_fire |-> clock_enable);

  a_gate_covers_responses :
  assert property (eval_valid_q || respond_found || ctr_trk_valid_o |-> clock_enable);

  /* verilator lint_off TICKCOUNT */
  a_gate_closes_when_quiet :
  assert property (quiet [* IDLE_CYCLES] |-> !clock_enable);
  /* verilator lint_on TICKCOUNT */

  c_gate_closed_while_busy :
  cover property (!clock_enable && ctr_ctrl_busy_o);

  // Cover points
  c_overflow :
  cover property (ctr_trk_valid_o && ctr_trk_rsp_o.overflow);

  c_error :
  cover property (ctr_trk_valid_o && ctr_trk_rsp_o.err);

  c_write_error :
  cover property (write_answer && cache_ctr_rsp_i.err);

  c_prefetch :
  cover property (cache_fire && ctr_cache_req_o.op == META_OP_PREFETCH);

  c_out_of_order :
  cover property (ctr_trk_valid_o && slot_busy_q != '0 && $countones(slot_busy_q) > 1);

  logic unused_checker_inputs;
  assign unused_checker_inputs = ^{cache_ctr_rsp_i.rdata, front.line_addr};

endmodule
