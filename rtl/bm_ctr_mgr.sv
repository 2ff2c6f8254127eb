// Counter manager: turns tracker lookups and increments into word reads and writes of the page's
// counter block in the metadata cache. Each accepted request takes an entry of a small table,
// issues its one or two reads, and is finished out of order as its cache responses come back,
// so hits pass misses. An increment hands its updated word to the cache before any later request
// to the same block may issue its reads, and is answered only once the cache has answered that
// write. We also prefetch ahead of sequential reads, the next page's counter block and a MAC line
// a few lines on.
module bm_ctr_mgr
  import bm_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = 8
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  cfg_t      cfg_i,
    input  logic      trk_ctr_valid_i,
    input  ctr_req_t  trk_ctr_req_i,
    output logic      ctr_trk_ready_o,
    output logic      ctr_trk_valid_o,
    output ctr_rsp_t  ctr_trk_rsp_o,
    output logic      ctr_cache_req_valid_o,
    output meta_req_t ctr_cache_req_o,
    input  logic      cache_ctr_req_ready_i,
    input  logic      cache_ctr_rsp_valid_i,
    input  meta_rsp_t cache_ctr_rsp_i,
    output logic      ctr_ctrl_busy_o
);

  localparam int unsigned ENTRY_W = $clog2(NUM_ENTRIES);
  localparam int unsigned PART_W = 2;
  localparam int unsigned TAG_ENTRY_W = META_TAG_W - PART_W;
  localparam int unsigned PAGE_W = REGION_LOG2_MAX - PAGE_OFFSET_W;
  localparam int unsigned PAGE_SHIFT_W = $clog2(PAGE_W + 1);
  localparam logic [LINE_IN_PAGE_W-1:0] PREFETCH_LINE = LINE_IN_PAGE_W'(16);
  localparam int unsigned MAC_SLOT_W = $clog2(TAGS_PER_MAC_LINE);
  localparam int unsigned MAC_PREFETCH_AHEAD = 6;
  localparam minor_t MINOR_MAX = '1;

  // The request tag names the entry in its upper bits and the access in the two lower ones
  typedef enum logic [PART_W-1:0] {
    PART_MAJOR    = 2'd0,
    PART_MINOR    = 2'd1,
    PART_WRITE    = 2'd2,
    PART_PREFETCH = 2'd3
  } part_e;

  typedef enum logic [2:0] {
    ENTRY_FREE    = 3'd0,
    ENTRY_READ    = 3'd1,
    ENTRY_EVAL    = 3'd2,
    ENTRY_WRITE   = 3'd3,
    ENTRY_SENT    = 3'd4,
    ENTRY_ACK     = 3'd5,
    ENTRY_RESPOND = 3'd6
  } entry_state_e;

  function automatic minor_t minor_in_word(logic [AXI_DATA_W-1:0] word,
                                           logic [LINE_IN_PAGE_W-1:0] line);
    minor_t result;
    result = '0;
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      if (line == LINE_IN_PAGE_W'(k)) begin
        result = word[minor_lsb_of(LINE_IN_PAGE_W'(k))+:MINOR_W];
      end
    end
    return result;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] word_with_minor(
      logic [AXI_DATA_W-1:0] word, logic [LINE_IN_PAGE_W-1:0] line, minor_t minor);
    logic [AXI_DATA_W-1:0] result;
    result = word;
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      if (line == LINE_IN_PAGE_W'(k)) begin
        result[minor_lsb_of(LINE_IN_PAGE_W'(k))+:MINOR_W] = minor;
      end
    end
    return result;
  endfunction

  // Entry table
  entry_state_e [NUM_ENTRIES-1:0] entry_state_q;
  ctr_op_e [NUM_ENTRIES-1:0] entry_op_q;
  chk_slot_t [NUM_ENTRIES-1:0] entry_slot_q;
  logic [NUM_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] entry_line_q;
  line_addr_t [NUM_ENTRIES-1:0] entry_block_q;
  major_t [NUM_ENTRIES-1:0] entry_major_q;
  logic [NUM_ENTRIES-1:0][AXI_DATA_W-1:0] entry_word_q;
  minor_t [NUM_ENTRIES-1:0] entry_minor_q;
  minor_t [NUM_ENTRIES-1:0] entry_old_minor_q;
  logic [NUM_ENTRIES-1:0] entry_overflow_q;
  logic [NUM_ENTRIES-1:0] entry_err_q;
  logic [NUM_ENTRIES-1:0] entry_got_major_q;
  logic [NUM_ENTRIES-1:0] entry_got_minor_q;

  logic [NUM_ENTRIES-1:0] entry_free;
  logic [NUM_ENTRIES-1:0] entry_wants_write;
  logic [NUM_ENTRIES-1:0] entry_wants_response;
  logic [NUM_ENTRIES-1:0] entry_blocks_intake;

  // Unit clock gate

  logic clock_enable;
  logic clk_gated;

  bm_clock_gate u_clock_gate (
      .clk_i        (clk_i),
      .enable_i     (clock_enable),
      .test_enable_i(1'b0),
      .clk_o        (clk_gated)
  );

  // Intake

  logic [PAGE_SHIFT_W-1:0] page_bits;
  logic [PAGE_W-1:0] page_mask;
  logic [PAGE_W-1:0] req_page;
  logic [LINE_IN_PAGE_W-1:0] req_line;
  logic req_accept;
  logic alloc_found;
  logic [ENTRY_W-1:0] alloc_entry;

  logic in_valid_q;
  logic [ENTRY_W-1:0] in_entry_q;
  line_addr_t in_block_q;
  logic [BEAT_W-1:0] in_minor_word_q;
  part_e in_part_q;
  logic in_hazard;
  logic in_issue;
  logic in_done;

  // Region base is aligned to the region size, so masking the line address gives the region
  // offset without a subtract.
  assign page_bits = PAGE_SHIFT_W'(cfg_i.region_log2 - REGION_LOG2_W'(PAGE_OFFSET_W));
  assign page_mask = ~({PAGE_W{1'b1}} << page_bits);
  assign req_page  = trk_ctr_req_i.line_addr[LINE_IN_PAGE_W+:PAGE_W] & page_mask;
  assign req_line  = trk_ctr_req_i.line_addr[LINE_IN_PAGE_W-1:0];

  always_comb begin
    alloc_found = 1'b0;
    alloc_entry = '0;
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (entry_free[e]) begin
        alloc_found = 1'b1;
        alloc_entry = ENTRY_W'(e);
      end
    end
  end

  assign ctr_trk_ready_o = (!in_valid_q || in_done) && alloc_found;
  assign req_accept = trk_ctr_valid_i && ctr_trk_ready_o;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (req_accept || in_done) begin
      in_valid_q <= req_accept;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (req_accept) begin
      in_entry_q <= alloc_entry;
      in_block_q <= cfg_i.ctr_base_line + LINE_ADDR_W'(req_page);
      in_minor_word_q <= minor_word_of(req_line);
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      in_part_q <= PART_MAJOR;
    end else if (req_accept) begin
      in_part_q <= PART_MAJOR;
    end else if (in_issue) begin
      in_part_q <= PART_MINOR;
    end
  end

  // A request may not read its block until an older increment of that block has handed its write
  // to the cache. The cache keeps the order of one client's requests to a line, so a read queued
  // behind that write sees what the write left.
  assign in_hazard = |entry_blocks_intake;

  // Cache requests: writes first, then prefetches, then intake reads

  logic out_valid_q;
  meta_req_t out_req_q;
  logic out_write_q;
  logic [ENTRY_W-1:0] out_entry_q;
  logic out_free;
  logic out_fire;
  logic write_found;
  logic [NUM_ENTRIES-1:0] write_grant;
  logic [ENTRY_W-1:0] write_entry;
  logic write_issue;
  logic prefetch_issue;

  logic pf_pending_q;
  logic [PAGE_W-1:0] pf_page_q;
  logic last_pf_valid_q;
  logic [PAGE_W-1:0] last_pf_page_q;
  logic pf_trigger;
  logic ctr_pf_issue;

  line_addr_t line_mask;
  line_addr_t req_mac_index;
  line_addr_t ahead_mac_index;
  logic mac_pf_pending_q;
  line_addr_t mac_pf_line_q;
  logic last_mac_valid_q;
  line_addr_t last_mac_index_q;
  logic mac_pf_trigger;
  logic mac_pf_issue;
  logic stream_step;

  bm_rr_arb #(
      .NUM_REQS(NUM_ENTRIES)
  ) u_write_arb (
      .clk_i        (clk_gated),
      .rst_ni       (rst_ni),
      .req_i        (entry_wants_write),
      .advance_i    (write_issue),
      .grant_o      (write_grant),
      .grant_index_o(write_entry),
      .grant_valid_o(write_found)
  );

  assign out_free = !out_valid_q || cache_ctr_req_ready_i;
  assign out_fire = out_valid_q && cache_ctr_req_ready_i;
  assign write_issue = out_free && write_found;
  assign ctr_pf_issue = out_free && !write_found && pf_pending_q;
  assign mac_pf_issue = out_free && !write_found && !pf_pending_q && mac_pf_pending_q;
  assign prefetch_issue = ctr_pf_issue || mac_pf_issue;
  assign in_issue = out_free && !write_found && !prefetch_issue && in_valid_q && !in_hazard;
  assign in_done = in_issue && (in_part_q == PART_MINOR || in_minor_word_q == '0);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (write_issue || in_issue || prefetch_issue || out_fire) begin
      out_valid_q <= write_issue || in_issue || prefetch_issue;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (write_issue || in_issue || prefetch_issue) begin
      out_req_q.cls   <= mac_pf_issue ? META_CLASS_MAC : META_CLASS_CTR;
      out_req_q.wmask <= 2'b11;
      out_write_q     <= write_issue;
      out_entry_q     <= write_entry;
      if (write_issue) begin
        out_req_q.op <= META_OP_WRITE;
        out_req_q.line_addr <= entry_block_q[write_entry];
        out_req_q.word <= minor_word_of(entry_line_q[write_entry]);
        out_req_q.wdata <= entry_word_q[write_entry];
        out_req_q.tag <= {TAG_ENTRY_W'(write_entry), PART_WRITE};
      end else if (in_issue) begin
        out_req_q.op <= META_OP_READ;
        out_req_q.line_addr <= in_block_q;
        out_req_q.word <= (in_part_q == PART_MAJOR) ? '0 : in_minor_word_q;
        out_req_q.wdata <= '0;
        out_req_q.tag <= {TAG_ENTRY_W'(in_entry_q), in_part_q};
      end else begin
        out_req_q.op <= META_OP_PREFETCH;
        out_req_q.line_addr <= mac_pf_issue ? mac_pf_line_q
                                            : cfg_i.ctr_base_line + LINE_ADDR_W'(pf_page_q);
        out_req_q.word <= '0;
        out_req_q.wdata <= '0;
        out_req_q.tag <= {TAG_ENTRY_W'(0), PART_PREFETCH};
      end
    end
  end

  assign ctr_cache_req_o = out_req_q;

  assign ctr_cache_req_valid_o = out_valid_q;

  // Prefetch ahead of sequential streams. A request whose line falls in the MAC line after that
  // of the previous request is a stream step. Each step prefetches the MAC line
  // MAC_PREFETCH_AHEAD MAC lines on, and the first step past PREFETCH_LINE of a page prefetches
  // the next page's counter block. Both fills take a memory round trip, about 30 lines of a
  // stream at full rate, and a miss on either would hold every read behind it for that long.
  assign line_mask = ~({LINE_ADDR_W{1'b1}} << (cfg_i.region_log2 - REGION_LOG2_W'(LINE_OFFSET_W)));
  assign req_mac_index = (trk_ctr_req_i.line_addr & line_mask) >> MAC_SLOT_W;
  assign ahead_mac_index = (req_mac_index + LINE_ADDR_W'(MAC_PREFETCH_AHEAD))
      & (line_mask >> MAC_SLOT_W);

  assign stream_step = req_accept && last_mac_valid_q && (req_mac_index == last_mac_index_q + 1'b1);
  assign mac_pf_trigger = stream_step;
  assign pf_trigger = stream_step && (req_line >= PREFETCH_LINE)
      && !(last_pf_valid_q && last_pf_page_q == req_page);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      last_mac_valid_q <= 1'b0;
    end else if (req_accept) begin
      last_mac_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (req_accept) begin
      last_mac_index_q <= req_mac_index;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_pending_q <= 1'b0;
    end else if (pf_trigger || ctr_pf_issue) begin
      pf_pending_q <= pf_trigger;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pf_valid_q <= 1'b0;
    end else if (pf_trigger) begin
      last_pf_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (pf_trigger) begin
      pf_page_q <= (req_page + 1'b1) & page_mask;
      last_pf_page_q <= req_page;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_pf_pending_q <= 1'b0;
    end else if (mac_pf_trigger || mac_pf_issue) begin
      mac_pf_pending_q <= mac_pf_trigger;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (mac_pf_trigger) begin
      mac_pf_line_q <= cfg_i.mac_base_line + ahead_mac_index;
    end
  end

  // Cache responses and evaluation

  logic [ENTRY_W-1:0] rsp_entry;
  part_e rsp_part;
  logic rsp_read;
  logic rsp_completes;
  logic rsp_has_minor;
  logic eval_start;
  logic eval_valid_q;
  logic [ENTRY_W-1:0] eval_entry_q;
  minor_t eval_minor;
  logic eval_overflow;
  logic eval_write;

  assign rsp_entry = ENTRY_W'(cache_ctr_rsp_i.tag[META_TAG_W-1:PART_W]);
  assign rsp_part  = part_e'(cache_ctr_rsp_i.tag[PART_W-1:0]);

  assign rsp_read  = cache_ctr_rsp_valid_i && (rsp_part == PART_MAJOR || rsp_part == PART_MINOR);

  always_comb begin
    rsp_completes = 1'b0;
    if (rsp_read) begin
      if (rsp_part == PART_MAJOR) begin
        rsp_completes = entry_got_minor_q[rsp_entry] ||
            minor_word_of(entry_line_q[rsp_entry]) == '0;
      end else begin
        rsp_completes = entry_got_major_q[rsp_entry];
      end
    end
  end

  assign rsp_has_minor = (rsp_part == PART_MINOR) || (minor_word_of(entry_line_q[rsp_entry]) == '0);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_valid_q <= 1'b0;
    end else if (eval_start || eval_valid_q) begin
      eval_valid_q <= eval_start;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (eval_start) begin
      eval_entry_q <= rsp_entry;
    end
  end

  assign eval_minor = minor_in_word(entry_word_q[eval_entry_q], entry_line_q[eval_entry_q]);
  assign eval_overflow = (entry_op_q[eval_entry_q] == CTR_OP_INCREMENT) && (eval_minor == MINOR_MAX)
      && !entry_err_q[eval_entry_q];
  assign eval_write = (entry_op_q[eval_entry_q] == CTR_OP_INCREMENT) && !eval_overflow
      && !entry_err_q[eval_entry_q];

  // Responses to the tracker

  logic respond_found;
  logic [NUM_ENTRIES-1:0] respond_grant;
  logic [ENTRY_W-1:0] respond_entry;
  logic rsp_valid_q;
  ctr_rsp_t rsp_q;
  logic fast_valid;
  logic fast_err;
  major_t fast_major;
  minor_t fast_minor;
  logic [AXI_DATA_W-1:0] fast_word;

  bm_rr_arb #(
      .NUM_REQS(NUM_ENTRIES)
  ) u_respond_arb (
      .clk_i        (clk_gated),
      .rst_ni       (rst_ni),
      .req_i        (entry_wants_response),
      .advance_i    (respond_found),
      .grant_o      (respond_grant),
      .grant_index_o(respond_entry),
      .grant_valid_o(respond_found)
  );

  // A lookup skips evaluation and is answered from its last cache response, unless an entry
  // already waits for the response register, which saves two cycles on every lookup.
  assign fast_valid = rsp_completes && (entry_op_q[rsp_entry] == CTR_OP_LOOKUP) && !respond_found;
  assign eval_start = rsp_completes && !fast_valid;

  assign fast_err = entry_err_q[rsp_entry] || cache_ctr_rsp_i.err;
  assign fast_major = (rsp_part == PART_MAJOR) ? cache_ctr_rsp_i.rdata[MAJOR_W-1:0]
                                               : entry_major_q[rsp_entry];
  assign fast_word = rsp_has_minor ? cache_ctr_rsp_i.rdata : entry_word_q[rsp_entry];
  assign fast_minor = minor_in_word(fast_word, entry_line_q[rsp_entry]);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (respond_found || fast_valid || rsp_valid_q) begin
      rsp_valid_q <= respond_found || fast_valid;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (respond_found) begin
      rsp_q.slot <= entry_slot_q[respond_entry];
      rsp_q.ctr.major <= entry_err_q[respond_entry] ? '0 : entry_major_q[respond_entry];
      rsp_q.ctr.minor <= entry_err_q[respond_entry] ? '0 : entry_minor_q[respond_entry];
      rsp_q.old_minor <= entry_err_q[respond_entry] ? '0 : entry_old_minor_q[respond_entry];
      rsp_q.overflow <= entry_overflow_q[respond_entry];
      rsp_q.err <= entry_err_q[respond_entry];
    end else if (fast_valid) begin
      rsp_q.slot <= entry_slot_q[rsp_entry];
      rsp_q.ctr.major <= fast_err ? '0 : fast_major;
      rsp_q.ctr.minor <= fast_err ? '0 : fast_minor;
      rsp_q.old_minor <= fast_err ? '0 : fast_minor;
      rsp_q.overflow <= 1'b0;
      rsp_q.err <= fast_err;
    end
  end

  assign ctr_trk_valid_o = rsp_valid_q;
  assign ctr_trk_rsp_o   = rsp_q;

  // Entries

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    logic alloc_here;
    logic rsp_here;
    logic eval_here;
    logic major_here;
    logic minor_here;
    logic word_from_rsp;
    logic write_sent;
    logic write_acked;
    logic write_err;

    assign alloc_here = req_accept && (alloc_entry == ENTRY_W'(e));
    assign rsp_here = rsp_read && (rsp_entry == ENTRY_W'(e));
    assign eval_here = eval_valid_q && (eval_entry_q == ENTRY_W'(e));
    assign major_here = rsp_here && (rsp_part == PART_MAJOR);
    assign minor_here = rsp_here && (rsp_part == PART_MINOR);
    assign word_from_rsp = minor_here || (major_here && minor_word_of(entry_line_q[e]) == '0);

    assign write_sent = out_fire && out_write_q && (out_entry_q == ENTRY_W'(e));
    assign write_acked = cache_ctr_rsp_valid_i && (rsp_part == PART_WRITE)
        && (rsp_entry == ENTRY_W'(e));
    assign write_err = write_acked && cache_ctr_rsp_i.err;

    assign entry_free[e] = (entry_state_q[e] == ENTRY_FREE);
    assign entry_wants_write[e] = (entry_state_q[e] == ENTRY_WRITE);
    assign entry_wants_response[e] = (entry_state_q[e] == ENTRY_RESPOND);
    assign entry_blocks_intake[e] = in_valid_q && (in_entry_q != ENTRY_W'(e))
        && (entry_state_q[e] != ENTRY_FREE) && (entry_state_q[e] != ENTRY_ACK)
        && (entry_state_q[e] != ENTRY_RESPOND) && (entry_op_q[e] == CTR_OP_INCREMENT)
        && (entry_block_q[e] == in_block_q);

    // State
    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_state_q[e] <= ENTRY_FREE;
      end else begin
        unique case (entry_state_q[e])
          ENTRY_FREE: begin
            if (alloc_here) begin
              entry_state_q[e] <= ENTRY_READ;
            end
          end
          ENTRY_READ: begin
            if (rsp_here && rsp_completes) begin
              entry_state_q[e] <= fast_valid ? ENTRY_FREE : ENTRY_EVAL;
            end
          end
          ENTRY_EVAL: begin
            if (eval_here) begin
              entry_state_q[e] <= eval_write ? ENTRY_WRITE : ENTRY_RESPOND;
            end
          end
          ENTRY_WRITE: begin
            if (write_issue && write_grant[e]) begin
              entry_state_q[e] <= ENTRY_SENT;
            end
          end
          ENTRY_SENT: begin
            if (write_sent) begin
              entry_state_q[e] <= ENTRY_ACK;
            end
          end
          ENTRY_ACK: begin
            if (write_acked) begin
              entry_state_q[e] <= ENTRY_RESPOND;
            end
          end
          ENTRY_RESPOND: begin
            if (respond_grant[e]) begin
              entry_state_q[e] <= ENTRY_FREE;
            end
          end
          default: entry_state_q[e] <= ENTRY_FREE;
        endcase
      end
    end

    // Request fields
    always_ff @(posedge clk_gated) begin
      if (alloc_here) begin
        entry_op_q[e] <= trk_ctr_req_i.op;
        entry_slot_q[e] <= trk_ctr_req_i.slot;
        entry_line_q[e] <= req_line;
        entry_block_q[e] <= cfg_i.ctr_base_line + LINE_ADDR_W'(req_page);
      end
    end

    // Read results
    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_got_major_q[e] <= 1'b0;
        entry_got_minor_q[e] <= 1'b0;
        entry_err_q[e] <= 1'b0;
      end else if (alloc_here) begin
        entry_got_major_q[e] <= 1'b0;
        entry_got_minor_q[e] <= 1'b0;
        entry_err_q[e] <= 1'b0;
      end else if (rsp_here) begin
        entry_got_major_q[e] <= entry_got_major_q[e] || major_here;
        entry_got_minor_q[e] <= entry_got_minor_q[e] || minor_here;
        entry_err_q[e] <= entry_err_q[e] || cache_ctr_rsp_i.err;
      end else if (write_err) begin
        entry_err_q[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk_gated) begin
      if (major_here) begin
        entry_major_q[e] <= cache_ctr_rsp_i.rdata[MAJOR_W-1:0];
      end
    end

    always_ff @(posedge clk_gated) begin
      if (word_from_rsp) begin
        entry_word_q[e] <= cache_ctr_rsp_i.rdata;
      end else if (eval_here && eval_write) begin
        entry_word_q[e] <= word_with_minor(entry_word_q[e], entry_line_q[e], eval_minor + 1'b1);
      end
    end

    // Evaluated counter
    always_ff @(posedge clk_gated) begin
      if (eval_here) begin
        entry_old_minor_q[e] <= entry_err_q[e] ? '0 : eval_minor;
        entry_minor_q[e] <= entry_err_q[e] ? '0 : eval_write ? eval_minor + 1'b1 : eval_minor;
        entry_overflow_q[e] <= eval_overflow;
      end
    end
  end

  // Entries waiting for the cache and a stalled cache request leave the clock stopped
  assign clock_enable = req_accept || cache_ctr_rsp_valid_i || eval_valid_q || rsp_valid_q
      || respond_found || (out_free && (out_valid_q || write_found || (in_valid_q && !in_hazard)
      || pf_pending_q || mac_pf_pending_q));

  assign ctr_ctrl_busy_o = in_valid_q || out_valid_q || pf_pending_q || mac_pf_pending_q
      || eval_valid_q || rsp_valid_q || !(&entry_free);

  logic unused_ctr_inputs;
  assign unused_ctr_inputs = ^{
    cfg_i.protect,
    cfg_i.fail,
    cfg_i.region_base,
    cfg_i.meta_base,
    cfg_i.tree_base_line,
    cfg_i.tree_depth,
    cache_ctr_rsp_i.miss,
    cache_ctr_rsp_i.outstanding
  };

endmodule
