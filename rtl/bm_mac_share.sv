// Front end of the MAC engine for its three generation sources and its two check sources.
// A generation line holds the port for its four beats, and lines take turns round robin. The
// engine answers lines in the order it took their last beats, so we queue the source of every
// line and steer each response back to it. On the check side the tracker's open and stored tag
// go first, and mask requests alternate between the tracker and the sequencer.
module bm_mac_share
  import bm_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          mac_ctrl_key_ready_i,
    // generation sources
    input  logic          trk_mac_gen_valid_i,
    input  mac_gen_beat_t trk_mac_gen_beat_i,
    output logic          mac_trk_gen_ready_o,
    output logic          mac_trk_gen_valid_o,
    output mac_gen_rsp_t  mac_trk_gen_rsp_o,
    input  logic          tree_mac_gen_valid_i,
    input  mac_gen_beat_t tree_mac_gen_beat_i,
    output logic          mac_tree_gen_ready_o,
    output logic          mac_tree_gen_valid_o,
    output mac_gen_rsp_t  mac_tree_gen_rsp_o,
    input  logic          seq_mac_gen_valid_i,
    input  mac_gen_beat_t seq_mac_gen_beat_i,
    output logic          mac_seq_gen_ready_o,
    output logic          mac_seq_gen_valid_o,
    output mac_gen_rsp_t  mac_seq_gen_rsp_o,
    // engine generation port
    output logic          gen_mac_beat_valid_o,
    output mac_gen_beat_t gen_mac_beat_o,
    input  logic          mac_gen_beat_ready_i,
    input  logic          mac_gen_valid_i,
    input  mac_gen_rsp_t  mac_gen_rsp_i,
    // check sources
    input  logic          trk_mac_open_valid_i,
    input  chk_slot_t     trk_mac_open_slot_i,
    input  logic          trk_mac_mask_valid_i,
    input  mac_chk_req_t  trk_mac_mask_i,
    output logic          mac_trk_mask_ready_o,
    input  logic          trk_mac_tag_valid_i,
    input  chk_slot_t     trk_mac_tag_slot_i,
    input  tag_t          trk_mac_tag_i,
    input  logic          seq_mac_open_valid_i,
    input  chk_slot_t     seq_mac_open_slot_i,
    output logic          mac_seq_open_ready_o,
    input  logic          seq_mac_mask_valid_i,
    input  mac_chk_req_t  seq_mac_mask_i,
    output logic          mac_seq_mask_ready_o,
    input  logic          seq_mac_tag_valid_i,
    input  chk_slot_t     seq_mac_tag_slot_i,
    input  tag_t          seq_mac_tag_i,
    output logic          mac_seq_tag_ready_o,
    // engine check port
    output logic          chk_mac_open_valid_o,
    output chk_slot_t     chk_mac_open_slot_o,
    output logic          chk_mac_mask_valid_o,
    output mac_chk_req_t  chk_mac_mask_o,
    input  logic          mac_chk_mask_ready_i,
    output logic          chk_mac_tag_valid_o,
    output chk_slot_t     chk_mac_tag_slot_o,
    output tag_t          chk_mac_tag_o
);

  localparam int unsigned NUM_SOURCES = 3;
  localparam int unsigned SOURCE_W = 2;
  localparam logic [SOURCE_W-1:0] SOURCE_TRK = SOURCE_W'(0);
  localparam logic [SOURCE_W-1:0] SOURCE_TREE = SOURCE_W'(1);
  localparam logic [SOURCE_W-1:0] SOURCE_SEQ = SOURCE_W'(2);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_LINE - 1);

  // The engine holds at most six lines from the intake of a last beat to the response: two ahead
  // of the mask cores, three in the cores and one in its response register.
  localparam int unsigned LINES_MAX = 6;
  localparam int unsigned LINE_PTR_W = $clog2(LINES_MAX);
  localparam int unsigned LINE_COUNT_W = $clog2(LINES_MAX + 1);

  logic clock_enable;
  logic clk_gated;

  // Distance of a source behind the round-robin pointer
  function automatic logic [SOURCE_W-1:0] rank_of(logic [SOURCE_W-1:0] source,
                                                  logic [SOURCE_W-1:0] pointer);
    return (source >= pointer) ? source - pointer : source + SOURCE_W'(NUM_SOURCES) - pointer;
  endfunction

  function automatic logic [LINE_PTR_W-1:0] next_line(logic [LINE_PTR_W-1:0] index);
    return (index == LINE_PTR_W'(LINES_MAX - 1)) ? '0 : index + LINE_PTR_W'(1);
  endfunction

  // Generation arbitration
  logic [NUM_SOURCES-1:0] gen_valid;
  mac_gen_beat_t [NUM_SOURCES-1:0] gen_beats;
  logic [NUM_SOURCES-1:0][SOURCE_W-1:0] gen_rank;
  logic [NUM_SOURCES-1:0] gen_clear;
  logic [NUM_SOURCES-1:0] gen_grant;
  logic [SOURCE_W-1:0] gen_grant_index;
  logic gen_accept;
  logic gen_line_done;
  logic gen_unlock;
  logic gen_locked_q;
  logic [SOURCE_W-1:0] gen_owner_q;
  logic [SOURCE_W-1:0] gen_pointer_q;

  assign gen_valid = {seq_mac_gen_valid_i, tree_mac_gen_valid_i, trk_mac_gen_valid_i};
  assign gen_beats = {seq_mac_gen_beat_i, tree_mac_gen_beat_i, trk_mac_gen_beat_i};

  // A source is clear when it would win if it asked, so its ready never depends on its own valid.
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      gen_rank[s] = rank_of(SOURCE_W'(s), gen_pointer_q);
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      gen_clear[s] = 1'b1;
      for (int r = 0; r < NUM_SOURCES; r++) begin
        if (r != s && gen_valid[r] && gen_rank[r] < gen_rank[s]) gen_clear[s] = 1'b0;
      end
      if (gen_locked_q) gen_clear[s] = (gen_owner_q == SOURCE_W'(s));
    end
  end

  assign gen_grant = gen_valid & gen_clear;

  always_comb begin
    gen_grant_index = '0;
    gen_mac_beat_o  = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      gen_grant_index |= SOURCE_W'(s) & {SOURCE_W{gen_grant[s]}};
      gen_mac_beat_o |= gen_beats[s] & {$bits(mac_gen_beat_t) {gen_grant[s]}};
    end
  end

  assign gen_mac_beat_valid_o = |gen_grant;
  assign gen_accept = gen_mac_beat_valid_o && mac_gen_beat_ready_i;
  assign gen_line_done = gen_accept && gen_mac_beat_o.beat == LAST_BEAT;

  assign mac_trk_gen_ready_o = mac_gen_beat_ready_i && gen_clear[SOURCE_TRK];
  assign mac_tree_gen_ready_o = mac_gen_beat_ready_i && gen_clear[SOURCE_TREE];
  assign mac_seq_gen_ready_o = mac_gen_beat_ready_i && gen_clear[SOURCE_SEQ];

  // Without a key the engine restarts its beat count, so a line cut short is dropped here too.
  assign gen_unlock = !mac_ctrl_key_ready_i && gen_locked_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_locked_q <= 1'b0;
    end else if (gen_unlock) begin
      gen_locked_q <= 1'b0;
    end else if (gen_accept) begin
      gen_locked_q <= !gen_line_done;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (!gen_unlock && gen_accept) begin
      gen_owner_q <= gen_grant_index;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_pointer_q <= '0;
    end else if (gen_line_done) begin
      gen_pointer_q <= (gen_grant_index == SOURCE_W'(NUM_SOURCES - 1)) ? '0
          : gen_grant_index + SOURCE_W'(1);
    end
  end

  // Source of every line in the engine
  logic [LINES_MAX-1:0][SOURCE_W-1:0] line_source_q;
  logic [LINE_PTR_W-1:0] line_write_q;
  logic [LINE_PTR_W-1:0] line_read_q;
  logic [LINE_COUNT_W-1:0] line_count_q;
  logic line_flush;
  logic [SOURCE_W-1:0] response_source;

  // The engine drops every line it holds while it has no key.
  assign line_flush = !mac_ctrl_key_ready_i && line_count_q != '0;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      line_count_q <= '0;
      line_write_q <= '0;
      line_read_q  <= '0;
    end else if (line_flush) begin
      line_count_q <= '0;
      line_write_q <= '0;
      line_read_q  <= '0;
    end else if (gen_line_done || mac_gen_valid_i) begin
      line_count_q <= line_count_q + LINE_COUNT_W'(gen_line_done) - LINE_COUNT_W'(mac_gen_valid_i);
      if (gen_line_done) line_write_q <= next_line(line_write_q);
      if (mac_gen_valid_i) line_read_q <= next_line(line_read_q);
    end
  end

  for (genvar i = 0; i < LINES_MAX; i++) begin : g_line
    always_ff @(posedge clk_gated) begin
      if (gen_line_done && line_write_q == LINE_PTR_W'(i)) begin
        line_source_q[i] <= gen_grant_index;
      end
    end
  end

  always_comb begin
    response_source = '0;
    for (int i = 0; i < LINES_MAX; i++) begin
      response_source |= line_source_q[i] & {SOURCE_W{line_read_q == LINE_PTR_W'(i)}};
    end
  end

  // Responses
  assign mac_trk_gen_valid_o = mac_gen_valid_i && response_source == SOURCE_TRK;
  assign mac_tree_gen_valid_o = mac_gen_valid_i && response_source == SOURCE_TREE;
  assign mac_seq_gen_valid_o = mac_gen_valid_i && response_source == SOURCE_SEQ;
  assign mac_trk_gen_rsp_o = mac_gen_rsp_i;
  assign mac_tree_gen_rsp_o = mac_gen_rsp_i;
  assign mac_seq_gen_rsp_o = mac_gen_rsp_i;

  // Check opens and stored tags, tracker first
  assign chk_mac_open_valid_o = trk_mac_open_valid_i || seq_mac_open_valid_i;
  assign chk_mac_open_slot_o = trk_mac_open_valid_i ? trk_mac_open_slot_i : seq_mac_open_slot_i;
  assign mac_seq_open_ready_o = !trk_mac_open_valid_i;

  assign chk_mac_tag_valid_o = trk_mac_tag_valid_i || seq_mac_tag_valid_i;
  assign chk_mac_tag_slot_o = trk_mac_tag_valid_i ? trk_mac_tag_slot_i : seq_mac_tag_slot_i;
  assign chk_mac_tag_o = trk_mac_tag_valid_i ? trk_mac_tag_i : seq_mac_tag_i;
  assign mac_seq_tag_ready_o = !trk_mac_tag_valid_i;

  // Mask requests, round robin. The pointer loads only when it changes.
  logic mask_prefer_seq_q;
  logic mask_pick_seq;
  logic mask_turn;

  assign mask_pick_seq = seq_mac_mask_valid_i && (!trk_mac_mask_valid_i || mask_prefer_seq_q);
  assign chk_mac_mask_valid_o = trk_mac_mask_valid_i || seq_mac_mask_valid_i;
  assign chk_mac_mask_o = mask_pick_seq ? seq_mac_mask_i : trk_mac_mask_i;
  assign mac_trk_mask_ready_o = mac_chk_mask_ready_i
      && !(seq_mac_mask_valid_i && mask_prefer_seq_q);
  assign mac_seq_mask_ready_o = mac_chk_mask_ready_i
      && !(trk_mac_mask_valid_i && !mask_prefer_seq_q);
  assign mask_turn = chk_mac_mask_valid_o && mac_chk_mask_ready_i
      && (mask_prefer_seq_q == mask_pick_seq);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_prefer_seq_q <= 1'b0;
    end else if (mask_turn) begin
      mask_prefer_seq_q <= !mask_pick_seq;
    end
  end

  // Unit clock gate
  assign clock_enable = gen_unlock || gen_accept || line_flush || mac_gen_valid_i || mask_turn;

  bm_clock_gate u_clock_gate (
      .clk_i        (clk_i),
      .enable_i     (clock_enable),
      .test_enable_i(1'b0),
      .clk_o        (clk_gated)
  );

endmodule
