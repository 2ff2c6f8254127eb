// Reference model, clients and memory model of the metadata cache testbench
package meta_cache_tb_pkg;
  import bm_pkg::*;

  typedef logic [BEATS_PER_LINE-1:0][AXI_DATA_W-1:0] line_data_t;
  typedef logic [LINE_ADDR_W+1:0] use_key_t;

  localparam int unsigned NUM_TAGS = 2 ** META_TAG_W;
  localparam logic [META_TAG_W-1:0] PREFETCH_TAG = '1;
  localparam int unsigned FILL_IDS = NUM_MSHRS;
  localparam int unsigned ENG_IDS = 2 ** ENG_INDEX_W;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_word();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic bit is_node_op(meta_op_e op);
    return op == META_OP_PROBE || op == META_OP_PIN_PROBE || op == META_OP_INSERT
        || op == META_OP_PATCH || op == META_OP_UNPIN;
  endfunction

  // Every node line has a fixed level, 1 to 7, which its pinning probes carry
  function automatic logic [TREE_LEVEL_W-1:0] node_level(line_addr_t line);
    return TREE_LEVEL_W'(1 + line % 7);
  endfunction

  localparam int unsigned SLOT_W = $clog2(META_PIN_SLOTS);

  // Pin state of a walk slot as the node generator sees it
  typedef enum int {
    SLOT_FREE,
    SLOT_PENDING,
    SLOT_PINNED
  } slot_state_e;

  // Directed node operations give the miss bit they expect, or EITHER
  localparam int EITHER = 2;

  // Line contents, zero until written
  class line_store;
    line_data_t lines[line_addr_t];

    function line_data_t get(line_addr_t line);
      if (lines.exists(line)) return lines[line];
      return '0;
    endfunction

    function void put(line_addr_t line, line_data_t data);
      lines[line] = data;
    endfunction

    function void write_word(line_addr_t line, logic [BEAT_W-1:0] word, logic [1:0] wmask,
                             logic [AXI_DATA_W-1:0] wdata);
      line_data_t data;
      data = get(line);
      if (wmask[0]) data[word][TAG_W-1:0] = wdata[TAG_W-1:0];
      if (wmask[1]) data[word][AXI_DATA_W-1:TAG_W] = wdata[AXI_DATA_W-1:TAG_W];
      lines[line] = data;
    endfunction
  endclass

  // Expected contents and the rule that keeps cross-client expectations exact: a client writes a
  // line only while no other client has a request on it, and reads it only while no other client
  // has a write on it. Within one client the cache keeps per-line order, so anything goes.
  class scoreboard;
    line_store expected;
    int unsigned reads_out[use_key_t];
    int unsigned writes_out[use_key_t];
    int unsigned fill_errors[line_addr_t];
    bit read_errors_allowed;
    int unsigned errors;
    int unsigned checks;

    // Tree nodes as the cache may hold them. A node counts as held from its last insert word until
    // an answer shows it gone, and its words follow the inserts and patches that were answered.
    // Only the tree client touches node lines, and it gets its node answers in order.
    bit node_lines[line_addr_t];
    line_data_t node_data[line_addr_t];
    bit node_held[line_addr_t];
    bit insert_open;
    line_addr_t insert_line;
    int unsigned insert_words;
    line_data_t insert_data;

    // Pins as answered, and as the generator will have left them once its queue has gone out
    bit pin_valid[META_PIN_SLOTS];
    line_addr_t pin_line[META_PIN_SLOTS];
    slot_state_e slot_state[META_PIN_SLOTS];
    line_addr_t slot_line[META_PIN_SLOTS];

    // Patched nodes, which may leave through the eviction buffer, and lines surely in that buffer
    // (from the start of their update walk until their B)
    bit node_patched[line_addr_t];
    bit in_buffer[line_addr_t];
    int unsigned outstanding_answers;
    int unsigned pinned_patches;
    int unsigned unpins;

    function new();
      expected = new();
    endfunction

    function use_key_t key(line_addr_t line, int unsigned client);
      return {line, 2'(client)};
    endfunction

    function int unsigned count(int unsigned table_sel, line_addr_t line, int unsigned client);
      use_key_t k;
      k = key(line, client);
      if (table_sel == 0) return reads_out.exists(k) ? reads_out[k] : 0;
      return writes_out.exists(k) ? writes_out[k] : 0;
    endfunction

    function bit may_issue(line_addr_t line, int unsigned client, meta_op_e op);
      for (int unsigned c = 0; c < NUM_META_CLIENTS; c++) begin
        if (c == client) continue;
        if (count(1, line, c) != 0) return 0;
        if (op == META_OP_WRITE && count(0, line, c) != 0) return 0;
      end
      return 1;
    endfunction

    function void track(line_addr_t line, int unsigned client, meta_op_e op, int delta);
      use_key_t k;
      k = key(line, client);
      if (op == META_OP_READ) begin
        reads_out[k] = count(0, line, client) + delta;
      end else begin
        writes_out[k] = count(1, line, client) + delta;
      end
    endfunction

    function void fail(string message);
      errors++;
      $error("%s", message);
    endfunction

    function void forget_uses();
      reads_out.delete();
      writes_out.delete();
    endfunction

    function void node_forget();
      node_held.delete();
      insert_open = 0;
      in_buffer.delete();
      foreach (pin_valid[p]) begin
        pin_valid[p]  = 0;
        slot_state[p] = SLOT_FREE;
      end
    endfunction

    function bit held(line_addr_t line);
      return node_held.exists(line) && node_held[line];
    endfunction

    function bit pinned(line_addr_t line);
      foreach (pin_valid[p]) begin
        if (pin_valid[p] && pin_line[p] == line) return 1;
      end
      return 0;
    endfunction

    function bit buffered(line_addr_t line);
      return in_buffer.exists(line) && in_buffer[line];
    endfunction

    function void node_answer(meta_req_t request, meta_rsp_t rsp, int expect_miss);
      int need;
      string what;
      line_data_t data;
      int unsigned slot;
      line_addr_t line;
      bit reads;

      slot = int'(request.tag[SLOT_W-1:0]);
      line = request.line_addr;
      if (request.op == META_OP_PATCH && pin_valid[slot]) line = pin_line[slot];
      reads = request.op == META_OP_PROBE || request.op == META_OP_PIN_PROBE;
      what =
          $sformatf("%s of node %h word %0d slot %0d", request.op.name(), line, request.word, slot);
      need = EITHER;
      unique case (request.op)
        META_OP_INSERT: begin
          if (request.word != 0) begin
            need = (insert_open && insert_line == line
                    && insert_words == int'(request.word)) ? 0 : 1;
          end else if (pinned(line) || buffered(line)) begin
            need = 1;
          end
        end
        META_OP_PATCH: need = pin_valid[slot] ? 0 : 1;
        META_OP_UNPIN: need = 0;
        default: begin
          if (pinned(line)) need = 0;
          else if (!held(line) || buffered(line)) need = 1;
        end
      endcase
      checks++;
      if (need != EITHER && int'(rsp.miss) != need) begin
        fail($sformatf("%s answered miss %0d", what, rsp.miss));
      end
      if (expect_miss != EITHER && int'(rsp.miss) != expect_miss) begin
        fail($sformatf("%s answered miss %0d, the test expects %0d", what, rsp.miss, expect_miss));
      end
      if (rsp.rdata != '0 && (!reads || rsp.miss)) begin
        fail($sformatf("%s answered with data", what));
      end

      // Outstanding: surely set while a walk or write-back of the line runs, never on a line
      // that was never dirty, and never beside a hit
      if (request.op != META_OP_PATCH && request.op != META_OP_UNPIN) begin
        if (buffered(line) && !rsp.outstanding) begin
          fail($sformatf("%s not outstanding during its update walk or write-back", what));
        end
        if (rsp.outstanding && !(node_patched.exists(line) && node_patched[line])) begin
          fail($sformatf("%s outstanding, but the node was never dirty", what));
        end
        if (rsp.outstanding && !rsp.miss) begin
          fail($sformatf("%s hit a line that is outstanding", what));
        end
        outstanding_answers += int'(rsp.outstanding);
      end

      unique case (request.op)
        META_OP_PROBE, META_OP_PIN_PROBE: begin
          if (rsp.miss) begin
            node_held[line] = 0;
          end else if (held(line) && rsp.rdata != node_data[line][request.word]) begin
            fail($sformatf("%s read %h, expected %h", what, rsp.rdata, node_data[line][request.word]
                 ));
          end else if (!held(line)) begin
            fail($sformatf("%s hit a node that is not on chip", what));
          end
          if (request.op == META_OP_PIN_PROBE) begin
            if (pin_valid[slot]) fail($sformatf("%s while the slot holds a pin", what));
            pin_valid[slot] = !rsp.miss;
            pin_line[slot]  = line;
            if (slot_state[slot] == SLOT_PENDING) begin
              slot_state[slot] = rsp.miss ? SLOT_FREE : SLOT_PINNED;
              slot_line[slot]  = line;
            end
          end
        end
        META_OP_PATCH: begin
          if (!rsp.miss) begin
            data = node_data[line];
            if (request.wmask[0]) data[request.word][TAG_W-1:0] = request.wdata[TAG_W-1:0];
            if (request.wmask[1]) begin
              data[request.word][AXI_DATA_W-1:TAG_W] = request.wdata[AXI_DATA_W-1:TAG_W];
            end
            node_data[line] = data;
            node_patched[line] = 1;
            pinned_patches++;
          end
          pin_valid[slot] = 0;
        end
        META_OP_UNPIN: begin
          unpins += int'(pin_valid[slot]);
          pin_valid[slot] = 0;
        end
        default: begin
          if (request.word == 0) begin
            insert_open = !rsp.miss;
            if (!rsp.miss) begin
              node_held[line] = 0;
              insert_line = line;
              insert_words = 1;
              insert_data[0] = request.wdata;
            end
          end else if (rsp.miss) begin
            insert_open = 0;
          end else begin
            insert_data[request.word] = request.wdata;
            insert_words++;
            if (insert_words == BEATS_PER_LINE) begin
              insert_open = 0;
              node_held[line] = 1;
              node_data[line] = insert_data;
            end
          end
        end
      endcase
    endfunction
  endclass

  // One client: random or directed requests, and a check of every response
  class meta_client;
    int unsigned index;
    scoreboard sb;
    line_addr_t pool[$];
    meta_class_e line_cls[line_addr_t];

    bit valid;
    meta_req_t req;
    bit out_valid[NUM_TAGS];
    meta_req_t out_req[NUM_TAGS];
    logic [AXI_DATA_W-1:0] out_expect[NUM_TAGS];
    int unsigned outstanding;
    int unsigned to_issue;
    meta_req_t directed[$];
    meta_req_t node_queue[$];
    int node_expect[$];
    int out_expect_miss[NUM_TAGS];
    line_addr_t node_pool[$];
    int unsigned node_percent;
    int unsigned issue_percent;
    int unsigned max_outstanding;
    bit reads_only;

    int unsigned reads;
    int unsigned writes;
    int unsigned prefetches;
    int unsigned node_ops;
    int unsigned responses;
    int unsigned error_responses;
    longint offered_at[NUM_TAGS];
    longint cycle;
    int unsigned fastest_read;

    function new(int unsigned index, scoreboard sb);
      this.index = index;
      this.sb = sb;
      issue_percent = 50;
      max_outstanding = 8;
      fastest_read = '1;
      forget();
    endfunction

    function void forget();
      valid = 0;
      outstanding = 0;
      to_issue = 0;
      directed.delete();
      node_queue.delete();
      node_expect.delete();
      foreach (out_valid[t]) out_valid[t] = 0;
    endfunction

    // Plain traffic sees MAC lines and counter blocks only, because a dirty node is an error
    function meta_class_e class_of(line_addr_t line);
      return (line % 3 == 1) ? META_CLASS_CTR : META_CLASS_MAC;
    endfunction

    function void on_accept();
      valid = 0;
    endfunction

    function void on_response(meta_rsp_t rsp);
      meta_req_t request;
      responses++;
      if (!out_valid[rsp.tag]) begin
        sb.fail($sformatf("client %0d: response with tag %0d that has no request", index, rsp.tag));
        return;
      end
      request = out_req[rsp.tag];
      if (is_node_op(request.op)) begin
        if (rsp.err) sb.fail($sformatf("client %0d: error answer to a node operation", index));
        sb.node_answer(request, rsp, out_expect_miss[rsp.tag]);
        out_valid[rsp.tag] = 0;
        outstanding--;
        return;
      end
      sb.checks++;
      if (rsp.miss) sb.fail($sformatf("client %0d: miss set on a plain response", index));
      if (rsp.err) begin
        error_responses++;
        if (!sb.read_errors_allowed || request.op != META_OP_READ || !sb.fill_errors.exists(
                request.line_addr
            )) begin
          sb.fail($sformatf(
                  "client %0d: error response for line %h op %s",
                  index,
                  request.line_addr,
                  request.op.name()
                  ));
        end else if (rsp.rdata != '0) begin
          sb.fail($sformatf("client %0d: error response with data", index));
        end
      end else if (request.op == META_OP_READ && rsp.rdata != out_expect[rsp.tag]) begin
        sb.fail($sformatf(
                "client %0d: line %h word %0d read %h, expected %h",
                index,
                request.line_addr,
                request.word,
                rsp.rdata,
                out_expect[rsp.tag]
                ));
      end
      if (request.op == META_OP_READ && !rsp.err && cycle - offered_at[rsp.tag] < fastest_read) begin
        fastest_read = int'(cycle - offered_at[rsp.tag]);
      end
      sb.track(request.line_addr, index, request.op, -1);
      out_valid[rsp.tag] = 0;
      outstanding--;
    endfunction

    // A node operation keeps its walk slot in the low tag bits
    function bit free_tag(output logic [META_TAG_W-1:0] tag, input int slot = -1);
      int unsigned start;
      start = $urandom_range(NUM_TAGS - 2, 0);
      for (int unsigned k = 0; k < NUM_TAGS - 1; k++) begin
        int unsigned t;
        t = (start + k) % (NUM_TAGS - 1);
        if (slot >= 0 && t % META_PIN_SLOTS != slot) continue;
        if (!out_valid[t]) begin
          tag = META_TAG_W'(t);
          return 1;
        end
      end
      return 0;
    endfunction

    // Expected values are taken when a request is first offered, which is its place in this
    // client's order
    function void offer(meta_req_t request, int expect_miss = EITHER);
      valid = 1;
      req   = request;
      if (request.op == META_OP_PREFETCH) begin
        prefetches++;
        return;
      end
      out_valid[request.tag] = 1;
      out_req[request.tag] = request;
      offered_at[request.tag] = cycle;
      outstanding++;
      if (is_node_op(request.op)) begin
        out_expect_miss[request.tag] = expect_miss;
        node_ops++;
        return;
      end
      sb.track(request.line_addr, index, request.op, 1);
      if (request.op == META_OP_READ) begin
        reads++;
        out_expect[request.tag] = sb.expected.get(request.line_addr) [request.word];
      end else begin
        writes++;
        sb.expected.write_word(request.line_addr, request.word, request.wmask, request.wdata);
      end
    endfunction

    function meta_req_t make(line_addr_t line, meta_op_e op);
      meta_req_t request;
      request.op = op;
      request.cls = class_of(line);
      request.line_addr = line;
      request.word = BEAT_W'($urandom_range(BEATS_PER_LINE - 1, 0));
      request.wmask = 2'($urandom_range(3, 1));
      request.wdata = (op == META_OP_WRITE) ? random_word() : '0;
      request.tag = PREFETCH_TAG;
      return request;
    endfunction

    // The slot waits in the tag until the request goes out. A pinning probe carries the level.
    function meta_req_t make_node(line_addr_t line, meta_op_e op, logic [BEAT_W-1:0] word,
                                  logic [1:0] wmask, logic [AXI_DATA_W-1:0] wdata, int slot = 0);
      meta_req_t request;
      request.op = op;
      request.cls = META_CLASS_TREE;
      request.line_addr = line;
      request.word = word;
      request.wmask = wmask;
      request.wdata = wdata;
      if (op == META_OP_PIN_PROBE) request.wdata[TREE_LEVEL_W-1:0] = node_level(line);
      request.tag = META_TAG_W'(slot);
      return request;
    endfunction

    function void queue_node(meta_req_t request, int expect_miss);
      int unsigned slot;
      slot = int'(request.tag[SLOT_W-1:0]);
      if (request.op == META_OP_PIN_PROBE) begin
        sb.slot_state[slot] = SLOT_PENDING;
      end else if (request.op == META_OP_PATCH || request.op == META_OP_UNPIN) begin
        sb.slot_state[slot] = SLOT_FREE;
      end
      node_queue.push_back(request);
      node_expect.push_back(expect_miss);
    endfunction

    // A slot that holds a pin lets it go, by a patch or an unpin
    function void queue_release(int unsigned slot);
      line_addr_t line;
      line = sb.slot_line[slot];
      if (chance(70)) begin
        // Now and then the patch names another line, which the cache must ignore
        if (chance(20)) line = node_pool[$urandom_range(node_pool.size()-1, 0)];
        queue_node(make_node(
                   line,
                   META_OP_PATCH,
                   BEAT_W'($urandom_range(
                       BEATS_PER_LINE - 1, 0
                   )),
                   2'($urandom_range(
                       3, 1
                   )),
                   random_word(),
                   slot
                   ), 0);
      end else begin
        queue_node(make_node(line, META_OP_UNPIN, '0, 2'b00, '0, slot), 0);
      end
    endfunction

    function bit pins_held();
      foreach (sb.slot_state[p]) begin
        if (sb.slot_state[p] != SLOT_FREE) return 1;
      end
      return 0;
    endfunction

    // A random node operation of a random slot. Inserts go out as four words back to back, and
    // now and then one stops after two words, which the cache must shrug off. A slot with a pin
    // mostly lets it go, and a slot whose pinning probe is still open sends no pin operation.
    function void queue_random_node();
      line_addr_t  line;
      int unsigned roll;
      int unsigned words;
      int unsigned slot;
      slot = $urandom_range(META_PIN_SLOTS - 1, 0);
      line = node_pool[$urandom_range(node_pool.size()-1, 0)];
      roll = $urandom_range(99, 0);
      if (sb.slot_state[slot] == SLOT_PINNED && roll < 60) begin
        queue_release(slot);
      end else if (roll < 35) begin
        words = chance(5) ? 2 : BEATS_PER_LINE;
        for (int unsigned w = 0; w < words; w++) begin
          queue_node(make_node(line, META_OP_INSERT, BEAT_W'(w), 2'b11, random_word(), slot),
                     EITHER);
        end
      end else if (roll < 60 || sb.slot_state[slot] != SLOT_FREE) begin
        queue_node(
            make_node(
            line, META_OP_PROBE, BEAT_W'($urandom_range(BEATS_PER_LINE - 1, 0)), 2'b00, '0, slot),
            EITHER);
      end else if (roll < 90) begin
        queue_node(make_node(
                   line,
                   META_OP_PIN_PROBE,
                   BEAT_W'($urandom_range(
                       BEATS_PER_LINE - 1, 0
                   )),
                   2'b00,
                   random_word(),
                   slot
                   ), EITHER);
      end else if (roll < 95) begin
        queue_node(make_node(
                   line,
                   META_OP_PATCH,
                   BEAT_W'($urandom_range(
                       BEATS_PER_LINE - 1, 0
                   )),
                   2'($urandom_range(
                       3, 1
                   )),
                   random_word(),
                   slot
                   ), 1);
      end else begin
        queue_node(make_node(line, META_OP_UNPIN, '0, 2'b00, '0, slot), 0);
      end
    endfunction

    function void plan();
      meta_req_t request;
      logic [META_TAG_W-1:0] tag;
      int unsigned roll;
      int expect_miss;
      if (valid) return;

      // Node operations leave back to back, without waiting for answers
      if (node_queue.size() > 0) begin
        if (!free_tag(tag, int'(node_queue[0].tag[SLOT_W-1:0]))) return;
        request = node_queue.pop_front();
        expect_miss = node_expect.pop_front();
        request.tag = tag;
        offer(request, expect_miss);
        return;
      end

      // Pins never outlive the random traffic, or misses in their sets would wait for good
      if (to_issue == 0 && node_pool.size() > 0) begin
        foreach (sb.slot_state[p]) begin
          if (sb.slot_state[p] == SLOT_PINNED) begin
            queue_release(p);
            return;
          end
        end
      end

      if (directed.size() > 0) begin
        if (outstanding != 0) return;
        request = directed[0];
        if (request.op != META_OP_PREFETCH) begin
          if (!free_tag(tag)) return;
          request.tag = tag;
        end
        void'(directed.pop_front());
        offer(request);
        return;
      end

      if (to_issue == 0 || outstanding >= max_outstanding || !chance(issue_percent)) return;
      if (node_pool.size() > 0 && chance(node_percent)) begin
        queue_random_node();
        to_issue--;
        return;
      end
      roll = $urandom_range(99, 0);
      request = make(
          pool[$urandom_range(
              pool.size()-1, 0
          )],
          (roll < 10) ? META_OP_PREFETCH : (reads_only || roll < 55) ? META_OP_READ : META_OP_WRITE
      );
      if (!sb.may_issue(request.line_addr, index, request.op)) return;
      if (request.op != META_OP_PREFETCH) begin
        if (!free_tag(tag)) return;
        request.tag = tag;
      end
      to_issue--;
      offer(request);
    endfunction
  endclass

  typedef struct {
    logic [ENG_INDEX_W-1:0] index;
    line_addr_t line;
    line_data_t data;
    bit err;
    int unsigned err_beat;
    longint due;
  } fill_t;

  typedef struct {
    logic [ENG_INDEX_W-1:0] index;
    line_addr_t line;
    line_data_t data;
    int unsigned beats;
    longint due;
  } write_t;

  typedef struct {
    fault_type_e fault_type;
    line_addr_t  line;
  } fault_expect_t;

  typedef struct {
    logic [EVICT_ENTRY_W-1:0] entry;
    line_addr_t line;
    logic [TREE_LEVEL_W-1:0] level;
    line_data_t data;
    int unsigned beats;
    longint due;
  } update_t;

  // Memory on the engine ports: random ready, latency and beat gaps, no read interleaving. It
  // also stands in for the tree engine: counter-block fills come back on the tree port, and up to
  // four update walks take their streamed lines and finish in any order after a random delay. The
  // tree engine reports its own failed fills, so those expect no fault from the cache.
  class meta_memory;
    virtual meta_cache_if vif;
    scoreboard sb;
    line_store mem;

    fill_t fills[$];
    bit burst_active;
    fill_t burst;
    int unsigned burst_beat;
    write_t writes[$];
    write_t responses[$];
    bit fill_busy[ENG_IDS];
    bit write_busy[ENG_IDS];
    int unsigned write_lines[line_addr_t];
    fault_expect_t faults[$];

    int unsigned ar_percent;
    int unsigned aw_percent;
    int unsigned w_percent;
    int unsigned beat_percent;
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned read_error_percent;
    int unsigned write_error_percent;

    bit ar_ready;
    bit aw_ready;
    bit w_ready;
    bit r_valid;
    eng_r_t r;
    bit b_valid;
    eng_b_t b;

    int unsigned fills_done;
    int unsigned writebacks_done;

    fill_t walks[$];
    bit walk_active;
    fill_t walk;
    int unsigned walk_beat;
    bit walk_mshr_busy[NUM_MSHRS];
    bit verify_ready;
    bit tree_fill_valid;
    eng_r_t tree_fill;
    bit update_ready;
    update_t updates[$];
    bit update_hold;
    bit update_done;
    logic [EVICT_ENTRY_W-1:0] update_entry;
    // The next update walk to end asks for its entry to be held for walk slot 0
    bit keep_next;
    bit update_keep;
    line_data_t walked[line_addr_t];
    logic [TREE_LEVEL_W-1:0] update_levels[$];
    int unsigned verify_walks;
    int unsigned update_walks;
    int unsigned node_walks;
    int unsigned free_pulses;

    function new(virtual meta_cache_if vif, scoreboard sb);
      this.vif = vif;
      this.sb = sb;
      mem = new();
      ar_percent = 70;
      aw_percent = 70;
      w_percent = 70;
      beat_percent = 80;
      latency_min = 2;
      latency_max = 30;
      forget();
    endfunction

    // A reset of the memory side drops everything in flight, written data included
    function void forget();
      fills.delete();
      writes.delete();
      responses.delete();
      write_lines.delete();
      faults.delete();
      burst_active = 0;
      walks.delete();
      walk_active = 0;
      foreach (walk_mshr_busy[i]) walk_mshr_busy[i] = 0;
      updates.delete();
      update_levels.delete();
      walked.delete();
      verify_ready = 0;
      tree_fill_valid = 0;
      update_ready = 0;
      update_done = 0;
      update_keep = 0;
      keep_next = 0;
      foreach (fill_busy[i]) fill_busy[i] = 0;
      foreach (write_busy[i]) write_busy[i] = 0;
      ar_ready = 0;
      aw_ready = 0;
      w_ready  = 0;
      r_valid  = 0;
      b_valid  = 0;
    endfunction

    function bit quiet();
      return fills.size() == 0 && !burst_active && writes.size() == 0 && responses.size() == 0
          && walks.size() == 0 && !walk_active && updates.size() == 0;
    endfunction

    function void check_fault(fault_t fault);
      for (int i = 0; i < faults.size(); i++) begin
        if (faults[i].fault_type == fault.fault_type &&
            {faults[i].line, LINE_OFFSET_W'(0)} == fault.addr) begin
          if (fault.fatal != (fault.fault_type == FAULT_META_WRITE)) begin
            sb.fail($sformatf("fault %s with fatal %0d", fault.fault_type.name(), fault.fatal));
          end
          faults.delete(i);
          return;
        end
      end
      sb.fail($sformatf("unexpected fault %s at %h", fault.fault_type.name(), fault.addr));
    endfunction

    function void sample (longint cycle);
      fill_t fill;
      if (vif.ar_valid && vif.ar_ready) begin
        fill.index = vif.ar.index;
        fill.line  = vif.ar.line_addr;
        if (int'(fill.index) >= FILL_IDS || fill_busy[fill.index]) begin
          sb.fail($sformatf("fill with index %0d", fill.index));
        end
        if (write_lines.exists(fill.line) && write_lines[fill.line] != 0) begin
          sb.fail($sformatf("fill of line %h while its write-back is in flight", fill.line));
        end
        fill_busy[fill.index] = 1;
        fill.data = mem.get(fill.line);
        fill.err = chance(read_error_percent);
        fill.err_beat = $urandom_range(BEATS_PER_LINE - 1, 0);
        fill.due = cycle + longint'($urandom_range(latency_max, latency_min));
        fills.push_back(fill);
      end

      if (vif.verify_valid && vif.verify_ready) begin
        fill.index = ENG_INDEX_W'(vif.verify_mshr);
        fill.line  = vif.verify_line;
        if (walk_mshr_busy[vif.verify_mshr]) begin
          sb.fail($sformatf("second verify walk for miss register %0d", vif.verify_mshr));
        end
        if (write_lines.exists(fill.line) && write_lines[fill.line] != 0) begin
          sb.fail($sformatf("verify walk of line %h while its write-back is in flight", fill.line));
        end
        if (fill.line % 3 != META_CLASS_CTR) begin
          sb.fail($sformatf("verify walk of line %h, which is no counter block", fill.line));
        end
        walk_mshr_busy[vif.verify_mshr] = 1;
        fill.data = mem.get(fill.line);
        fill.err = chance(read_error_percent);
        fill.err_beat = $urandom_range(BEATS_PER_LINE - 1, 0);
        fill.due = cycle + longint'($urandom_range(latency_max, latency_min));
        walks.push_back(fill);
        verify_walks++;
      end

      if (vif.evict_free) free_pulses++;

      // The newest walk takes the line beats, and the next offer waits for all four
      if (vif.update_valid && vif.update_ready) begin
        update_t update;
        update.entry = vif.update_entry;
        update.line  = vif.update_line;
        update.level = vif.update_level;
        update.beats = 0;
        update.due   = 0;
        if (updates.size() > 0 && updates[$].beats != BEATS_PER_LINE) begin
          sb.fail("update walk offered while the last line is still streaming");
        end
        foreach (updates[u]) begin
          if (updates[u].entry == update.entry || updates[u].line == update.line) begin
            sb.fail($sformatf("second update walk for entry %0d line %h", update.entry, update.line
                    ));
          end
        end
        if (sb.node_lines.exists(update.line)) begin
          if (update.level != node_level(update.line)) begin
            sb.fail($sformatf(
                    "update walk of node %h at level %0d, expected %0d",
                    update.line,
                    update.level,
                    node_level(
                        update.line
                    )
                    ));
          end
          if (!(sb.node_patched.exists(update.line) && sb.node_patched[update.line])) begin
            sb.fail($sformatf("update walk of node %h, which was never patched", update.line));
          end
          node_walks++;
        end else if (update.line % 3 != META_CLASS_CTR || update.level != 0) begin
          sb.fail($sformatf("update walk of line %h at level %0d", update.line, update.level));
        end
        sb.in_buffer[update.line] = 1;
        updates.push_back(update);
        update_levels.push_back(update.level);
        update_walks++;
      end

      if (vif.line_valid) begin
        if (updates.size() == 0 || updates[$].beats == BEATS_PER_LINE) begin
          sb.fail("line beat without an update walk");
        end else begin
          update_t update;
          update = updates[$];
          update.data[update.beats] = vif.line_data;
          update.beats++;
          if (update.beats == BEATS_PER_LINE) begin
            update.due = cycle + longint'($urandom_range(latency_max, latency_min));
            if (sb.node_lines.exists(update.line)) begin
              if (update.data != sb.node_data[update.line]) begin
                sb.fail($sformatf(
                        "node %h streamed %h, expected %h",
                        update.line,
                        update.data,
                        sb.node_data[update.line]
                        ));
              end
              sb.node_held[update.line] = 0;
            end
          end
          updates[$] = update;
        end
      end

      if (vif.aw_valid && vif.aw_ready) begin
        write_t write;
        write.index = vif.aw.index;
        write.line  = vif.aw.line_addr;
        write.beats = 0;
        if ((sb.node_lines.exists(
                write.line
            ) || write.line % 3 == META_CLASS_CTR) && !walked.exists(
                write.line
            )) begin
          sb.fail($sformatf("line %h written back without an update walk", write.line));
        end
        if (int'(write.index) < FILL_IDS || write_busy[write.index]) begin
          sb.fail($sformatf("write-back with index %0d", write.index));
        end
        if (write_lines.exists(write.line) && write_lines[write.line] != 0) begin
          sb.fail($sformatf("second write-back of line %h in flight", write.line));
        end
        write_busy[write.index] = 1;
        write_lines[write.line] = 1;
        writes.push_back(write);
      end

      if (vif.w_valid && vif.w_ready) begin
        write_t write;
        write = writes[0];
        write.data[write.beats] = vif.w.data;
        if (vif.w.last != (write.beats == BEATS_PER_LINE - 1)) begin
          sb.fail($sformatf("write-back beat %0d with last %0d", write.beats, vif.w.last));
        end
        write.beats++;
        if (write.beats == BEATS_PER_LINE && walked.exists(write.line)) begin
          if (walked[write.line] != write.data) begin
            sb.fail($sformatf("line %h written back unlike its update walk", write.line));
          end
          walked.delete(write.line);
        end
        if (write.beats == BEATS_PER_LINE) begin
          write.due = cycle + longint'($urandom_range(latency_max, latency_min));
          responses.push_back(write);
          void'(writes.pop_front());
        end else begin
          writes[0] = write;
        end
      end
    endfunction

    function void plan(longint cycle);
      ar_ready = chance(ar_percent);
      aw_ready = chance(aw_percent);
      w_ready  = writes.size() > 0 && chance(w_percent);

      // Read data, one burst at a time
      r_valid  = 0;
      if (!burst_active && fills.size() > 0) begin
        int unsigned pick;
        pick = $urandom_range(fills.size() - 1, 0);
        if (fills[pick].due <= cycle) begin
          burst = fills[pick];
          fills.delete(pick);
          burst_active = 1;
          burst_beat   = 0;
        end
      end
      if (burst_active && chance(beat_percent)) begin
        r_valid = 1;
        r.index = burst.index;
        // A failed burst carries junk, so a line installed from it reads wrong
        r.data  = burst.err ? random_word() : burst.data[burst_beat];
        r.beat  = BEAT_W'(burst_beat);
        r.last  = (burst_beat == BEATS_PER_LINE - 1);
        r.resp  = (burst.err && burst_beat == burst.err_beat) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        burst_beat++;
        if (burst_beat == BEATS_PER_LINE) begin
          burst_active = 0;
          fill_busy[burst.index] = 0;
          fills_done++;
          if (burst.err) begin
            fault_expect_t fault;
            fault.fault_type = FAULT_META_READ;
            fault.line = burst.line;
            faults.push_back(fault);
            sb.fill_errors[burst.line] = 1;
          end
        end
      end

      // Tree port: verified fills in the cycles without a memory beat, and update walks
      verify_ready = chance(ar_percent);
      update_ready = !update_hold && updates.size() < META_PIN_SLOTS && chance(aw_percent);
      tree_fill_valid = 0;
      if (!walk_active && walks.size() > 0 && walks[0].due <= cycle) begin
        walk = walks.pop_front();
        walk_active = 1;
        walk_beat = 0;
      end
      if (walk_active && !r_valid && chance(beat_percent)) begin
        tree_fill_valid = 1;
        tree_fill.index = walk.index;
        tree_fill.data  = walk.err ? random_word() : walk.data[walk_beat];
        tree_fill.beat  = BEAT_W'(walk_beat);
        tree_fill.last  = (walk_beat == BEATS_PER_LINE - 1);
        tree_fill.resp  = walk.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        walk_beat++;
        if (walk_beat == BEATS_PER_LINE) begin
          walk_active = 0;
          walk_mshr_busy[walk.index] = 0;
          fills_done++;
          if (walk.err) sb.fill_errors[walk.line] = 1;
        end
      end
      update_done = 0;
      update_keep = 0;
      if (updates.size() > 0) begin
        int unsigned pick;
        pick = $urandom_range(updates.size() - 1, 0);
        if (updates[pick].beats == BEATS_PER_LINE && updates[pick].due <= cycle) begin
          update_done = 1;
          update_keep = keep_next;
          keep_next = 0;
          update_entry = updates[pick].entry;
          walked[updates[pick].line] = updates[pick].data;
          updates.delete(pick);
        end
      end

      // Write responses; the data lands whatever the response says
      b_valid = 0;
      if (responses.size() > 0 && responses[0].due <= cycle) begin
        write_t write;
        write   = responses.pop_front();
        b_valid = 1;
        b.index = write.index;
        b.resp  = chance(write_error_percent) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        mem.put(write.line, write.data);
        write_busy[write.index]  = 0;
        write_lines[write.line]  = 0;
        sb.in_buffer[write.line] = 0;
        writebacks_done++;
        if (b.resp != AXI_RESP_OKAY) begin
          fault_expect_t fault;
          fault.fault_type = FAULT_META_WRITE;
          fault.line = write.line;
          faults.push_back(fault);
        end
      end
    endfunction
  endclass

  // Clients, memory and checks, stepped once a clock edge
  class meta_env;
    virtual meta_cache_if vif;
    scoreboard sb;
    meta_client clients[NUM_META_CLIENTS];
    meta_memory memory;
    longint cycle;

    function new(virtual meta_cache_if vif);
      this.vif = vif;
      sb = new();
      memory = new(vif, sb);
      foreach (clients[c]) clients[c] = new(c, sb);
    endfunction

    function int unsigned outstanding();
      int unsigned total;
      total = 0;
      foreach (clients[c]) total += clients[c].outstanding + clients[c].valid;
      return total;
    endfunction

    function bit clients_done();
      foreach (clients[c]) begin
        if (clients[c].to_issue != 0 || clients[c].directed.size() != 0 ||
            clients[c].node_queue.size() != 0 ||
            (clients[c].node_pool.size() != 0 && clients[c].pins_held())) begin
          return 0;
        end
      end
      return outstanding() == 0;
    endfunction

    // The testbench works between edges: it plans what to present at the next edge, drives it,
    // and then resolves that edge's handshakes against the cache outputs, which never depend
    // on its inputs within a cycle.
    function void plan();
      cycle++;
      if (!vif.rst_n) return;
      foreach (clients[c]) begin
        clients[c].cycle = cycle;
        clients[c].plan();
      end
      memory.plan(cycle);
    endfunction

    function void resolve();
      if (!vif.rst_n) return;
      if (vif.fault_valid) memory.check_fault(vif.fault);
      foreach (clients[c]) begin
        if (vif.rsp_valid[c]) clients[c].on_response(vif.rsp[c]);
        if (vif.req_valid[c] && vif.req_ready[c]) clients[c].on_accept();
      end
      memory.sample(cycle);
    endfunction

    // After a reset the cache holds nothing, so reads return what memory holds
    function void forget();
      foreach (clients[c]) clients[c].forget();
      memory.forget();
      sb.forget_uses();
      sb.node_forget();
      sb.expected.lines = memory.mem.lines;
    endfunction
  endclass

endpackage
