// Upstream R channel of the read trackers. One burst at a time streams from the read and pad
// buffers through a two-stage pipe (buffer read, then ciphertext xor pad into the output
// register), and pass-through beats go straight from the memory port into the output register
// in the gaps. A protected read whose last downstream beat arrives while it is armed reads its
// first beat in that very cycle, before its tag result, and is dropped again if the result does
// not follow in the next cycle. Other bursts give way while an armed line is arriving, but only
// for a bounded number of free cycles, and an armed read that lost its early start goes ahead of
// them.
module bm_trk_rresp
  import bm_pkg::*;
  import bm_trk_pkg::*;
#(
    parameter int unsigned NUM_READ_TRACKERS = 32
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               wipe_valid_i,
    input  logic       [       WIPE_ROW_W-1:0] wipe_row_i,
    // tracker view
    input  logic       [NUM_READ_TRACKERS-1:0] ready_i,
    input  logic       [NUM_READ_TRACKERS-1:0] armed_i,
    input  logic       [NUM_READ_TRACKERS-1:0] late_i,
    input  logic       [NUM_READ_TRACKERS-1:0] zero_i,
    input  axi_resp_e                          resp_i            [NUM_READ_TRACKERS],
    input  logic       [NUM_READ_TRACKERS-1:0] result_done_i,
    input  logic       [NUM_READ_TRACKERS-1:0] match_i,
    input  logic       [           S_ID_W-1:0] id_i              [NUM_READ_TRACKERS],
    input  logic       [    LINE_OFFSET_W-1:0] offset_i          [NUM_READ_TRACKERS],
    input  logic       [        AXI_LEN_W-1:0] len_i             [NUM_READ_TRACKERS],
    input  logic       [       AXI_SIZE_W-1:0] size_i            [NUM_READ_TRACKERS],
    input  axi_burst_e                         burst_i           [NUM_READ_TRACKERS],
    // downstream beats, pads and tag results
    input  logic                               mem_data_r_valid_i,
    input  dn_r_t                              mem_data_r_i,
    output logic                               pass_rready_o,
    input  logic                               pad_valid_i,
    input  pad_rsp_t                           pad_rsp_i,
    input  logic                               mac_result_valid_i,
    input  chk_slot_t                          mac_result_slot_i,
    input  logic                               mac_result_match_i,
    // burst events
    output logic                               start_valid_o,
    output logic       [      READ_SLOT_W-1:0] start_slot_o,
    output logic                               cancel_valid_o,
    output logic       [      READ_SLOT_W-1:0] cancel_slot_o,
    output logic                               done_valid_o,
    output logic       [      READ_SLOT_W-1:0] done_slot_o,
    output logic                               idle_o,
    // upstream R
    output logic                               s_axi_rvalid_o,
    input  logic                               s_axi_rready_i,
    output logic       [           S_ID_W-1:0] s_axi_rid_o,
    output logic       [       AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic       [                  1:0] s_axi_rresp_o,
    output logic                               s_axi_rlast_o
);

  localparam int unsigned N = NUM_READ_TRACKERS;
  localparam int unsigned INDEX_W = $clog2(N);
  localparam int unsigned BUF_DEPTH = N * BEATS_PER_LINE;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_LINE - 1);
  localparam int unsigned LOST_LIMIT = 64;
  localparam int unsigned LOST_COUNT_W = $clog2(LOST_LIMIT + 1);

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    axi_resp_e resp;
    logic last;
  } rbeat_t;

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    axi_resp_e resp;
    logic last;
  } rbeat_head_t;

  function automatic logic [LINE_OFFSET_W-1:0] next_offset(
      logic [LINE_OFFSET_W-1:0] offset, logic [AXI_SIZE_W-1:0] size, axi_burst_e burst,
      logic [LINE_OFFSET_W-1:0] wrap_mask);
    logic [LINE_OFFSET_W-1:0] step;
    logic [LINE_OFFSET_W-1:0] aligned;
    step = LINE_OFFSET_W'(7'd1 << size);
    aligned = offset & ~(step - 1'b1);
    case (burst)
      AXI_BURST_INCR: return aligned + step;
      AXI_BURST_WRAP: return (offset & ~wrap_mask) | ((offset + step) & wrap_mask);
      default: return offset;
    endcase
  endfunction

  function automatic logic [LINE_OFFSET_W-1:0] wrap_mask_of(logic [AXI_LEN_W-1:0] len,
                                                            logic [AXI_SIZE_W-1:0] size);
    return LINE_OFFSET_W'(burst_bytes(len, size) - 13'd1);
  endfunction

  // Read and pad buffers, one line per tracker

  logic buf_read;
  logic [BUF_ADDR_W-1:0] buf_read_addr;
  logic [AXI_DATA_W-1:0] data_rdata;
  logic [AXI_DATA_W-1:0] pad_rdata;
  logic data_write;
  logic pad_write;

  // Old-line reads of partial writes share the R channel under check slots 32 and up, and their
  // low slot bits would land on a read tracker's rows.
  assign data_write = mem_data_r_valid_i && !mem_data_r_i.pass
      && (mem_data_r_i.slot < CHK_SLOT_W'(N));
  assign pad_write = pad_valid_i;

  // A wipe writes zeros over both buffers. It runs only while no request is in flight, so it
  // meets no other write.
  logic wipe_write;
  logic [BUF_ADDR_W-1:0] wipe_addr;
  logic data_buf_write;
  logic [BUF_ADDR_W-1:0] data_buf_addr;
  logic [AXI_DATA_W-1:0] data_buf_wdata;
  logic pad_buf_write;
  logic [BUF_ADDR_W-1:0] pad_buf_addr;
  logic [AXI_DATA_W-1:0] pad_buf_wdata;

  if (BUF_DEPTH < 2 ** WIPE_ROW_W) begin : g_wipe_part
    assign wipe_write = wipe_valid_i && (wipe_row_i < WIPE_ROW_W'(BUF_DEPTH));
  end else begin : g_wipe_all
    assign wipe_write = wipe_valid_i;
  end
  assign wipe_addr = BUF_ADDR_W'(wipe_row_i);
  assign data_buf_write = data_write || wipe_write;
  assign data_buf_addr = wipe_valid_i ? wipe_addr : {mem_data_r_i.slot[INDEX_W-1:0], mem_data_r_i.beat};
  assign data_buf_wdata = wipe_valid_i ? '0 : mem_data_r_i.data;
  assign pad_buf_write = pad_write || wipe_write;
  assign pad_buf_addr = wipe_valid_i ? wipe_addr : {pad_rsp_i.dest.slot[INDEX_W-1:0], pad_rsp_i.dest.beat};
  assign pad_buf_wdata = wipe_valid_i ? '0 : pad_rsp_i.pad;

  bm_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_data_buf (
      .clk_i         (clk_i),
      .read_enable_i (buf_read),
      .read_addr_i   (buf_read_addr),
      .rdata_o       (data_rdata),
      .write_enable_i(data_buf_write),
      .write_addr_i  (data_buf_addr),
      .wdata_i       (data_buf_wdata)
  );

  bm_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_pad_buf (
      .clk_i         (clk_i),
      .read_enable_i (buf_read),
      .read_addr_i   (buf_read_addr),
      .rdata_o       (pad_rdata),
      .write_enable_i(pad_buf_write),
      .write_addr_i  (pad_buf_addr),
      .wdata_i       (pad_buf_wdata)
  );

  // Output register with a skid entry behind it

  logic out_valid_q;
  rbeat_head_t out_head_q;
  logic [AXI_DATA_W-1:0] out_data_q;
  logic skid_valid_q;
  rbeat_t skid_q;
  logic out_in_ready;
  logic out_in_valid;
  rbeat_t out_in;
  logic out_fire;

  assign out_in_ready = !skid_valid_q;
  assign out_fire = out_valid_q && s_axi_rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_fire || (!out_valid_q && (skid_valid_q || out_in_valid))) begin
        out_valid_q <= skid_valid_q || out_in_valid;
      end
      if (skid_valid_q) begin
        if (out_fire) skid_valid_q <= 1'b0;
      end else if (out_in_valid && out_valid_q && !out_fire) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // ID, response and last flag are reset, so the upstream R outputs are known from the first
  // cycle even while RVALID is low. The data is not.
  logic out_load_skid;
  logic out_load_in;

  assign out_load_skid = skid_valid_q && out_fire;
  assign out_load_in   = !skid_valid_q && out_in_valid && (!out_valid_q || out_fire);

  rbeat_t out_next;

  assign out_next = out_load_skid ? skid_q : out_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_head_q <= '0;
    end else if (out_load_skid || out_load_in) begin
      out_head_q <= '{id: out_next.id, resp: out_next.resp, last: out_next.last};
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load_skid || out_load_in) begin
      out_data_q <= out_next.data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!skid_valid_q && out_in_valid && out_valid_q && !out_fire) begin
      skid_q <= out_in;
    end
  end

  assign s_axi_rvalid_o = out_valid_q;
  assign s_axi_rid_o = out_head_q.id;
  assign s_axi_rdata_o = out_data_q;
  assign s_axi_rresp_o = out_head_q.resp;
  assign s_axi_rlast_o = out_head_q.last;

  // Stage 1: buffer words in, beat out

  logic s1_valid_q;
  logic [READ_SLOT_W-1:0] s1_slot_q;
  logic [S_ID_W-1:0] s1_id_q;
  logic s1_zero_q;
  axi_resp_e s1_resp_q;
  logic s1_last_q;
  logic s1_spec_q;
  logic s1_bypass_q;
  logic [AXI_DATA_W-1:0] bypass_q;
  logic s1_live;
  logic s1_spec_ok;
  logic s1_spec_match;
  logic s1_cancel;
  logic s1_commit;
  logic s1_take;
  logic [AXI_DATA_W-1:0] s1_cipher;
  logic s1_zero;
  axi_resp_e s1_resp;

  assign s1_live = mac_result_valid_i && (mac_result_slot_i == CHK_SLOT_W'(s1_slot_q));
  assign s1_spec_ok = s1_live || result_done_i[s1_slot_q[INDEX_W-1:0]];
  assign s1_spec_match = s1_live ? mac_result_match_i : match_i[s1_slot_q[INDEX_W-1:0]];
  assign s1_cancel = s1_valid_q && s1_spec_q && !s1_spec_ok;
  assign s1_commit = s1_valid_q && !s1_cancel && out_in_ready;

  // S1 can take the next beat when it is empty or its beat leaves in this cycle
  assign s1_take = !s1_valid_q || s1_commit || s1_cancel;

  assign s1_cipher = s1_bypass_q ? bypass_q : data_rdata;
  assign s1_zero = s1_spec_q ? !s1_spec_match : s1_zero_q;
  assign s1_resp = s1_spec_q ? (s1_spec_match ? AXI_RESP_OKAY : AXI_RESP_SLVERR) : s1_resp_q;

  // Stream of the current burst

  logic stream_active_q;
  logic [READ_SLOT_W-1:0] stream_slot_q;
  logic [S_ID_W-1:0] stream_id_q;
  logic [AXI_LEN_W-1:0] stream_count_q;
  logic [AXI_LEN_W-1:0] stream_len_q;
  logic [LINE_OFFSET_W-1:0] stream_offset_q;
  logic [AXI_SIZE_W-1:0] stream_size_q;
  axi_burst_e stream_burst_q;
  logic [LINE_OFFSET_W-1:0] stream_wrap_mask_q;
  logic stream_zero_q;
  axi_resp_e stream_resp_q;
  logic stream_spec_q;

  logic pass_active_q;
  logic pass_fire;

  logic spec_slot_armed;
  logic spec_go;
  logic late_go;
  logic [INDEX_W-1:0] late_index;
  logic late_fits;
  logic displaced_valid;
  logic [INDEX_W-1:0] displaced_index;
  logic [N-1:0] displaced_grant;
  logic displaced_go;
  logic normal_valid;
  logic [INDEX_W-1:0] normal_index;
  logic [N-1:0] normal_grant;
  logic normal_go;
  logic first_go;
  logic first_spec;
  logic [INDEX_W-1:0] first_index;
  logic next_go;
  logic next_zero;
  axi_resp_e next_resp;
  logic issue;
  logic issue_zero;
  axi_resp_e issue_resp;
  logic issue_last;
  logic [BEAT_W-1:0] issue_beat;
  logic [READ_SLOT_W-1:0] issue_slot;
  logic [S_ID_W-1:0] issue_id;

  // Armed line arriving from memory

  logic line_beat;
  logic armed_lead;
  logic arriving_q;
  logic [BEAT_W-1:0] arriving_beat_q;
  logic arriving;
  logic [BEAT_W-1:0] arriving_beat;
  logic [BEAT_W-1:0] beats_to_come;

  assign spec_slot_armed = armed_i[mem_data_r_i.slot[INDEX_W-1:0]];
  assign line_beat = mem_data_r_valid_i && !mem_data_r_i.pass
      && (mem_data_r_i.slot < CHK_SLOT_W'(N));
  assign armed_lead = line_beat && spec_slot_armed && !mem_data_r_i.last;

  // Memory never interleaves bursts, so the next last beat of a read line closes the line that
  // set the flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arriving_q <= 1'b0;
      arriving_beat_q <= '0;
    end else if (line_beat) begin
      arriving_q <= armed_lead || (arriving_q && !mem_data_r_i.last);
      arriving_beat_q <= mem_data_r_i.beat;
    end
  end

  assign arriving = (armed_lead || arriving_q) && !(line_beat && mem_data_r_i.last);
  assign arriving_beat = line_beat ? mem_data_r_i.beat : arriving_beat_q;
  assign beats_to_come = LAST_BEAT - arriving_beat;

  // Burst start

  logic path_free;
  logic wait_valid;
  logic wait_go;
  logic wait_overdue;
  logic wait_lost;
  logic normal_fits;
  logic normal_hold;
  logic [LOST_COUNT_W-1:0] lost_count_q;
  logic normal_turn_q;
  logic overdue_normal;
  logic [N-1:0] displaced_q;
  logic [N-1:0] normal_req;
  logic [N-1:0] displaced_req;

  assign path_free = !stream_active_q && !pass_active_q && s1_take && !pass_fire;

  // The spec read starts in the cycle of the last downstream beat. Beat 3 is written to the
  // buffer in that same cycle, so a burst that starts on beat 3 takes it from a bypass register.
  assign spec_go = path_free && mem_data_r_valid_i && !mem_data_r_i.pass && mem_data_r_i.last
      && (mem_data_r_i.resp == AXI_RESP_OKAY) && (mem_data_r_i.slot < CHK_SLOT_W'(N))
      && spec_slot_armed && !wait_overdue;

  // An armed read that found the stream busy at its last beat is displaced. It goes ahead of the
  // other waiting reads and does not give way to arriving lines, because it is a counter hit
  // whose latency is already running.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      displaced_q <= '0;
    end else begin
      for (int s = 0; s < N; s++) begin
        if (first_go && (first_index == INDEX_W'(s))) begin
          displaced_q[s] <= 1'b0;
        end else if ((line_beat && mem_data_r_i.last && spec_slot_armed && !spec_go
                      && (mem_data_r_i.slot[INDEX_W-1:0] == INDEX_W'(s)))
                     || (s1_cancel && (s1_slot_q[INDEX_W-1:0] == INDEX_W'(s)))) begin
          displaced_q[s] <= 1'b1;
        end
      end
    end
  end

  assign displaced_req = ready_i & displaced_q;
  assign normal_req = ready_i & ~displaced_q;

  // Late start in the cycle the tag result arrives, one cycle before the read would show up as
  // ready. This lets a displaced read end its burst in time for the next armed line at the usual
  // spacing of one free cycle per line.
  assign late_index = mac_result_slot_i[INDEX_W-1:0];
  assign late_fits = len_i[late_index] < AXI_LEN_W'(beats_to_come);
  assign late_go = path_free && mac_result_valid_i && (mac_result_slot_i < CHK_SLOT_W'(N))
      && late_i[late_index] && !spec_go && !wait_overdue
      && (displaced_q[late_index] || !arriving || late_fits);

  bm_rr_arb #(
      .NUM_REQS(N)
  ) u_displaced_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (displaced_req),
      .advance_i    (displaced_go),
      .grant_o      (displaced_grant),
      .grant_index_o(displaced_index),
      .grant_valid_o(displaced_valid)
  );

  bm_rr_arb #(
      .NUM_REQS(N)
  ) u_burst_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (normal_req),
      .advance_i    (normal_go),
      .grant_o      (normal_grant),
      .grant_index_o(normal_index),
      .grant_valid_o(normal_valid)
  );

  // A normal burst holds the stream for len + 1 cycles, and the last beat of an arriving armed
  // line is at least beats_to_come cycles away. We start a normal burst only if it ends before
  // that beat, so that the armed read still finds the stream free for its early start.
  assign normal_fits = len_i[normal_index] < AXI_LEN_W'(beats_to_come);
  assign normal_hold = arriving && !normal_fits;

  // A train of armed lines leaves about one free cycle per line, which no four-beat burst fits
  // in, and a train with no gap leaves none. Once the waiting reads have lost LOST_LIMIT free
  // cycles, one of them goes first. The limit is high on purpose, because every overdue start
  // costs an armed read its early start, and a counter hit has no cycle to spare. Overdue starts
  // alternate between displaced and normal reads, so that neither group keeps the other out.
  assign wait_valid = displaced_valid || normal_valid;
  assign wait_overdue = wait_valid && (lost_count_q == LOST_COUNT_W'(LOST_LIMIT));
  assign overdue_normal = wait_overdue && normal_valid && (normal_turn_q || !displaced_valid);

  assign displaced_go = path_free && displaced_valid && !overdue_normal && !spec_go && !late_go;
  assign normal_go = path_free && normal_valid
      && (overdue_normal || !displaced_valid && !spec_go && !late_go && !normal_hold);

  assign wait_go = displaced_go || normal_go;
  assign wait_lost = path_free && wait_valid && !wait_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_count_q  <= '0;
      normal_turn_q <= 1'b0;
    end else begin
      if (wait_go || wait_lost) begin
        lost_count_q <= wait_go ? '0 : lost_count_q + 1'b1;
      end
      if (path_free && wait_overdue) begin
        normal_turn_q <= !overdue_normal;
      end
    end
  end

  assign first_go   = spec_go || late_go || displaced_go || normal_go;
  assign first_spec = spec_go || late_go;

  always_comb begin
    if (spec_go) first_index = mem_data_r_i.slot[INDEX_W-1:0];
    else if (late_go) first_index = late_index;
    else if (displaced_go) first_index = displaced_index;
    else first_index = normal_index;
  end

  // A spec burst continues only once its first beat has its result
  assign next_go = stream_active_q && s1_take
      && (!stream_spec_q || s1_commit && (stream_count_q != stream_len_q + 1'b1));
  assign next_zero = stream_spec_q ? !s1_spec_match : stream_zero_q;
  assign next_resp = stream_spec_q ? (s1_spec_match ? AXI_RESP_OKAY : AXI_RESP_SLVERR)
                                   : stream_resp_q;

  assign issue = first_go || next_go;

  always_comb begin
    if (first_go) begin
      issue_slot = READ_SLOT_W'(first_index);
      issue_id   = id_i[first_index];
      issue_beat = offset_i[first_index][LINE_OFFSET_W-1-:BEAT_W];
      issue_zero = first_spec ? 1'b0 : zero_i[first_index];
      issue_resp = first_spec ? AXI_RESP_OKAY : resp_i[first_index];
      issue_last = len_i[first_index] == '0;
    end else begin
      issue_slot = stream_slot_q;
      issue_id   = stream_id_q;
      issue_beat = stream_offset_q[LINE_OFFSET_W-1-:BEAT_W];
      issue_zero = next_zero;
      issue_resp = next_resp;
      issue_last = stream_count_q == stream_len_q;
    end
  end

  assign buf_read = issue && !issue_zero;
  assign buf_read_addr = {issue_slot[INDEX_W-1:0], issue_beat};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      stream_spec_q   <= 1'b0;
    end else if (first_go) begin
      stream_active_q <= first_spec || (len_i[first_index] != '0);
      stream_spec_q   <= first_spec;
    end else if (stream_active_q) begin
      if (s1_cancel && stream_spec_q) begin
        stream_active_q <= 1'b0;
        stream_spec_q   <= 1'b0;
      end else if (stream_spec_q && s1_commit) begin
        stream_spec_q   <= 1'b0;
        stream_active_q <= next_go && !issue_last;
      end else if (next_go && issue_last) begin
        stream_active_q <= 1'b0;
      end
    end
  end

  // The spec burst counts its first beat as issued, so the count runs one ahead until commit
  always_ff @(posedge clk_i) begin
    if (first_go) begin
      stream_slot_q <= READ_SLOT_W'(first_index);
      stream_id_q <= id_i[first_index];
      stream_count_q <= AXI_LEN_W'(1);
      stream_len_q <= len_i[first_index];
      stream_offset_q <= next_offset(
          offset_i[first_index],
          size_i[first_index],
          burst_i[first_index],
          wrap_mask_of(
              len_i[first_index], size_i[first_index])
      );
      stream_size_q <= size_i[first_index];
      stream_burst_q <= burst_i[first_index];
      stream_wrap_mask_q <= wrap_mask_of(len_i[first_index], size_i[first_index]);
      stream_zero_q <= issue_zero;
      stream_resp_q <= issue_resp;
    end else if (next_go) begin
      stream_count_q <= stream_count_q + 1'b1;
      stream_offset_q <= next_offset(
          stream_offset_q, stream_size_q, stream_burst_q, stream_wrap_mask_q
      );
      stream_zero_q <= next_zero;
      stream_resp_q <= next_resp;
    end else if (stream_spec_q && s1_commit) begin
      stream_zero_q <= next_zero;
      stream_resp_q <= next_resp;
    end
  end

  // Stage 1 registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_take && (s1_valid_q || issue)) begin
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_take && issue) begin
      s1_slot_q <= issue_slot;
      s1_id_q <= issue_id;
      s1_zero_q <= issue_zero;
      s1_resp_q <= issue_resp;
      s1_last_q <= issue_last;
      s1_spec_q <= first_spec;
      s1_bypass_q <= spec_go && (issue_beat == LAST_BEAT);
    end
  end

  always_ff @(posedge clk_i) begin
    if (spec_go && (issue_beat == LAST_BEAT)) begin
      bypass_q <= mem_data_r_i.data;
    end
  end

  // Pass-through beats take the output when no buffered burst runs or waits. A waiting burst
  // holds them off from the cycle after it shows, because slot readiness depends on the fail bit
  // and the memory port's AR, which arrive too late for the RREADY output.

  logic wait_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_seen_q <= 1'b0;
    end else if (wait_valid != wait_seen_q) begin
      wait_seen_q <= wait_valid;
    end
  end

  assign pass_rready_o = out_in_ready
      && (pass_active_q || !stream_active_q && !s1_valid_q && !wait_seen_q);
  assign pass_fire = mem_data_r_valid_i && mem_data_r_i.pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q <= 1'b0;
    end else if (pass_fire) begin
      pass_active_q <= !mem_data_r_i.last;
    end
  end

  always_comb begin
    out_in_valid = s1_commit || pass_fire;
    if (pass_fire) begin
      out_in.id   = id_i[mem_data_r_i.slot[INDEX_W-1:0]];
      out_in.data = mem_data_r_i.data;
      out_in.resp = mem_data_r_i.resp;
      out_in.last = mem_data_r_i.last;
    end else begin
      out_in.id   = s1_id_q;
      out_in.data = s1_zero ? '0 : s1_cipher ^ pad_rdata;
      out_in.resp = s1_resp;
      out_in.last = s1_last_q;
    end
  end

  // Burst events

  assign start_valid_o  = first_go;
  assign start_slot_o   = READ_SLOT_W'(first_index);
  assign cancel_valid_o = s1_cancel;
  assign cancel_slot_o  = s1_slot_q;

  always_comb begin
    done_valid_o = 1'b0;
    done_slot_o  = issue_slot;
    if (pass_fire && mem_data_r_i.last) begin
      done_valid_o = 1'b1;
      done_slot_o  = READ_SLOT_W'(mem_data_r_i.slot);
    end else if (s1_commit && s1_spec_q && s1_last_q) begin
      done_valid_o = 1'b1;
      done_slot_o  = s1_slot_q;
    end else if (issue && issue_last && !(first_go && first_spec)) begin
      done_valid_o = 1'b1;
    end
  end

  assign idle_o = !stream_active_q && !pass_active_q && !s1_valid_q && !out_valid_q
      && !skid_valid_q && !wait_seen_q;

  logic unused_rresp;
  assign unused_rresp = ^{normal_grant, displaced_grant, pad_rsp_i.dest.old_ctr};

endmodule
