// Counter manager unit testbench
module tb_ctr_mgr;
  import bm_pkg::*;

  localparam int unsigned NUM_PAGES = 6;
  localparam int unsigned WORDS = 4;
  localparam int unsigned MINOR_LIMIT = 127;
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 300000;

  // Region of 64 MiB at 2 GiB, metadata above it
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h00_8000_0000;
  localparam line_addr_t REGION_LINE = line_addr_t'(REGION_BASE >> LINE_OFFSET_W);
  localparam line_addr_t MAC_BASE_LINE = 34'h0_0240_0000;
  localparam line_addr_t CTR_BASE_LINE = 34'h0_0242_0000;
  localparam int unsigned REGION_PAGES = 2 ** (26 - PAGE_OFFSET_W);

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cfg_t cfg;
  logic trk_valid;
  ctr_req_t trk_req;
  logic trk_ready;
  logic rsp_valid;
  ctr_rsp_t rsp;
  logic cache_req_valid;
  meta_req_t cache_req;
  logic cache_req_ready;
  logic cache_rsp_valid;
  meta_rsp_t cache_rsp;
  logic busy;

  bm_ctr_mgr dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .trk_ctr_valid_i      (trk_valid),
      .trk_ctr_req_i        (trk_req),
      .ctr_trk_ready_o      (trk_ready),
      .ctr_trk_valid_o      (rsp_valid),
      .ctr_trk_rsp_o        (rsp),
      .ctr_cache_req_valid_o(cache_req_valid),
      .ctr_cache_req_o      (cache_req),
      .cache_ctr_req_ready_i(cache_req_ready),
      .cache_ctr_rsp_valid_i(cache_rsp_valid),
      .cache_ctr_rsp_i      (cache_rsp),
      .ctr_ctrl_busy_o      (busy)
  );

  // Checks

  typedef enum int {
    CHECK_LOOKUP,
    CHECK_INCREMENT,
    CHECK_OVERFLOW,
    CHECK_ERROR,
    CHECK_BLOCK,
    CHECK_CACHE_REQ,
    CHECK_PREFETCH,
    CHECK_RESPONSE,
    CHECK_DRAIN,
    NUM_CHECKS
  } check_e;

  string check_name[NUM_CHECKS] = '{
      "lookup values",
      "increment values",
      "overflow at 127",
      "error answers",
      "counter blocks",
      "cache requests",
      "prefetches",
      "one answer per request",
      "drain"
  };
  int unsigned check_count[NUM_CHECKS];
  int unsigned check_errors[NUM_CHECKS];

  function automatic void check(check_e kind, bit ok, string message);
    check_count[kind]++;
    if (!ok) begin
      check_errors[kind]++;
      $error("%s: %s", check_name[kind], message);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Counter-block layout as the memory format gives it. Word 0 holds the major and minors 0 to
  // 10, words 1 and 2 hold 18 minors each, and word 3 holds minors 47 to 63.

  function automatic int unsigned word_of(int unsigned j);
    if (j < 11) return 0;
    if (j < 29) return 1;
    if (j < 47) return 2;
    return 3;
  endfunction

  function automatic int unsigned bit_of(int unsigned j);
    if (j < 11) return 48 + 7 * j;
    if (j < 29) return 7 * (j - 11);
    if (j < 47) return 7 * (j - 29);
    return 7 * (j - 47);
  endfunction

  // Reference counters, changed only by answers the testbench accepts
  major_t ref_major[NUM_PAGES];
  minor_t ref_minor[NUM_PAGES][LINES_PER_PAGE];
  int unsigned page_number[NUM_PAGES] = '{0, 1, 5, 100, 101, REGION_PAGES - 1};

  function automatic line_addr_t block_of(int unsigned page);
    return CTR_BASE_LINE + line_addr_t'(page_number[page]);
  endfunction

  function automatic line_addr_t data_line(int unsigned page, int unsigned j);
    line_addr_t offset;
    offset = line_addr_t'(page_number[page] * LINES_PER_PAGE) + line_addr_t'(j);
    return REGION_LINE + offset;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] ref_word(int unsigned page, int unsigned w);
    logic [AXI_DATA_W-1:0] word;
    word = '0;
    if (w == 0) word[MAJOR_W-1:0] = ref_major[page];
    for (int unsigned j = 0; j < LINES_PER_PAGE; j++) begin
      if (word_of(j) == w) word[bit_of(j)+:MINOR_W] = ref_minor[page][j];
    end
    return word;
  endfunction

  // Behavioural metadata cache for one client, which changes state in request order and answers
  // out of order

  logic [AXI_DATA_W-1:0] cache_words[NUM_PAGES][WORDS];
  bit read_bad[NUM_PAGES];
  bit write_bad[NUM_PAGES];

  typedef struct {
    longint due;
    meta_rsp_t rsp;
  } pending_t;

  pending_t pending[$];
  int unsigned ready_percent = 100;
  int unsigned latency_min = 1;
  int unsigned latency_max = 4;
  int unsigned prefetch_count;
  int unsigned ctr_prefetch_count;
  longint cycle;

  // Page index of a counter block, or NUM_PAGES for any other line
  function automatic int unsigned page_of_block(line_addr_t line);
    for (int unsigned p = 0; p < NUM_PAGES; p++) if (block_of(p) == line) return p;
    return NUM_PAGES;
  endfunction

  task automatic cache_accept();
    meta_rsp_t   answer;
    int unsigned page;
    answer = '{rdata: '0, tag: cache_req.tag, err: 1'b0, miss: 1'b0, outstanding: 1'b0};
    page   = page_of_block(cache_req.line_addr);
    unique case (cache_req.op)
      META_OP_PREFETCH: begin
        prefetch_count++;
        if (cache_req.cls == META_CLASS_CTR) begin
          ctr_prefetch_count++;
          check(CHECK_PREFETCH,
                cache_req.line_addr >= CTR_BASE_LINE
                && cache_req.line_addr < CTR_BASE_LINE + line_addr_t'(REGION_PAGES),
                $sformatf(
                "counter prefetch of line %h outside the counter area", cache_req.line_addr));
        end else begin
          check(CHECK_PREFETCH,
                cache_req.cls == META_CLASS_MAC
                && cache_req.line_addr >= MAC_BASE_LINE
                && cache_req.line_addr < MAC_BASE_LINE + line_addr_t'(REGION_PAGES * 8),
                $sformatf("prefetch of class %0d line %h", cache_req.cls, cache_req.line_addr));
        end
        return;
      end
      META_OP_READ: begin
        check(CHECK_CACHE_REQ, cache_req.cls == META_CLASS_CTR && page < NUM_PAGES, $sformatf(
              "read of class %0d line %h", cache_req.cls, cache_req.line_addr));
        if (page < NUM_PAGES) begin
          if (read_bad[page]) answer.err = 1'b1;
          else answer.rdata = cache_words[page][cache_req.word];
        end
      end
      META_OP_WRITE: begin
        check(CHECK_CACHE_REQ,
              cache_req.cls == META_CLASS_CTR && page < NUM_PAGES && cache_req.wmask == 2'b11,
              $sformatf(
              "write of class %0d line %h mask %b",
              cache_req.cls,
              cache_req.line_addr,
              cache_req.wmask
              ));
        if (page < NUM_PAGES) begin
          // A failed write leaves the line as it was, like a write whose fill failed
          if (write_bad[page] || read_bad[page]) begin
            answer.err = 1'b1;
          end else begin
            cache_words[page][cache_req.word] = cache_req.wdata;
          end
        end
      end
      default: check(CHECK_CACHE_REQ, 0, $sformatf("op %0d", cache_req.op));
    endcase
    pending.push_back('{due: cycle + longint'($urandom_range(latency_max, latency_min)),
                      rsp: answer});
  endtask

  // Pick one due answer at random, so answers overtake each other
  task automatic cache_answer();
    int unsigned due  [$];
    int unsigned pick;
    cache_rsp_valid = 1'b0;
    foreach (pending[i]) if (pending[i].due <= cycle) due.push_back(i);
    if (due.size() == 0) return;
    pick = due[$urandom_range(due.size()-1)];
    cache_rsp_valid = 1'b1;
    cache_rsp = pending[pick].rsp;
    pending.delete(pick);
  endtask

  // Tracker side

  typedef struct {
    bit busy;
    ctr_op_e op;
    int unsigned page;
    int unsigned line;
  } slot_t;

  localparam int unsigned NUM_SLOTS = NUM_CHK_SLOTS;

  slot_t slots[NUM_SLOTS];
  bit line_busy[NUM_PAGES][LINES_PER_PAGE];
  int unsigned outstanding;
  ctr_req_t offer_queue[$];
  int unsigned lookups_done;
  int unsigned increments_done;
  int unsigned overflows_seen;
  int unsigned errors_seen;

  task automatic take_answer();
    slot_t s;
    bit block_read_bad;
    bit block_write_bad;
    minor_t minor;
    check(CHECK_RESPONSE, slots[rsp.slot].busy, $sformatf("answer for idle slot %0d", rsp.slot));
    if (!slots[rsp.slot].busy) return;
    s = slots[rsp.slot];
    slots[rsp.slot].busy = 0;
    line_busy[s.page][s.line] = 0;
    outstanding--;
    block_read_bad = read_bad[s.page];
    block_write_bad = write_bad[s.page];
    minor = ref_minor[s.page][s.line];

    if (s.op == CTR_OP_LOOKUP) begin
      lookups_done++;
      if (block_read_bad) begin
        check(CHECK_ERROR, rsp.err, $sformatf(
              "lookup of page %0d line %0d missed its read error", s.page, s.line));
        errors_seen += rsp.err;
        return;
      end
      check(CHECK_ERROR, !rsp.err, $sformatf(
            "lookup of page %0d line %0d answered err", s.page, s.line));
      check(CHECK_LOOKUP,
            rsp.ctr.major == ref_major[s.page] && rsp.ctr.minor == minor
            && rsp.old_minor == minor && !rsp.overflow,
            $sformatf(
            "page %0d line %0d: got %h/%0d old %0d ovf %0d, expected %h/%0d",
            s.page,
            s.line,
            rsp.ctr.major,
            rsp.ctr.minor,
            rsp.old_minor,
            rsp.overflow,
            ref_major[s.page],
            minor
            ));
      return;
    end

    increments_done++;
    if (block_read_bad || (block_write_bad && minor != minor_t'(MINOR_LIMIT))) begin
      check(CHECK_ERROR, rsp.err, $sformatf(
            "increment of page %0d line %0d at minor %0d missed its %s error",
            s.page,
            s.line,
            minor,
            block_read_bad ? "read" : "write"
            ));
      errors_seen += rsp.err;
      return;
    end
    check(CHECK_ERROR, !rsp.err, $sformatf(
          "increment of page %0d line %0d answered err", s.page, s.line));
    if (minor == minor_t'(MINOR_LIMIT)) begin
      overflows_seen++;
      check(CHECK_OVERFLOW,
            rsp.overflow && rsp.ctr.minor == minor && rsp.old_minor == minor
            && rsp.ctr.major == ref_major[s.page],
            $sformatf(
            "page %0d line %0d at 127: got %h/%0d old %0d ovf %0d",
            s.page,
            s.line,
            rsp.ctr.major,
            rsp.ctr.minor,
            rsp.old_minor,
            rsp.overflow
            ));
      return;
    end
    check(CHECK_INCREMENT,
          !rsp.overflow && rsp.ctr.major == ref_major[s.page]
          && rsp.ctr.minor == minor + 1'b1 && rsp.old_minor == minor,
          $sformatf(
          "page %0d line %0d: got %h/%0d old %0d ovf %0d, expected %h/%0d old %0d",
          s.page,
          s.line,
          rsp.ctr.major,
          rsp.ctr.minor,
          rsp.old_minor,
          rsp.overflow,
          ref_major[s.page],
          minor + 1'b1,
          minor
          ));
    ref_minor[s.page][s.line] = minor + 1'b1;
  endtask

  // Queue a request for a line with nothing outstanding, on a free slot
  function automatic bit queue_request(ctr_op_e op, int unsigned page, int unsigned line);
    int unsigned slot;
    int unsigned free_slots[$];
    if (line_busy[page][line]) return 0;
    for (int unsigned i = 0; i < NUM_SLOTS; i++) if (!slots[i].busy) free_slots.push_back(i);
    if (free_slots.size() == 0) return 0;
    slot = free_slots[$urandom_range(free_slots.size()-1)];
    slots[slot] = '{busy: 1, op: op, page: page, line: line};
    line_busy[page][line] = 1;
    outstanding++;
    offer_queue.push_back('{op: op, slot: chk_slot_t'(slot), line_addr: data_line(page, line)});
    return 1;
  endfunction

  // Cycle loop
  // Handshakes are sampled at the falling edge, where inputs and outputs have settled for the
  // next rising edge, and the inputs change just after the rising edge.

  bit generate_traffic;
  int unsigned offer_percent = 60;
  int unsigned increment_percent = 40;
  bit stream_mode;
  int unsigned stream_next;

  always @(negedge clk) begin
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (rsp_valid) take_answer();
      if (cache_req_valid && cache_req_ready) cache_accept();
      if (trk_valid && trk_ready) void'(offer_queue.pop_front());
    end
  end

  always @(posedge clk) begin
    #1;
    cycle++;
    if (!rst_n) begin
      cache_rsp_valid = 1'b0;
      cache_req_ready = 1'b0;
      trk_valid = 1'b0;
    end else begin
      cache_answer();
      cache_req_ready = chance(ready_percent);

      if (generate_traffic && offer_queue.size() == 0 && chance(offer_percent)) begin
        if (stream_mode) begin
          void'(queue_request(
              CTR_OP_LOOKUP, stream_next / LINES_PER_PAGE, stream_next % LINES_PER_PAGE
          ));
          stream_next = (stream_next + 1) % (2 * LINES_PER_PAGE);
        end else begin
          void'(queue_request(
              chance(
                  increment_percent
              ) ? CTR_OP_INCREMENT : CTR_OP_LOOKUP,
              $urandom_range(
                  NUM_PAGES - 1
              ),
              $urandom_range(
                  LINES_PER_PAGE - 1)
          ));
        end
      end
      trk_valid = offer_queue.size() > 0;
      if (offer_queue.size() > 0) trk_req = offer_queue[0];
    end
  end

  // Scenario helpers

  task automatic run_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain(string phase);
    int unsigned waited;
    generate_traffic = 0;
    waited = 0;
    while ((outstanding != 0 || pending.size() != 0 || busy) && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(CHECK_DRAIN, outstanding == 0 && !busy, $sformatf(
          "%s: %0d requests still open after %0d cycles", phase, outstanding, waited));
  endtask

  // Every word the cache holds must match the reference counters
  task automatic compare_blocks(string phase);
    logic [AXI_DATA_W-1:0] held;
    logic [AXI_DATA_W-1:0] expected;
    for (int unsigned p = 0; p < NUM_PAGES; p++) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        held = cache_words[p][w];
        expected = ref_word(p, w);
        check(CHECK_BLOCK, held == expected, $sformatf(
              "%s: page %0d word %0d is %h, expected %h", phase, p, w, held, expected));
      end
    end
  endtask

  // Random counters, with a share of lines close to the limit
  task automatic load_blocks();
    for (int unsigned p = 0; p < NUM_PAGES; p++) begin
      ref_major[p] = major_t'({$urandom(), $urandom()});
      for (int unsigned j = 0; j < LINES_PER_PAGE; j++) begin
        if (chance(20)) ref_minor[p][j] = minor_t'(MINOR_LIMIT - $urandom_range(2));
        else if (chance(20)) ref_minor[p][j] = '0;
        else ref_minor[p][j] = minor_t'($urandom_range(MINOR_LIMIT));
      end
      for (int unsigned w = 0; w < WORDS; w++) cache_words[p][w] = ref_word(p, w);
    end
  endtask

  task automatic wait_answer_of(int unsigned page, int unsigned line);
    int unsigned waited = 0;
    while (line_busy[page][line] && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic directed(ctr_op_e op, int unsigned page, int unsigned line);
    check(CHECK_RESPONSE, queue_request(op, page, line), "directed request found its line busy");
    wait_answer_of(page, line);
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(posedge clk);
    #1 rst_n = 1'b0;
    offer_queue.delete();
    foreach (slots[i]) slots[i].busy = 0;
    foreach (line_busy[p, j]) line_busy[p][j] = 0;
    outstanding = 0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Test sequence

  initial begin
    cfg = '0;
    cfg.protect = 1'b1;
    cfg.region_base = REGION_BASE;
    cfg.region_log2 = REGION_LOG2_W'(26);
    cfg.mac_base_line = MAC_BASE_LINE;
    cfg.ctr_base_line = CTR_BASE_LINE;
    trk_valid = 1'b0;
    trk_req = '0;
    cache_req_ready = 1'b0;
    cache_rsp_valid = 1'b0;
    cache_rsp = '0;
    generate_traffic = 0;
    stream_mode = 0;
    rst_n = 1'b0;
    load_blocks();
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // One minor in each word, then a line driven into overflow
    directed(CTR_OP_LOOKUP, 0, 3);
    directed(CTR_OP_LOOKUP, 0, 20);
    directed(CTR_OP_LOOKUP, 0, 40);
    directed(CTR_OP_LOOKUP, 0, 63);
    ref_minor[1][10]  = minor_t'(MINOR_LIMIT - 1);
    cache_words[1][0] = ref_word(1, 0);
    directed(CTR_OP_INCREMENT, 1, 10);
    directed(CTR_OP_LOOKUP, 1, 10);
    directed(CTR_OP_INCREMENT, 1, 10);
    directed(CTR_OP_LOOKUP, 1, 10);
    drain("directed");
    compare_blocks("directed");

    // Random lookups and increments over six pages
    latency_min = 1;
    latency_max = 12;
    ready_percent = 70;
    generate_traffic = 1;
    run_cycles(20000);
    drain("random");
    compare_blocks("random");

    // Every line of one page incremented at once, so increments queue on one block
    for (int round = 0; round < 6; round++) begin
      ready_percent = 40 + 10 * round;
      for (int unsigned j = 0; j < LINES_PER_PAGE; j++) begin
        while (offer_queue.size() > 3) @(posedge clk);
        void'(queue_request(CTR_OP_INCREMENT, round % 2, j));
      end
      drain("one block");
    end
    compare_blocks("one block");

    // Read errors on one page and write errors on another, beside good traffic
    read_bad[2] = 1;
    write_bad[3] = 1;
    ready_percent = 80;
    latency_max = 20;
    increment_percent = 60;
    generate_traffic = 1;
    run_cycles(15000);
    drain("errors");
    compare_blocks("errors");
    read_bad = '{default: 0};
    write_bad = '{default: 0};
    increment_percent = 40;

    // Slow, reordered answers
    latency_min = 5;
    latency_max = 60;
    ready_percent = 90;
    offer_percent = 90;
    generate_traffic = 1;
    run_cycles(15000);
    drain("slow cache");
    compare_blocks("slow cache");

    // A sequential stream of lookups over two pages, which must prefetch
    prefetch_count = 0;
    ctr_prefetch_count = 0;
    latency_min = 1;
    latency_max = 6;
    stream_mode = 1;
    stream_next = 0;
    generate_traffic = 1;
    run_cycles(4000);
    drain("stream");
    stream_mode = 0;
    check(CHECK_PREFETCH, ctr_prefetch_count > 0 && prefetch_count > ctr_prefetch_count, $sformatf(
          "%0d prefetches, %0d of counter blocks", prefetch_count, ctr_prefetch_count));

    // Reset in mid-traffic. Increments in flight may or may not have landed, so the reference
    // takes the cache contents afterwards.
    generate_traffic = 1;
    run_cycles(3000 + $urandom_range(500));
    generate_traffic = 0;
    apply_reset(3);
    for (int unsigned p = 0; p < NUM_PAGES; p++) begin
      ref_major[p] = cache_words[p][0][MAJOR_W-1:0];
      for (int unsigned j = 0; j < LINES_PER_PAGE; j++) begin
        ref_minor[p][j] = cache_words[p][word_of(j)][bit_of(j)+:MINOR_W];
      end
    end
    directed(CTR_OP_INCREMENT, 4, 50);
    generate_traffic = 1;
    run_cycles(5000);
    drain("after reset");
    compare_blocks("after reset");

    report();
    $finish;
  end

  task automatic report();
    int unsigned errors;
    errors = 0;
    for (int c = 0; c < NUM_CHECKS; c++) begin
      if (check_count[c] == 0) begin
        $error("%s: no checks ran", check_name[c]);
        errors++;
      end else if (check_errors[c] == 0) begin
        $display("PASS %s (%0d checks)", check_name[c], check_count[c]);
      end else begin
        $display("FAIL %s (%0d of %0d checks failed)", check_name[c], check_errors[c],
                 check_count[c]);
        errors++;
      end
    end
    $display("lookups %0d, increments %0d, overflows %0d, error answers %0d, prefetches %0d",
             lookups_done, increments_done, overflows_seen, errors_seen, prefetch_count);
    if (errors == 0) begin
      $display("PASS tb_ctr_mgr");
    end else begin
      $error("FAIL tb_ctr_mgr: %0d check groups failed", errors);
    end
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
