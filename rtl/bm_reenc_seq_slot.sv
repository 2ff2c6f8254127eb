// One line slot of the re-encryption sequencer.
// The slot holds a line's old minor, a set of progress flags and a 512-bit buffer. Old ciphertext,
// old pads and new pads are XORed into the buffer in whatever order they arrive, so once all are in
// it holds the new ciphertext and plaintext never exists. The slot asks the parent for each request
// it still needs and frees itself at its downstream B or once its fault has been reported.
module bm_reenc_seq_slot
  import bm_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    // allocation
    input  logic                             alloc_i,
    input  logic        [LINE_IN_PAGE_W-1:0] alloc_line_i,
    input  minor_t                           alloc_minor_i,
    input  logic                             alloc_fresh_i,
    output logic                             active_o,
    output logic        [LINE_IN_PAGE_W-1:0] line_o,
    output minor_t                           minor_o,
    // requests
    output logic                             open_want_o,
    input  logic                             open_take_i,
    output logic                             ar_want_o,
    input  logic                             ar_take_i,
    output logic                             mask_want_o,
    input  logic                             mask_take_i,
    output logic                             cache_want_o,
    output logic                             cache_write_o,
    input  logic                             cache_take_i,
    output logic                             tag_want_o,
    input  logic                             tag_take_i,
    output tag_t                             tag_o,
    output logic                             pad_want_o,
    output logic                             pad_old_o,
    output logic        [        BEAT_W-1:0] pad_block_o,
    input  logic                             pad_take_i,
    output logic                             gen_want_o,
    input  logic                             gen_sent_i,
    output logic                             aw_want_o,
    input  logic                             aw_take_i,
    output logic                             fault_want_o,
    output fault_type_e                      fault_type_o,
    input  logic                             fault_take_i,
    // responses, already decoded for this slot
    input  logic                             cache_rsp_valid_i,
    input  logic        [    AXI_DATA_W-1:0] cache_rsp_rdata_i,
    input  logic                             cache_rsp_err_i,
    input  logic                             pad_valid_i,
    input  logic        [        BEAT_W-1:0] pad_beat_i,
    input  block_t                           pad_i,
    input  logic                             r_valid_i,
    input  logic        [        BEAT_W-1:0] r_beat_i,
    input  block_t                           r_data_i,
    input  axi_resp_e                        r_resp_i,
    input  logic                             result_valid_i,
    input  logic                             result_match_i,
    input  logic                             gen_valid_i,
    input  tag_t                             gen_tag_i,
    input  logic                             b_valid_i,
    input  axi_resp_e                        b_resp_i,
    // line buffer and register enables
    output block_t      [BEATS_PER_LINE-1:0] buffer_o,
    output logic                             load_o
);

  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS_PER_LINE + 1);
  localparam int unsigned PAD_COUNT_W = $clog2(2 * BEATS_PER_LINE + 1);
  localparam logic [PAD_COUNT_W-1:0] PADS_ALL = PAD_COUNT_W'(2 * BEATS_PER_LINE);
  localparam logic [PAD_COUNT_W-1:0] PADS_NEW_ONLY = PAD_COUNT_W'(BEATS_PER_LINE);

  typedef struct packed {
    logic                    fresh;
    logic                    open;
    logic                    ar;
    logic                    mask;
    logic                    tag_read;
    logic                    tag_in;
    logic                    tag_err;
    logic                    tag_sent;
    logic [BEAT_COUNT_W-1:0] beats;
    logic                    r_err;
    logic                    result;
    logic                    match;
    logic [PAD_COUNT_W-1:0]  pads_asked;
    logic [PAD_COUNT_W-1:0]  pads_in;
    logic                    gen_sent;
    logic                    gen_in;
    logic                    tag_write;
    logic                    tag_write_in;
    logic                    tag_write_err;
    logic                    aw;
    logic                    b_in;
    logic                    b_err;
  } progress_t;

  logic active_q;
  logic [LINE_IN_PAGE_W-1:0] line_q;
  minor_t minor_q;
  progress_t progress_q;
  progress_t progress_d;
  logic active_d;
  tag_t tag_q;

  // Fetch outcome
  logic fetch_done;
  logic fetch_ok;
  logic fetch_fault;
  logic write_fault;
  logic b_fault;

  assign fetch_done = progress_q.fresh ? (progress_q.pads_in == PADS_NEW_ONLY)
      : (progress_q.tag_sent && progress_q.beats == BEAT_COUNT_W'(BEATS_PER_LINE)
         && progress_q.result && progress_q.pads_in == PADS_ALL);
  assign fetch_ok = progress_q.fresh
      || (progress_q.match && !progress_q.r_err && !progress_q.tag_err);

  assign fetch_fault = fetch_done && !fetch_ok;
  assign write_fault = progress_q.tag_write_in && progress_q.tag_write_err;
  assign b_fault = progress_q.b_in && progress_q.b_err;

  always_comb begin
    fault_type_o = FAULT_DATA_TAG;
    if (fetch_fault) begin
      if (progress_q.r_err) begin
        fault_type_o = FAULT_DATA_RESP;
      end else if (progress_q.tag_err) begin
        fault_type_o = FAULT_META_READ;
      end
    end else if (write_fault) begin
      fault_type_o = FAULT_META_READ;
    end else begin
      fault_type_o = FAULT_DATA_RESP;
    end
  end

  // Wants
  logic read_line;

  assign read_line = active_q && !progress_q.fresh;

  assign open_want_o = read_line && !progress_q.open;
  assign ar_want_o = read_line && progress_q.open && !progress_q.ar;
  assign mask_want_o = read_line && progress_q.open && !progress_q.mask;
  assign tag_want_o = read_line && progress_q.tag_in && !progress_q.tag_sent;
  assign pad_want_o = active_q && progress_q.pads_asked != PADS_ALL;
  assign pad_old_o = !progress_q.pads_asked[BEAT_W];
  assign pad_block_o = progress_q.pads_asked[BEAT_W-1:0];
  assign gen_want_o = active_q && fetch_done && fetch_ok && !progress_q.gen_sent;
  assign aw_want_o = active_q && progress_q.tag_write_in && !progress_q.tag_write_err
      && !progress_q.aw;
  assign fault_want_o = active_q && (fetch_fault || write_fault || b_fault);

  // The stored-tag read and the new-tag write share the cache channel. The write can only start
  // once the read is answered, so a response before the write is sent belongs to the read.
  logic cache_read_want;
  logic cache_write_want;

  assign cache_read_want = read_line && progress_q.open && !progress_q.tag_read;
  assign cache_write_want = active_q && progress_q.gen_in && !progress_q.tag_write;
  assign cache_want_o = cache_read_want || cache_write_want;
  assign cache_write_o = !cache_read_want;

  // Progress
  always_comb begin
    progress_d = progress_q;
    active_d   = active_q;

    if (alloc_i) begin
      progress_d = '0;
      progress_d.fresh = alloc_fresh_i;
      progress_d.pads_asked = alloc_fresh_i ? PADS_NEW_ONLY : '0;
      active_d = 1'b1;
    end else begin
      if (open_take_i) progress_d.open = 1'b1;
      if (ar_take_i) progress_d.ar = 1'b1;
      if (mask_take_i) progress_d.mask = 1'b1;
      if (tag_take_i) progress_d.tag_sent = 1'b1;
      if (pad_take_i) progress_d.pads_asked = progress_q.pads_asked + 1'b1;
      if (pad_valid_i) progress_d.pads_in = progress_q.pads_in + 1'b1;
      if (gen_sent_i) progress_d.gen_sent = 1'b1;
      if (aw_take_i) progress_d.aw = 1'b1;

      if (cache_take_i) begin
        if (cache_read_want) begin
          progress_d.tag_read = 1'b1;
        end else begin
          progress_d.tag_write = 1'b1;
        end
      end

      if (cache_rsp_valid_i) begin
        if (!progress_q.tag_write) begin
          progress_d.tag_in  = 1'b1;
          progress_d.tag_err = cache_rsp_err_i;
        end else begin
          progress_d.tag_write_in  = 1'b1;
          progress_d.tag_write_err = cache_rsp_err_i;
        end
      end

      if (r_valid_i) begin
        progress_d.beats = progress_q.beats + 1'b1;
        if (r_resp_i != AXI_RESP_OKAY) progress_d.r_err = 1'b1;
      end

      if (result_valid_i) begin
        progress_d.result = 1'b1;
        progress_d.match  = result_match_i;
      end

      if (gen_valid_i) progress_d.gen_in = 1'b1;

      if (b_valid_i) begin
        progress_d.b_in  = 1'b1;
        progress_d.b_err = (b_resp_i != AXI_RESP_OKAY);
        if (b_resp_i == AXI_RESP_OKAY) active_d = 1'b0;
      end

      if (fault_take_i) active_d = 1'b0;
    end

    if (clear_i) active_d = 1'b0;
  end

  logic progress_load;

  assign progress_load = alloc_i || clear_i || open_take_i || ar_take_i || mask_take_i
      || tag_take_i || pad_take_i || pad_valid_i || gen_sent_i || aw_take_i || cache_take_i
      || cache_rsp_valid_i || r_valid_i || result_valid_i || gen_valid_i || b_valid_i
      || fault_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      progress_q <= '0;
    end else if (progress_load) begin
      active_q   <= active_d;
      progress_q <= progress_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q  <= alloc_line_i;
      minor_q <= alloc_minor_i;
    end
  end

  // Stored tag, then new tag
  logic tag_load;
  tag_t stored_tag;

  assign stored_tag = line_q[0] ? cache_rsp_rdata_i[2*TAG_W-1:TAG_W] : cache_rsp_rdata_i[TAG_W-1:0];
  assign tag_load = (cache_rsp_valid_i && !progress_q.tag_write) || gen_valid_i;

  always_ff @(posedge clk_i) begin
    if (tag_load) begin
      if (gen_valid_i) begin
        tag_q <= gen_tag_i;
      end else begin
        tag_q <= cache_rsp_err_i ? '0 : stored_tag;
      end
    end
  end

  // Line buffer
  block_t [BEATS_PER_LINE-1:0] buffer_q;
  logic   [BEATS_PER_LINE-1:0] buffer_load;

  for (genvar b = 0; b < BEATS_PER_LINE; b++) begin : g_beat
    logic r_here;
    logic pad_here;

    assign r_here = r_valid_i && r_beat_i == BEAT_W'(b);
    assign pad_here = pad_valid_i && pad_beat_i == BEAT_W'(b);
    assign buffer_load[b] = alloc_i || r_here || pad_here;

    always_ff @(posedge clk_i) begin
      if (buffer_load[b]) begin
        buffer_q[b] <= (alloc_i ? '0 : buffer_q[b]) ^ (r_here ? r_data_i : '0)
            ^ (pad_here ? pad_i : '0);
      end
    end
  end

  assign active_o = active_q;
  assign line_o = line_q;
  assign minor_o = minor_q;
  assign tag_o = tag_q;
  assign buffer_o = buffer_q;
  assign load_o = progress_load || tag_load || (|buffer_load);

endmodule
