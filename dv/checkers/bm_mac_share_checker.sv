// MAC share assertions, bound into bm_mac_share
module bm_mac_share_checker
  import bm_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 3,
    parameter int unsigned LINES_MAX   = 6
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    mac_ctrl_key_ready_i,
    input logic          [        NUM_SOURCES-1:0] source_valid,
    input logic          [        NUM_SOURCES-1:0] source_ready,
    input mac_gen_beat_t [        NUM_SOURCES-1:0] source_beat,
    input logic          [        NUM_SOURCES-1:0] source_rsp_valid,
    input logic                                    gen_mac_beat_valid_o,
    input mac_gen_beat_t                           gen_mac_beat_o,
    input logic                                    mac_gen_beat_ready_i,
    input logic                                    mac_gen_valid_i,
    input logic          [$clog2(LINES_MAX+1)-1:0] line_count,
    input logic                                    trk_mac_open_valid_i,
    input chk_slot_t                               trk_mac_open_slot_i,
    input logic                                    trk_mac_mask_valid_i,
    input mac_chk_req_t                            trk_mac_mask_i,
    input logic                                    mac_trk_mask_ready_o,
    input logic                                    trk_mac_tag_valid_i,
    input chk_slot_t                               trk_mac_tag_slot_i,
    input tag_t                                    trk_mac_tag_i,
    input logic                                    seq_mac_open_valid_i,
    input chk_slot_t                               seq_mac_open_slot_i,
    input logic                                    mac_seq_open_ready_o,
    input logic                                    seq_mac_mask_valid_i,
    input mac_chk_req_t                            seq_mac_mask_i,
    input logic                                    mac_seq_mask_ready_o,
    input logic                                    seq_mac_tag_valid_i,
    input chk_slot_t                               seq_mac_tag_slot_i,
    input tag_t                                    seq_mac_tag_i,
    input logic                                    mac_seq_tag_ready_o,
    input logic                                    chk_mac_open_valid_o,
    input chk_slot_t                               chk_mac_open_slot_o,
    input logic                                    chk_mac_mask_valid_o,
    input mac_chk_req_t                            chk_mac_mask_o,
    input logic                                    mac_chk_mask_ready_i,
    input logic                                    chk_mac_tag_valid_o,
    input chk_slot_t                               chk_mac_tag_slot_o,
    input tag_t                                    chk_mac_tag_o,
    input logic                                    clock_enable
);

  localparam int unsigned LINE_COUNT_W = $clog2(LINES_MAX + 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_LINE - 1);
  localparam int unsigned WAIT_W = 3;
  localparam chk_slot_t SEQ_SLOT_FIRST = chk_slot_t'(CHK_SLOT_REENC_BASE);
  localparam chk_slot_t SEQ_SLOT_LAST = chk_slot_t'(NUM_CHK_SLOTS - 1);

  default clocking @(posedge clk_i);
  endclocking

  // The assertions sample rst_ni synchronously while the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  logic [NUM_SOURCES-1:0] source_accept;
  logic engine_accept;
  logic line_done;

  assign source_accept = source_valid & source_ready;
  assign engine_accept = gen_mac_beat_valid_o && mac_gen_beat_ready_i;
  assign line_done = engine_accept && gen_mac_beat_o.beat == LAST_BEAT;

  // Generation beats pass unchanged, one source at a time
  a_gen_one_source :
  assert property ($onehot0(source_accept));

  a_gen_accept_matches :
  assert property (engine_accept |-> source_accept != '0);

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    logic [WAIT_W-1:0] waited_q;

    a_gen_beat_passes :
    assert property (source_accept[s] |-> engine_accept && gen_mac_beat_o == source_beat[s]);

    // A source that keeps asking waits for at most one line of each other source
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q <= '0;
      end else if (!source_valid[s] || source_accept[s]) begin
        waited_q <= '0;
      end else if (line_done) begin
        waited_q <= waited_q + WAIT_W'(1);
      end
    end

    a_gen_round_robin :
    assert property (waited_q <= WAIT_W'(NUM_SOURCES - 1));
  end

  // A line keeps the port from its first beat to its last
  logic locked_q;
  logic [NUM_SOURCES-1:0] owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      owner_q  <= '0;
    end else if (!mac_ctrl_key_ready_i) begin
      locked_q <= 1'b0;
    end else if (engine_accept) begin
      locked_q <= !line_done;
      owner_q  <= source_accept;
    end
  end

  a_gen_line_whole :
  assert property (locked_q && engine_accept |-> source_accept == owner_q);

  // Responses go to exactly one source, and only for a line in the engine
  a_rsp_one_source :
  assert property (mac_gen_valid_i |-> $onehot(source_rsp_valid));

  a_rsp_only_with_engine :
  assert property (!mac_gen_valid_i |-> source_rsp_valid == '0);

  a_rsp_has_line :
  assert property (mac_gen_valid_i |-> line_count != '0);

  a_line_queue_bound :
  assert property (line_count <= LINE_COUNT_W'(LINES_MAX));

  a_line_queue_no_overflow :
  assert property (line_done && !mac_gen_valid_i |-> line_count != LINE_COUNT_W'(LINES_MAX));

  // Opens and stored tags, tracker first
  a_trk_open_passes :
  assert property (trk_mac_open_valid_i
      |-> chk_mac_open_valid_o && chk_mac_open_slot_o == trk_mac_open_slot_i);

  a_seq_open_passes :
  assert property (seq_mac_open_valid_i && mac_seq_open_ready_o
      |-> chk_mac_open_valid_o && chk_mac_open_slot_o == seq_mac_open_slot_i);

  a_seq_open_waits_for_trk :
  assert property (seq_mac_open_valid_i && !mac_seq_open_ready_o |-> trk_mac_open_valid_i);

  a_open_from_source :
  assert property (chk_mac_open_valid_o |-> trk_mac_open_valid_i || seq_mac_open_valid_i);

  a_trk_tag_passes :
  assert property (trk_mac_tag_valid_i |-> chk_mac_tag_valid_o
      && chk_mac_tag_slot_o == trk_mac_tag_slot_i && chk_mac_tag_o == trk_mac_tag_i);

  a_seq_tag_passes :
  assert property (seq_mac_tag_valid_i && mac_seq_tag_ready_o |-> chk_mac_tag_valid_o
      && chk_mac_tag_slot_o == seq_mac_tag_slot_i && chk_mac_tag_o == seq_mac_tag_i);

  a_seq_tag_waits_for_trk :
  assert property (seq_mac_tag_valid_i && !mac_seq_tag_ready_o |-> trk_mac_tag_valid_i);

  // Slot ranges of the two check sources
  a_trk_open_range :
  assert property (trk_mac_open_valid_i |-> trk_mac_open_slot_i < SEQ_SLOT_FIRST);

  a_trk_tag_range :
  assert property (trk_mac_tag_valid_i |-> trk_mac_tag_slot_i < SEQ_SLOT_FIRST);

  a_trk_mask_range :
  assert property (trk_mac_mask_valid_i |-> trk_mac_mask_i.slot < SEQ_SLOT_FIRST);

  a_seq_open_range :
  assert property (seq_mac_open_valid_i
      |-> seq_mac_open_slot_i >= SEQ_SLOT_FIRST && seq_mac_open_slot_i <= SEQ_SLOT_LAST);

  a_seq_tag_range :
  assert property (seq_mac_tag_valid_i
      |-> seq_mac_tag_slot_i >= SEQ_SLOT_FIRST && seq_mac_tag_slot_i <= SEQ_SLOT_LAST);

  a_seq_mask_range :
  assert property (seq_mac_mask_valid_i
      |-> seq_mac_mask_i.slot >= SEQ_SLOT_FIRST && seq_mac_mask_i.slot <= SEQ_SLOT_LAST);

  // Mask requests: one winner a cycle, and turns alternate while both ask
  logic trk_mask_accept;
  logic seq_mask_accept;
  logic last_seq_q;
  logic any_accept_q;

  assign trk_mask_accept = trk_mac_mask_valid_i && mac_trk_mask_ready_o;
  assign seq_mask_accept = seq_mac_mask_valid_i && mac_seq_mask_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seq_q   <= 1'b0;
      any_accept_q <= 1'b0;
    end else if (trk_mask_accept || seq_mask_accept) begin
      last_seq_q   <= seq_mask_accept;
      any_accept_q <= 1'b1;
    end
  end

  a_mask_one_winner :
  assert property (!(trk_mask_accept && seq_mask_accept));

  a_mask_engine_accept :
  assert property (chk_mac_mask_valid_o && mac_chk_mask_ready_i
      |-> trk_mask_accept || seq_mask_accept);

  a_trk_mask_passes :
  assert property (trk_mask_accept
      |-> chk_mac_mask_valid_o && mac_chk_mask_ready_i && chk_mac_mask_o == trk_mac_mask_i);

  a_seq_mask_passes :
  assert property (seq_mask_accept
      |-> chk_mac_mask_valid_o && mac_chk_mask_ready_i && chk_mac_mask_o == seq_mac_mask_i);

  a_mask_turns :
  assert property (trk_mac_mask_valid_i && seq_mac_mask_valid_i && mac_chk_mask_ready_i
      && any_accept_q |-> seq_mask_accept != last_seq_q);

  // Unit clock gate
  logic quiet;

  assign quiet = source_valid == '0 && !mac_gen_valid_i && !trk_mac_mask_valid_i
      && !seq_mac_mask_valid_i;

  // Losing the key clears the lock and the line queue in the cycle it drops, so that cycle may
  // still load them.
  a_gate_closes_when_quiet :
  assert property (quiet ##1 (quiet && $stable(mac_ctrl_key_ready_i)) |-> !clock_enable);

  c_all_sources_waiting :
  cover property (source_valid == '1);

  c_open_collision :
  cover property (trk_mac_open_valid_i && seq_mac_open_valid_i);

  c_tag_collision :
  cover property (trk_mac_tag_valid_i && seq_mac_tag_valid_i);

  c_queue_full :
  cover property (line_count == LINE_COUNT_W'(LINES_MAX));

endmodule
