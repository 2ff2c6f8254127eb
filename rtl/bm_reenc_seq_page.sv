// Page control of the re-encryption sequencer. It takes one overflowed page at a time from the
// tracker, blocks it, waits for the page to drain, reads its counter block, hands the 64 lines to
// the sequencer's slots in order and finally writes the counter block back under the new major.
// A bad counter read, a major that would wrap or a failed counter write ends in a page fault.
module bm_reenc_seq_page
  import bm_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_REENC_SLOTS
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic ctrl_zeroize_i,

    // tracker
    input  logic       trk_seq_ovf_valid_i,
    input  page_addr_t trk_seq_ovf_page_i,
    output logic       seq_trk_ovf_ready_o,
    input  logic       trk_seq_page_busy_i,
    output logic       seq_trk_block_valid_o,
    output page_addr_t seq_trk_block_page_o,

    // line slots and downstream writes
    input  logic   [         SLOTS-1:0] slot_active_i,
    input  logic                        write_idle_i,
    input  logic                        write_data_i,
    output logic                        alloc_valid_o,
    output logic   [ $clog2(SLOTS)-1:0] alloc_slot_o,
    output logic   [LINE_IN_PAGE_W-1:0] alloc_line_o,
    output minor_t                      alloc_minor_o,

    // page figures for the slot requests
    output logic       ovf_accept_o,
    output logic       live_o,
    output page_addr_t page_o,
    output major_t     major_o,
    output major_t     new_major_o,
    output line_addr_t ctr_line_o,
    output line_addr_t mac_line_o,

    // counter block requests and responses
    output logic                   cache_want_o,
    output meta_req_t              cache_req_o,
    input  logic                   cache_take_i,
    input  logic                   ctr_rsp_valid_i,
    input  logic      [BEAT_W-1:0] ctr_rsp_word_i,
    input  block_t                 ctr_rsp_rdata_i,
    input  logic                   ctr_rsp_err_i,

    // page faults and busy
    output logic        fault_want_o,
    output fault_type_e fault_type_o,
    output logic        busy_o
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned CTR_WORDS = BEATS_PER_LINE;
  localparam int unsigned WORD_COUNT_W = $clog2(CTR_WORDS + 1);
  localparam int unsigned LINE_COUNT_W = LINE_IN_PAGE_W + 1;
  localparam int unsigned DRAIN_WAIT = 3;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_WAIT + 1);

  typedef enum logic [2:0] {
    PAGE_IDLE      = 3'd0,
    PAGE_DRAIN     = 3'd1,
    PAGE_CTR_READ  = 3'd2,
    PAGE_LINES     = 3'd3,
    PAGE_CTR_WRITE = 3'd4,
    PAGE_FAULT     = 3'd5
  } page_state_e;

  function automatic minor_t minor_of(block_t [CTR_WORDS-1:0] words,
                                      logic [LINE_IN_PAGE_W-1:0] line);
    minor_t value;
    value = '0;
    for (int j = 0; j < LINES_PER_PAGE; j++) begin
      if (line == LINE_IN_PAGE_W'(j)) begin
        value = words[minor_word_of(LINE_IN_PAGE_W'(j))][minor_lsb_of(LINE_IN_PAGE_W'(j))+:MINOR_W];
      end
    end
    return value;
  endfunction

  page_state_e state_q;
  logic block_valid_q;
  page_addr_t page_q;

  // Overflow intake, closed in the first cycle after reset
  logic live_q;
  logic ovf_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else if (!live_q) begin
      live_q <= 1'b1;
    end
  end

  assign seq_trk_ovf_ready_o = live_q && (state_q == PAGE_IDLE) && !write_data_i && !ctrl_zeroize_i;
  assign ovf_accept = trk_seq_ovf_valid_i && seq_trk_ovf_ready_o;

  // Page addresses, built while the page drains
  logic [DRAIN_W-1:0] drain_count_q;
  line_addr_t offset_q;
  line_addr_t ctr_line_q;
  line_addr_t mac_line_q;
  logic drain_done;
  logic drain_counting;

  assign drain_counting = (state_q == PAGE_DRAIN) && (drain_count_q != DRAIN_W'(DRAIN_WAIT));
  assign drain_done = (state_q == PAGE_DRAIN) && (drain_count_q == DRAIN_W'(DRAIN_WAIT))
      && !trk_seq_page_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_count_q <= '0;
    end else if (ovf_accept || drain_counting) begin
      drain_count_q <= ovf_accept ? '0 : drain_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PAGE_DRAIN && drain_count_q == '0) begin
      offset_q <= region_line_offset(cfg_i, {page_q, LINE_IN_PAGE_W'(0)});
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PAGE_DRAIN && drain_count_q == DRAIN_W'(1)) begin
      ctr_line_q <= cfg_i.ctr_base_line + (offset_q >> LINE_IN_PAGE_W);
      mac_line_q <= cfg_i.mac_base_line + (offset_q >> $clog2(TAGS_PER_MAC_LINE));
    end
  end

  // Counter block read
  block_t [CTR_WORDS-1:0] ctr_word_q;
  logic [WORD_COUNT_W-1:0] ctr_sent_q;
  logic [CTR_WORDS-1:0] ctr_done_q;
  logic ctr_err_q;
  major_t major;
  major_t new_major_q;
  logic ctr_read_done;

  assign major = ctr_word_q[0][MAJOR_W-1:0];
  assign ctr_read_done = (state_q == PAGE_CTR_READ) && (&ctr_done_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_sent_q <= '0;
      ctr_done_q <= '0;
      ctr_err_q  <= 1'b0;
    end else if (drain_done || ctrl_zeroize_i) begin
      ctr_sent_q <= '0;
      ctr_done_q <= '0;
      ctr_err_q  <= 1'b0;
    end else if (state_q == PAGE_CTR_READ && (cache_take_i || ctr_rsp_valid_i)) begin
      ctr_sent_q <= ctr_sent_q + WORD_COUNT_W'(cache_take_i);
      if (ctr_rsp_valid_i) begin
        ctr_done_q[ctr_rsp_word_i] <= 1'b1;
        ctr_err_q <= ctr_err_q || ctr_rsp_err_i;
      end
    end
  end

  for (genvar w = 0; w < CTR_WORDS; w++) begin : g_ctr_word
    always_ff @(posedge clk_i) begin
      if (state_q == PAGE_CTR_READ && ctr_rsp_valid_i && ctr_rsp_word_i == BEAT_W'(w)) begin
        ctr_word_q[w] <= ctr_rsp_rdata_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctr_read_done) begin
      new_major_q <= major + 1'b1;
    end
  end

  // Counter block write, one word at a time
  logic [WORD_COUNT_W-1:0] ctr_write_word_q;
  logic ctr_write_wait_q;
  logic ctr_write_err_q;
  logic ctr_write_done;
  logic lines_done;
  logic [LINE_COUNT_W-1:0] next_line_q;

  assign ctr_write_done = (state_q == PAGE_CTR_WRITE) && !ctr_write_wait_q
      && ctr_write_word_q == WORD_COUNT_W'(CTR_WORDS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_write_word_q <= '0;
      ctr_write_wait_q <= 1'b0;
      ctr_write_err_q  <= 1'b0;
    end else if (lines_done || ctrl_zeroize_i) begin
      ctr_write_word_q <= '0;
      ctr_write_wait_q <= 1'b0;
      ctr_write_err_q  <= 1'b0;
    end else if (state_q == PAGE_CTR_WRITE && (cache_take_i || ctr_rsp_valid_i)) begin
      if (cache_take_i) begin
        ctr_write_word_q <= ctr_write_word_q + 1'b1;
        ctr_write_wait_q <= 1'b1;
      end else begin
        ctr_write_wait_q <= 1'b0;
        ctr_write_err_q  <= ctr_write_err_q || ctr_rsp_err_i;
      end
    end
  end

  // Line allocation, lowest free slot first
  logic alloc_valid;
  logic [LINE_IN_PAGE_W-1:0] alloc_line;

  always_comb begin
    alloc_slot_o = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_active_i[s]) alloc_slot_o = SLOT_W'(s);
    end
  end

  assign alloc_line = next_line_q[LINE_IN_PAGE_W-1:0];
  assign alloc_valid = (state_q == PAGE_LINES) && !next_line_q[LINE_IN_PAGE_W]
      && !(&slot_active_i) && !ctrl_zeroize_i;
  assign lines_done = (state_q == PAGE_LINES) && next_line_q[LINE_IN_PAGE_W]
      && !(|slot_active_i) && write_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_line_q <= '0;
    end else if (ctr_read_done || alloc_valid) begin
      next_line_q <= ctr_read_done ? '0 : next_line_q + 1'b1;
    end
  end

  assign alloc_valid_o = alloc_valid;
  assign alloc_line_o  = alloc_line;
  assign alloc_minor_o = minor_of(ctr_word_q, alloc_line);

  // Page state
  fault_type_e page_fault_type_q;
  logic page_fault_take;
  page_state_e state_d;
  logic block_valid_d;

  assign page_fault_take = (state_q == PAGE_FAULT);

  always_comb begin
    state_d = state_q;
    block_valid_d = block_valid_q;
    case (state_q)
      PAGE_IDLE: begin
        if (ovf_accept) begin
          state_d = PAGE_DRAIN;
          block_valid_d = 1'b1;
        end
      end
      PAGE_DRAIN: begin
        if (drain_done) state_d = PAGE_CTR_READ;
      end
      PAGE_CTR_READ: begin
        if (ctr_read_done) state_d = (ctr_err_q || (&major)) ? PAGE_FAULT : PAGE_LINES;
      end
      PAGE_LINES: begin
        if (lines_done) state_d = PAGE_CTR_WRITE;
      end
      PAGE_CTR_WRITE: begin
        if (ctr_write_done) begin
          state_d = ctr_write_err_q ? PAGE_FAULT : PAGE_IDLE;
          block_valid_d = ctr_write_err_q;
        end
      end
      PAGE_FAULT: begin
        if (page_fault_take) begin
          state_d = PAGE_IDLE;
          block_valid_d = 1'b0;
        end
      end
      default: begin
        state_d = PAGE_IDLE;
        block_valid_d = 1'b0;
      end
    endcase
    if (ctrl_zeroize_i) begin
      state_d = PAGE_IDLE;
      block_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PAGE_IDLE;
      block_valid_q <= 1'b0;
    end else if (state_d != state_q || block_valid_d != block_valid_q) begin
      state_q <= state_d;
      block_valid_q <= block_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q <= '0;
    end else if (ovf_accept) begin
      page_q <= trk_seq_ovf_page_i;
    end
  end

  // A failed write of the new counter block is fatal. Lines already rewritten under the new major
  // would otherwise be rewritten under the same counter by the next overflow of the page.
  always_ff @(posedge clk_i) begin
    if (ctr_read_done || ctr_write_done) begin
      page_fault_type_q <= !ctr_read_done ? FAULT_META_WRITE
          : (ctr_err_q ? FAULT_META_READ : FAULT_MAJOR_WRAP);
    end
  end

  assign seq_trk_block_valid_o = block_valid_q;
  assign seq_trk_block_page_o = page_q;

  // Counter block requests
  assign cache_want_o = (state_q == PAGE_CTR_READ && ctr_sent_q != WORD_COUNT_W'(CTR_WORDS))
      || (state_q == PAGE_CTR_WRITE && !ctr_write_wait_q
          && ctr_write_word_q != WORD_COUNT_W'(CTR_WORDS));

  always_comb begin
    cache_req_o = '0;
    cache_req_o.cls = META_CLASS_CTR;
    cache_req_o.line_addr = ctr_line_q;
    cache_req_o.wmask = 2'b11;
    if (state_q == PAGE_CTR_WRITE) begin
      cache_req_o.op   = META_OP_WRITE;
      cache_req_o.word = ctr_write_word_q[BEAT_W-1:0];
      cache_req_o.tag  = META_TAG_W'(ctr_write_word_q[BEAT_W-1:0]);
      if (ctr_write_word_q == '0) cache_req_o.wdata = AXI_DATA_W'(new_major_q);
    end else begin
      cache_req_o.op   = META_OP_READ;
      cache_req_o.word = ctr_sent_q[BEAT_W-1:0];
      cache_req_o.tag  = META_TAG_W'(ctr_sent_q[BEAT_W-1:0]);
    end
  end

  // Page figures and faults
  assign ovf_accept_o = ovf_accept;
  assign live_o = live_q;
  assign page_o = page_q;
  assign major_o = major;
  assign new_major_o = new_major_q;
  assign ctr_line_o = ctr_line_q;
  assign mac_line_o = mac_line_q;
  assign fault_want_o = (state_q == PAGE_FAULT);
  assign fault_type_o = page_fault_type_q;
  assign busy_o = (state_q != PAGE_IDLE) || block_valid_q;

endmodule
