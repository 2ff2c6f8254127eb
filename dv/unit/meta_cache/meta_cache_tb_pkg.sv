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

  typedef class victim_model;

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
    victim_model victims;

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
        if (fill.err && victims != null) victims.lose_line(fill.line);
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
        if (fill.err && victims != null) victims.lose_line(fill.line);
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
          if (keep_next && victims != null) victims.hold(updates[pick].line);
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
        if (victims != null) victims.written(write.line, cycle);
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

  // A request leaving the decision stage and what the cache did with it
  typedef struct {
    meta_kind_e kind;
    meta_req_t req;
    bit install;
    bit alloc;
    bit take;
    bit hit;
    bit replay;
    bit merge;
    bit bounce;
    bit insert;
    bit evict;
    bit patch;
    bit pin;
    int victim_way;
    int insert_way;
  } decision_t;

  // One set of the victim model. The pseudo-LRU tree is kept as the older half and the older way
  // of each pair. A flush or reset leaves these bits unknown until a touch sets them, so each has a
  // known flag.
  typedef struct {
    bit valid[META_WAYS];
    bit dirty[META_WAYS];
    bit owned[META_WAYS];
    bit reserved[META_WAYS];
    int unsigned pins[META_WAYS];
    meta_class_e cls[META_WAYS];
    line_addr_t line[META_WAYS];
    bit older_half;
    bit older_in_pair[2];
    bit half_known;
    bit pair_known[2];
  } set_model_t;

  localparam int NO_WAY = -1;

  typedef enum int {
    STEP_FREE,
    STEP_CLEAN_MAC,
    STEP_MAC,
    STEP_SPARE,
    STEP_PLRU,
    STEP_CLEAN_FOR_ROOM,
    STEP_WAIT,
    STEP_INSERT_FREE,
    STEP_INSERT_SPARE,
    STEP_INSERT_DROP,
    NUM_STEPS
  } victim_step_e;

  function automatic string step_name(int step);
    victim_step_e value;
    value = victim_step_e'(step);
    return value.name();
  endfunction

  function automatic int plru_way(set_model_t set);
    return 2 * int'(set.older_half) + int'(set.older_in_pair[set.older_half]);
  endfunction

  function automatic bit way_usable(set_model_t set, int way);
    return !set.owned[way] && !set.reserved[way] && set.pins[way] == 0;
  endfunction

  function automatic bit way_clean(set_model_t set, int way);
    return way_usable(set, way) && set.valid[way] && !set.dirty[way];
  endfunction

  function automatic bit way_mac(set_model_t set, int way);
    return way_usable(set, way) && set.valid[way] && set.cls[way] == META_CLASS_MAC;
  endfunction

  function automatic int lowest_mac(set_model_t set, bit clean_only);
    for (int w = 0; w < META_WAYS; w++) begin
      if (way_mac(set, w) && !(clean_only && set.dirty[w])) return w;
    end
    return NO_WAY;
  endfunction

  // Spare way: clean, usable and not the most recently used. The three candidates, from the
  // pseudo-LRU end, are exactly the ways other than the most recently used one.
  function automatic int spare_way(set_model_t set);
    int order[3];
    order[0] = plru_way(set);
    order[1] = order[0] ^ 1;
    order[2] = 2 * int'(!set.older_half) + int'(set.older_in_pair[!set.older_half]);
    foreach (order[k]) begin
      if (way_clean(set, order[k])) return order[k];
    end
    return NO_WAY;
  endfunction

  // Victim of a miss, or of a verify walk's insert when insert_only is set. Room says that an
  // eviction entry is free. A dirty way is returned without room only when the set has no usable
  // clean line, and the step is then STEP_WAIT.
  function automatic int choose_victim(set_model_t set, bit room, bit insert_only,
                                       output victim_step_e step);
    int plru;
    int choice;
    int clean;

    // Free way
    for (int w = 0; w < META_WAYS; w++) begin
      if (way_usable(set, w) && !set.valid[w]) begin
        step = insert_only ? STEP_INSERT_FREE : STEP_FREE;
        return w;
      end
    end

    if (insert_only) begin
      choice = spare_way(set);
      step = (choice == NO_WAY) ? STEP_INSERT_DROP : STEP_INSERT_SPARE;
      return choice;
    end

    // Clean MAC line
    plru = plru_way(set);
    choice = lowest_mac(set, 1);
    if (choice != NO_WAY) begin
      step = STEP_CLEAN_MAC;
      return (way_mac(set, plru) && !set.dirty[plru]) ? plru : choice;
    end

    // Dirty MAC line, spare way, pseudo-LRU way
    choice = lowest_mac(set, 0);
    step = STEP_MAC;
    if (choice != NO_WAY) begin
      if (way_mac(set, plru)) choice = plru;
    end else begin
      choice = spare_way(set);
      step = STEP_SPARE;
    end
    if (choice == NO_WAY) begin
      step = STEP_PLRU;
      if (way_usable(set, plru)) begin
        choice = plru;
      end else begin
        for (int w = META_WAYS - 1; w >= 0; w--) if (way_usable(set, w)) choice = w;
      end
    end
    if (choice == NO_WAY) begin
      step = STEP_WAIT;
      return NO_WAY;
    end

    // No free entry for a dirty choice
    if (set.dirty[choice] && !room) begin
      clean = spare_way(set);
      for (int w = 0; w < META_WAYS && clean == NO_WAY; w++) begin
        if (way_clean(set, w)) clean = w;
      end
      if (clean != NO_WAY) begin
        step = STEP_CLEAN_FOR_ROOM;
        return clean;
      end
      step = STEP_WAIT;
    end
    return choice;
  endfunction

  function automatic void touch(ref set_model_t set, input int way);
    set.older_half = !way[1];
    set.older_in_pair[way[1]] = !way[0];
    set.half_known = 1;
    set.pair_known[way[1]] = 1;
  endfunction

  // A line in the eviction buffer. An entry frees a few cycles after its B, or by the install of
  // a line taken back from it, and until then the model cannot tell whether the decision stage
  // sees it free.
  typedef struct {
    line_addr_t line;
    bit held;
    bit leaving;
    longint free_at;
  } entry_model_t;

  localparam longint ENTRY_SETTLE = 6;
  localparam longint TAKE_PENDING = 64'h7fff_ffff_ffff_ffff;

  typedef enum int {
    ROOM_NONE,
    ROOM_FREE,
    ROOM_UNSURE
  } room_e;

  // Victim model. It follows each request that leaves the decision stage and keeps every set's
  // lines, dirty bits, owners, pins and pseudo-LRU tree. A way becomes the most recently used when
  // a request reads or writes it: a hit, a replay, a node probe, pin or patch, and the miss or
  // insert that takes it. Installs and prefetch hits do not touch it. Each miss, take-back and
  // node insert is checked against the way that the replacement rule gives. Unknown tree bits and
  // an unsure free entry are tried both ways. A set behind a failed fill, and every set at the
  // fail state, is dropped from the model until the next flush or reset.
  class victim_model;
    scoreboard sb;
    int unsigned set_w;
    set_model_t sets[int unsigned];
    bit lost[int unsigned];
    entry_model_t entries[$];
    bit take_dirty[line_addr_t];
    int unsigned waiters[line_addr_t];

    bit pin_valid[META_PIN_SLOTS];
    int unsigned pin_set[META_PIN_SLOTS];
    int pin_way[META_PIN_SLOTS];

    bit insert_open;
    int unsigned insert_set;
    int insert_way;
    line_addr_t insert_line;
    int unsigned insert_next;
    bit moved_insert;

    int unsigned predicted;
    int unsigned steps[NUM_STEPS];

    function new(scoreboard sb, int unsigned set_w);
      this.sb = sb;
      this.set_w = set_w;
      forget();
    endfunction

    function void forget();
      sets.delete();
      lost.delete();
      entries.delete();
      take_dirty.delete();
      waiters.delete();
      foreach (pin_valid[p]) pin_valid[p] = 0;
      insert_open  = 0;
      moved_insert = 0;
    endfunction

    function void lose_all();
      foreach (sets[s]) lost[s] = 1;
      entries.delete();
    endfunction

    function void lose_line(line_addr_t line);
      lost[set_of(line)] = 1;
    endfunction

    function int unsigned set_of(line_addr_t line);
      return int'(line & ((line_addr_t'(1) << set_w) - 1));
    endfunction

    function set_model_t get(int unsigned index);
      set_model_t set;
      if (sets.exists(index)) return sets[index];
      foreach (set.valid[w]) begin
        set.valid[w] = 0;
        set.dirty[w] = 0;
        set.owned[w] = 0;
        set.reserved[w] = 0;
        set.pins[w] = 0;
        set.cls[w] = META_CLASS_MAC;
        set.line[w] = '0;
      end
      set.older_half = 0;
      set.older_in_pair[0] = 0;
      set.older_in_pair[1] = 0;
      set.half_known = 0;
      set.pair_known[0] = 0;
      set.pair_known[1] = 0;
      return set;
    endfunction

    function int find(set_model_t set, line_addr_t line);
      for (int w = 0; w < META_WAYS; w++) begin
        if (set.valid[w] && set.line[w] == line) return w;
      end
      return NO_WAY;
    endfunction

    function string describe(set_model_t set);
      string text;
      text = "";
      for (int w = 0; w < META_WAYS; w++) begin
        text = {
          text,
          $sformatf(
              " way %0d %s%s%s%s %h %s",
              w,
              set.valid[w] ? "V" : "-",
              set.dirty[w] ? "D" : "-",
              set.owned[w] ? "O" : set.reserved[w] ? "R" : "-",
              set.pins[w] != 0 ? "P" : "-",
              set.line[w],
              set.cls[w].name()
          )
        };
      end
      return $sformatf("%s, older half %0d%s, older ways %0d%s %0d%s", text, set.older_half,
                       set.half_known ? "" : "?", set.older_in_pair[0],
                       set.pair_known[0] ? "" : "?", set.older_in_pair[1],
                       set.pair_known[1] ? "" : "?");
    endfunction

    // Eviction entries
    function bit buffered(line_addr_t line);
      foreach (entries[e]) begin
        if (entries[e].line == line && !entries[e].leaving) return 1;
      end
      return 0;
    endfunction

    function room_e room(longint cycle);
      int unsigned busy;
      int unsigned unsure;
      busy = 0;
      unsure = 0;
      foreach (entries[e]) begin
        if (!entries[e].leaving) busy++;
        else if (cycle < entries[e].free_at) unsure++;
      end
      if (busy + unsure < NUM_EVICT_ENTRIES) return ROOM_FREE;
      if (busy >= NUM_EVICT_ENTRIES) return ROOM_NONE;
      return ROOM_UNSURE;
    endfunction

    function void settle(longint cycle);
      for (int e = entries.size() - 1; e >= 0; e--) begin
        if (entries[e].leaving && cycle >= entries[e].free_at) entries.delete(e);
      end
    endfunction

    function void enter_buffer(line_addr_t line);
      entry_model_t entry;
      entry.line = line;
      entry.held = 0;
      entry.leaving = 0;
      entry.free_at = 0;
      entries.push_back(entry);
    endfunction

    function void free_entry(int e, longint cycle);
      entries[e].held = 0;
      entries[e].leaving = 1;
      entries[e].free_at = cycle + ENTRY_SETTLE;
    endfunction

    // A line taken back leaves its entry once its rows are moved, which ends by its install
    function void take_back(line_addr_t line);
      foreach (entries[e]) begin
        if (entries[e].line == line && !entries[e].leaving) begin
          entries[e].leaving = 1;
          entries[e].free_at = TAKE_PENDING;
          return;
        end
      end
    endfunction

    function void taken_back(line_addr_t line, longint cycle);
      foreach (entries[e]) begin
        if (entries[e].line == line && entries[e].free_at == TAKE_PENDING) begin
          entries[e].free_at = cycle + ENTRY_SETTLE;
          return;
        end
      end
    endfunction

    function void hold(line_addr_t line);
      foreach (entries[e]) begin
        if (entries[e].line == line && !entries[e].leaving) entries[e].held = 1;
      end
    endfunction

    // A held entry outlives its B, empty, until an update walk's insert takes or returns it
    function void written(line_addr_t line, longint cycle);
      foreach (entries[e]) begin
        if (entries[e].line == line && !entries[e].leaving) begin
          if (entries[e].held) entries[e].line = '1;
          else free_entry(e, cycle);
          return;
        end
      end
    endfunction

    function int held_entry();
      foreach (entries[e]) if (entries[e].held && !entries[e].leaving) return e;
      return -1;
    endfunction

    // Every way that the rule allows, over the unknown tree bits and an unsure room, as a mask
    // whose bit META_WAYS stands for no way. Drop_dirty turns a dirty way without room into no
    // way, as for an update walk's upper inserts.
    function int unsigned predict(set_model_t set, room_e room_state, bit insert_only,
                                  bit drop_dirty, output victim_step_e step, output bit exact);
      int unsigned mask;
      set_model_t trial;
      int way;
      bit free;
      mask  = 0;
      exact = set.half_known && set.pair_known[0] && set.pair_known[1] && room_state != ROOM_UNSURE;
      for (int unsigned combo = 0; combo < 16; combo++) begin
        if (set.half_known && combo[0]) continue;
        if (set.pair_known[0] && combo[1]) continue;
        if (set.pair_known[1] && combo[2]) continue;
        if (room_state != ROOM_UNSURE && combo[3]) continue;
        trial = set;
        if (!set.half_known) trial.older_half = combo[0];
        if (!set.pair_known[0]) trial.older_in_pair[0] = combo[1];
        if (!set.pair_known[1]) trial.older_in_pair[1] = combo[2];
        free = (room_state == ROOM_UNSURE) ? combo[3] : room_state == ROOM_FREE;
        way  = choose_victim(trial, free, insert_only, step);
        if (drop_dirty && step == STEP_WAIT) way = NO_WAY;
        mask |= 1 << ((way == NO_WAY) ? META_WAYS : way);
      end
      return mask;
    endfunction

    // Found is 0 when the cache took no way
    function void check_choice(string what, line_addr_t line, set_model_t set, room_e room_state,
                               bit insert_only, bit drop_dirty, bit found, int way);
      int unsigned mask;
      victim_step_e step;
      bit exact;
      mask = predict(set, room_state, insert_only, drop_dirty, step, exact);
      sb.checks++;
      predicted++;
      if (exact) steps[step]++;
      if (!mask[found ? way : META_WAYS]) begin
        sb.fail($sformatf(
                "%s of line %h took %s, the replacement rule allows %b (%s):%s",
                what,
                line,
                found ? $sformatf("way %0d", way) : "no way",
                mask,
                room_state.name(),
                describe(set)
                ));
      end
    endfunction

    // Pins and the open insert
    function void release_pin(int unsigned slot);
      set_model_t set;
      if (!pin_valid[slot]) return;
      pin_valid[slot] = 0;
      if (!sets.exists(pin_set[slot])) return;
      set = sets[pin_set[slot]];
      if (set.pins[pin_way[slot]] != 0) set.pins[pin_way[slot]]--;
      sets[pin_set[slot]] = set;
    endfunction

    function void close_insert();
      set_model_t set;
      if (!insert_open) return;
      insert_open = 0;
      set = get(insert_set);
      set.reserved[insert_way] = 0;
      sets[insert_set] = set;
    endfunction

    // The miss register keeps its way until it is installed and every request on it is replayed
    function void install(decision_t d, longint cycle);
      set_model_t set;
      int unsigned index;
      int way;
      line_addr_t line;
      line = d.req.line_addr;
      index = set_of(line);
      if (!d.install) return;
      taken_back(line, cycle);
      if (lost.exists(index)) return;
      set = get(index);
      way = find(set, line);
      if (way == NO_WAY || !set.owned[way]) begin
        sb.fail($sformatf("install of line %h, which has no miss in the model:%s", line,
                          describe(set)));
        lost[index] = 1;
        return;
      end
      if (!waiters.exists(line) || waiters[line] == 0) begin
        set.owned[way] = 0;
        waiters.delete(line);
      end
      if (take_dirty.exists(line)) begin
        set.dirty[way] = 1;
        take_dirty.delete(line);
      end
      sets[index] = set;
    endfunction

    function void replay(decision_t d);
      set_model_t set;
      int unsigned index;
      int way;
      line_addr_t line;
      line = d.req.line_addr;
      index = set_of(line);
      if (!d.replay || lost.exists(index)) return;
      set = get(index);
      way = find(set, line);
      if (way == NO_WAY || !waiters.exists(line) || waiters[line] == 0) begin
        sb.fail($sformatf("replay of line %h, which has no miss in the model:%s", line,
                          describe(set)));
        lost[index] = 1;
        return;
      end
      if (d.req.op == META_OP_WRITE) set.dirty[way] = 1;
      waiters[line]--;
      if (waiters[line] == 0) begin
        waiters.delete(line);
        set.owned[way] = 0;
      end
      touch(set, way);
      sets[index] = set;
    endfunction

    // Pins, patches and unpins act through the slot, whatever line they name
    function void slot_op(decision_t d);
      set_model_t set;
      int unsigned slot;
      int unsigned index;
      int way;
      slot = int'(d.req.tag[SLOT_W-1:0]);
      if (d.req.op == META_OP_PIN_PROBE) begin
        index = set_of(d.req.line_addr);
        if (!d.pin || lost.exists(index)) return;
        set = get(index);
        way = find(set, d.req.line_addr);
        if (way == NO_WAY || set.owned[way]) begin
          sb.fail($sformatf("pin on line %h, which the model does not hold:%s", d.req.line_addr,
                            describe(set)));
          return;
        end
        pin_valid[slot] = 1;
        pin_set[slot] = index;
        pin_way[slot] = way;
        set.pins[way]++;
        touch(set, way);
        sets[index] = set;
        return;
      end
      if (d.req.op == META_OP_PATCH && d.patch && pin_valid[slot] && sets.exists(pin_set[slot])) begin
        set = sets[pin_set[slot]];
        set.dirty[pin_way[slot]] = 1;
        touch(set, pin_way[slot]);
        sets[pin_set[slot]] = set;
      end
      release_pin(slot);
    endfunction

    function void probe(decision_t d);
      set_model_t set;
      int unsigned index;
      int way;
      index = set_of(d.req.line_addr);
      if (!d.hit || lost.exists(index)) return;
      set = get(index);
      way = find(set, d.req.line_addr);
      if (way == NO_WAY) return;
      touch(set, way);
      sets[index] = set;
    endfunction

    // Insert words after the first complete the node, or drop the insert when out of order
    function void insert_word(decision_t d);
      set_model_t set;
      if (!insert_open || insert_line != d.req.line_addr || insert_next != int'(d.req.word)) begin
        close_insert();
        return;
      end
      insert_next++;
      if (insert_next < BEATS_PER_LINE) return;
      insert_open = 0;
      set = get(insert_set);
      set.reserved[insert_way] = 0;
      set.valid[insert_way] = 1;
      set.dirty[insert_way] = 0;
      set.cls[insert_way] = META_CLASS_TREE;
      set.line[insert_way] = insert_line;
      sets[insert_set] = set;
    endfunction

    // First word of an insert. The way of an insert still open stays reserved for this choice.
    // A verify walk's insert (wmask 2'b11) takes only a free or spare way, an update walk's takes
    // the victim of a miss, and its upper nodes (2'b10) move a dirty line only into a free entry.
    function void insert_first(decision_t d, longint cycle);
      set_model_t set;
      int unsigned index;
      int way;
      int held;
      bit insert_only;
      line_addr_t line;
      line  = d.req.line_addr;
      index = set_of(line);

      // The insert that moves a dirty line out stays in the stage until its rows are copied
      if (moved_insert && insert_open && insert_line == line && insert_next == 1) begin
        if (!d.evict) moved_insert = 0;
        return;
      end
      if (lost.exists(index)) begin
        close_insert();
        return;
      end

      set = get(index);
      insert_only = d.req.wmask == 2'b11;
      if (find(set, line) != NO_WAY || buffered(line)) begin
        close_insert();
        if (d.insert) sb.fail($sformatf("insert of line %h, which is on chip or outstanding", line));
        return;
      end
      check_choice("node insert", line, set, room(cycle), insert_only, d.req.wmask == 2'b10,
                   d.insert, d.insert_way);
      close_insert();
      if (!d.insert) return;

      set = get(index);
      way = d.insert_way;
      moved_insert = d.evict;
      held = held_entry();
      if (set.valid[way] && set.dirty[way]) begin
        if (!d.evict) begin
          sb.fail($sformatf("insert of line %h over dirty line %h, which stayed", line,
                            set.line[way]));
        end
        if (d.req.wmask == 2'b01 && held >= 0) begin
          entries[held].held = 0;
          entries[held].line = set.line[way];
        end else begin
          enter_buffer(set.line[way]);
        end
      end else if (d.req.wmask == 2'b01 && held >= 0) begin
        free_entry(held, cycle);
      end
      set.valid[way] = 0;
      set.dirty[way] = 0;
      set.reserved[way] = 1;
      touch(set, way);
      sets[index] = set;
      insert_open = 1;
      insert_set = index;
      insert_way = way;
      insert_line = line;
      insert_next = 1;
    endfunction

    // Reads, writes and prefetches of the clients
    function void request(decision_t d, longint cycle);
      set_model_t set;
      int unsigned index;
      int way;
      line_addr_t line;
      victim_step_e step;
      bit exact;
      line  = d.req.line_addr;
      index = set_of(line);
      if (lost.exists(index)) return;
      set = get(index);
      way = find(set, line);

      if (d.merge) begin
        if (waiters.exists(line)) waiters[line]++;
        return;
      end

      // A miss that waits for an entry is counted, because the rule decides it too
      if (d.bounce) begin
        if (way == NO_WAY && !buffered(line)) begin
          void'(predict(set, room(cycle), 0, 0, step, exact));
          if (exact && step == STEP_WAIT) steps[STEP_WAIT]++;
        end
        return;
      end

      if (d.alloc || d.take) begin
        if (way != NO_WAY) begin
          sb.fail($sformatf("%s of line %h missed, but the model holds it in way %0d:%s",
                            d.req.op.name(), line, way, describe(set)));
          lost[index] = 1;
          return;
        end
        check_choice(d.take ? "take-back" : "miss", line, set, room(cycle), 0, 0, 1,
                     d.victim_way);
        way = d.victim_way;
        if (set.valid[way] && set.dirty[way]) enter_buffer(set.line[way]);
        if (d.take) begin
          take_back(line);
          take_dirty[line] = 1;
        end
        set.valid[way] = 1;
        set.owned[way] = 1;
        set.dirty[way] = 0;
        set.cls[way] = d.req.cls;
        set.line[way] = line;
        waiters[line] = (d.req.op == META_OP_PREFETCH) ? 0 : 1;
        touch(set, way);
        sets[index] = set;
        return;
      end

      if (d.hit) begin
        if (way == NO_WAY || set.owned[way]) begin
          sb.fail($sformatf("%s of line %h hit, but the model does not hold it:%s",
                            d.req.op.name(), line, describe(set)));
          lost[index] = 1;
          return;
        end
        if (d.req.op == META_OP_WRITE) set.dirty[way] = 1;
        touch(set, way);
        sets[index] = set;
      end
    endfunction

    function void decide(decision_t d, longint cycle);
      settle(cycle);
      if (d.kind == META_KIND_INSTALL) begin
        install(d, cycle);
      end else if (d.kind == META_KIND_REPLAY) begin
        replay(d);
      end else begin
        unique case (d.req.op)
          META_OP_PIN_PROBE, META_OP_PATCH, META_OP_UNPIN: slot_op(d);
          META_OP_PROBE: probe(d);
          META_OP_INSERT: begin
            if (d.req.word == 0) insert_first(d, cycle);
            else insert_word(d);
          end
          default: request(d, cycle);
        endcase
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
      if (memory.victims != null) memory.victims.forget();
      sb.expected.lines = memory.mem.lines;
    endfunction
  endclass

endpackage
