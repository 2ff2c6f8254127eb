// Memory model, layout and reference tree of the tree engine testbench
package tree_engine_tb_pkg;
  import bm_pkg::*;
  import bm_crypto_pkg::*;

  typedef logic [BEATS_PER_LINE-1:0][AXI_DATA_W-1:0] line_data_t;

  localparam int unsigned ENG_IDS = 2 ** ENG_INDEX_W;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_word();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int b = 0; b < BEATS_PER_LINE; b++) data[b] = random_word();
    return data;
  endfunction

  function automatic tag_t entry_of(tag_t tag);
    return tag | 64'h8000_0000_0000_0000;
  endfunction

  // Region and metadata layout as the address map gives it
  class layout;
    int unsigned region_log2;
    logic [AXI_ADDR_W-1:0] region_base;
    logic [AXI_ADDR_W-1:0] meta_base;
    int unsigned depth;
    line_addr_t ctr_base;
    line_addr_t level_base[TREE_DEPTH_MAX];

    function new(int unsigned region_log2, logic [AXI_ADDR_W-1:0] meta_base);
      longint unsigned size;
      longint unsigned next;
      this.region_log2 = region_log2;
      this.region_base = '0;
      this.meta_base = meta_base;
      depth = (region_log2 - 12 + 2) / 3;
      size = 64'd1 << region_log2;
      ctr_base = line_addr_t'((64'(meta_base) + size / 8) >> LINE_OFFSET_W);
      next = 64'(meta_base) + size / 8 + size / 64;
      level_base[0] = ctr_base;
      for (int k = 1; k < TREE_DEPTH_MAX; k++) begin
        level_base[k] = line_addr_t'(next >> LINE_OFFSET_W);
        if (k < depth) next += (size >> (12 + 3 * k)) * 64;
      end
    endfunction

    function cfg_t cfg();
      cfg_t value;
      value = '0;
      value.protect = 1'b1;
      value.region_base = region_base;
      value.region_log2 = REGION_LOG2_W'(region_log2);
      value.meta_base = meta_base;
      value.mac_base_line = line_addr_t'(meta_base >> LINE_OFFSET_W);
      value.ctr_base_line = ctr_base;
      for (int k = 1; k < TREE_DEPTH_MAX; k++) value.tree_base_line[k] = level_base[k];
      value.tree_depth = TREE_LEVEL_W'(depth);
      return value;
    endfunction

    function longint unsigned pages();
      return 64'd1 << (region_log2 - 12);
    endfunction

    function line_addr_t node_line(int unsigned level, longint unsigned node);
      return level_base[level] + line_addr_t'(node);
    endfunction

    function line_addr_t ctr_line(longint unsigned page);
      return node_line(0, page);
    endfunction
  endclass

  // Line contents, all lines start with junk that a zero entry must hide
  class line_store;
    line_data_t lines[line_addr_t];

    function line_data_t get(line_addr_t line);
      if (!lines.exists(line)) lines[line] = random_line();
      return lines[line];
    endfunction

    function void put(line_addr_t line, line_data_t data);
      lines[line] = data;
    endfunction
  endclass

  typedef struct {
    logic [ENG_INDEX_W-1:0] index;
    line_addr_t line;
    line_data_t data;
    bit err;
    longint due;
  } read_t;

  typedef struct {
    logic [ENG_INDEX_W-1:0] index;
    line_addr_t line;
    line_data_t data;
    int unsigned beats;
    bit err;
    longint due;
  } write_t;

  // Memory shared by the cache and the tree engine, each on its own engine port
  class shared_memory;
    line_store store;
    int unsigned writes_in_flight[line_addr_t];
    bit read_error[line_addr_t];
    bit write_error[line_addr_t];
    line_data_t engine_written[line_addr_t];
    int unsigned errors;
    longint cycle;

    function new();
      store = new();
    endfunction

    function void fail(string message);
      errors++;
      $error("%s", message);
    endfunction

    function int unsigned in_flight(line_addr_t line);
      return writes_in_flight.exists(line) ? writes_in_flight[line] : 0;
    endfunction
  endclass

  // One engine port: random ready, latency and beat gaps, bursts never interleaved
  class engine_port;
    string name;
    shared_memory memory;
    read_t reads[$];
    bit burst_active;
    read_t burst;
    int unsigned burst_beat;
    write_t writes[$];
    write_t responses[$];
    bit read_busy[ENG_IDS];
    bit write_busy[ENG_IDS];
    int unsigned ready_percent;
    int unsigned beat_percent;
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned reads_done;
    int unsigned writes_done;
    line_addr_t read_lines[$];
    line_addr_t write_lines[$];

    bit ar_ready;
    bit aw_ready;
    bit w_ready;
    bit r_valid;
    eng_r_t r;
    bit b_valid;
    eng_b_t b;

    function new(string name, shared_memory memory);
      this.name = name;
      this.memory = memory;
      ready_percent = 70;
      beat_percent = 80;
      latency_min = 4;
      latency_max = 40;
      forget();
    endfunction

    function void forget();
      reads.delete();
      writes.delete();
      responses.delete();
      burst_active = 0;
      foreach (read_busy[i]) read_busy[i] = 0;
      foreach (write_busy[i]) write_busy[i] = 0;
      ar_valid_reset();
    endfunction

    function void ar_valid_reset();
      ar_ready = 0;
      aw_ready = 0;
      w_ready  = 0;
      r_valid  = 0;
      b_valid  = 0;
    endfunction

    function bit quiet();
      return reads.size() == 0 && !burst_active && writes.size() == 0 && responses.size() == 0;
    endfunction

    function void on_ar(eng_cmd_t ar);
      read_t read;
      read.index = ar.index;
      read.line  = ar.line_addr;
      if (read_busy[read.index])
        memory.fail($sformatf("%s: read index %0d reused", name, read.index));
      if (memory.in_flight(read.line) != 0) begin
        memory.fail($sformatf("%s: read of line %h while its write is in flight", name, read.line));
      end
      read_busy[read.index] = 1;
      read.data = memory.store.get(read.line);
      read.err = memory.read_error.exists(read.line);
      if (read.err) memory.read_error.delete(read.line);
      read.due = memory.cycle + longint'($urandom_range(latency_max, latency_min));
      reads.push_back(read);
      read_lines.push_back(read.line);
    endfunction

    function void on_aw(eng_cmd_t aw);
      write_t write;
      write.index = aw.index;
      write.line  = aw.line_addr;
      write.beats = 0;
      if (write_busy[write.index]) begin
        memory.fail($sformatf("%s: write index %0d reused", name, write.index));
      end
      if (memory.in_flight(write.line) != 0) begin
        memory.fail($sformatf("%s: second write of line %h in flight", name, write.line));
      end
      write_busy[write.index] = 1;
      memory.writes_in_flight[write.line] = 1;
      write_lines.push_back(write.line);
      writes.push_back(write);
    endfunction

    function void on_w(eng_w_t w);
      write_t write;
      if (writes.size() == 0) begin
        memory.fail($sformatf("%s: W beat without AW", name));
        return;
      end
      write = writes[0];
      write.data[write.beats] = w.data;
      if (w.last != (write.beats == BEATS_PER_LINE - 1)) begin
        memory.fail($sformatf("%s: W beat %0d with last %0d", name, write.beats, w.last));
      end
      write.beats++;
      if (write.beats == BEATS_PER_LINE) begin
        write.due = memory.cycle + longint'($urandom_range(latency_max, latency_min));
        write.err = memory.write_error.exists(write.line);
        if (write.err) memory.write_error.delete(write.line);
        responses.push_back(write);
        void'(writes.pop_front());
      end else begin
        writes[0] = write;
      end
    endfunction

    function void plan();
      ar_ready = chance(ready_percent);
      aw_ready = chance(ready_percent);
      w_ready  = writes.size() > 0 && chance(ready_percent);

      r_valid  = 0;
      if (!burst_active && reads.size() > 0) begin
        int unsigned pick;
        pick = $urandom_range(reads.size() - 1, 0);
        if (reads[pick].due <= memory.cycle) begin
          burst = reads[pick];
          reads.delete(pick);
          burst_active = 1;
          burst_beat   = 0;
        end
      end
      if (burst_active && chance(beat_percent)) begin
        r_valid = 1;
        r.index = burst.index;
        r.data  = burst.data[burst_beat];
        r.beat  = BEAT_W'(burst_beat);
        r.last  = (burst_beat == BEATS_PER_LINE - 1);
        r.resp  = burst.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        burst_beat++;
        if (burst_beat == BEATS_PER_LINE) begin
          burst_active = 0;
          read_busy[burst.index] = 0;
          reads_done++;
        end
      end

      // A write that is answered with an error leaves memory unchanged
      b_valid = 0;
      if (responses.size() > 0 && responses[0].due <= memory.cycle) begin
        write_t write;
        write   = responses.pop_front();
        b_valid = 1;
        b.index = write.index;
        b.resp  = write.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        if (!write.err) memory.store.put(write.line, write.data);
        memory.engine_written[write.line] = write.data;
        write_busy[write.index] = 0;
        memory.writes_in_flight[write.line] = 0;
        writes_done++;
      end
    endfunction
  endclass

  // Data of the newest write of a line, in flight or done, and whether there is one
  function automatic bit newest_write(engine_port port, line_addr_t line, output line_data_t data);
    for (int i = port.responses.size() - 1; i >= 0; i--) begin
      if (port.responses[i].line == line) begin
        data = port.responses[i].data;
        return 1;
      end
    end
    if (port.memory.engine_written.exists(line)) begin
      data = port.memory.engine_written[line];
      return 1;
    end
    return 0;
  endfunction

  typedef struct {
    meta_rsp_t rsp;
    longint due;
  } node_answer_t;

  // Tree-node side of the metadata cache as the tree client sees it. Requests are decided in the
  // order they are taken and answered in that order after a random delay. Lines are dropped at
  // random, so a probe can miss on any word and an insert can be refused.
  class node_cache;
    shared_memory memory;
    engine_port port;
    line_data_t lines[line_addr_t];
    bit owned[line_addr_t];
    bit dirty[line_addr_t];
    bit pinned[int unsigned];
    line_addr_t pin_line[int unsigned];
    int unsigned pins;
    int unsigned unpins;
    logic [BEAT_W-1:0] drop_at_word[line_addr_t];
    bit insert_open;
    line_addr_t insert_line;
    logic [BEAT_W-1:0] insert_word;
    node_answer_t answers[$];
    longint last_due;
    int unsigned ready_percent;
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned drop_percent;
    int unsigned probe_miss_percent;
    int unsigned insert_drop_percent;
    int unsigned probes;
    int unsigned probe_hits;
    int unsigned inserts;
    int unsigned insert_drops;
    int unsigned patches;
    int unsigned patch_hits;
    line_addr_t inserted_lines[$];
    line_addr_t patched_lines[$];

    bit ready;
    bit rsp_valid;
    meta_rsp_t rsp;

    function new(shared_memory memory, engine_port port);
      this.memory = memory;
      this.port = port;
      ready_percent = 100;
      latency_min = 1;
      latency_max = 6;
      drop_percent = 0;
      probe_miss_percent = 0;
      insert_drop_percent = 0;
      forget();
    endfunction

    function void forget();
      lines.delete();
      owned.delete();
      dirty.delete();
      pinned.delete();
      pin_line.delete();
      drop_at_word.delete();
      answers.delete();
      insert_open = 0;
      last_due = 0;
      ready = 0;
      rsp_valid = 0;
    endfunction

    function bit quiet();
      return answers.size() == 0;
    endfunction

    // Only clean lines that no slot pins can leave, since a dirty node needs an update walk that
    // this model cannot ask for
    function bit pinned_line(line_addr_t line);
      foreach (pinned[slot]) begin
        if (pinned[slot] && pin_line[slot] == line) return 1;
      end
      return 0;
    endfunction

    function bit evictable(line_addr_t line);
      return lines.exists(line) && !owned.exists(line) && !dirty.exists(line) && !pinned_line(line);
    endfunction

    function void evict(line_addr_t line);
      if (!evictable(line)) return;
      lines.delete(line);
      owned.delete(line);
    endfunction

    function bit holds(line_addr_t line);
      return lines.exists(line) && !owned.exists(line);
    endfunction

    function void drop_random();
      line_addr_t all[$];
      foreach (lines[line]) if (evictable(line)) all.push_back(line);
      if (all.size() != 0) evict(all[$urandom_range(all.size()-1, 0)]);
    endfunction

    function void plan();
      ready = chance(ready_percent);
      rsp_valid = 0;
      if (answers.size() != 0 && answers[0].due <= memory.cycle) begin
        rsp_valid = 1;
        rsp = answers.pop_front().rsp;
      end
    endfunction

    function void answer(meta_req_t req, bit miss, logic [AXI_DATA_W-1:0] rdata);
      node_answer_t item;
      longint due;
      item.rsp = '0;
      item.rsp.rdata = rdata;
      item.rsp.tag = req.tag;
      item.rsp.miss = miss;
      due = memory.cycle + longint'($urandom_range(latency_max, latency_min));
      if (due <= last_due) due = last_due + 1;
      last_due = due;
      item.due = due;
      answers.push_back(item);
    endfunction

    function void on_request(meta_req_t req);
      line_addr_t line;
      line_data_t data;
      line = req.line_addr;
      if (req.cls != META_CLASS_TREE) memory.fail($sformatf("node request of class %0d", req.cls));
      if (insert_open && !(req.op == META_OP_INSERT && line == insert_line
                           && req.word == insert_word + 1'b1)) begin
        memory.fail($sformatf("insert of %h broken after word %0d", insert_line, insert_word));
        insert_open = 0;
      end
      if (chance(drop_percent)) drop_random();
      unique case (req.op)
        META_OP_PROBE, META_OP_PIN_PROBE: begin
          int unsigned slot;
          slot = int'(req.tag[1:0]);
          probes++;
          if (holds(line) && chance(probe_miss_percent)) evict(line);
          if (drop_at_word.exists(line) && drop_at_word[line] == req.word) begin
            evict(line);
            drop_at_word.delete(line);
          end
          if (holds(line)) begin
            probe_hits++;
            data = lines[line];
            answer(req, 0, data[req.word]);
            if (req.op == META_OP_PIN_PROBE) begin
              if (pinned.exists(slot) && pinned[slot]) begin
                memory.fail($sformatf(
                            "slot %0d pinned %h while holding %h", slot, line, pin_line[slot]));
              end
              pins++;
              pinned[slot]   = 1;
              pin_line[slot] = line;
            end
          end else begin
            answer(req, 1, '0);
          end
        end
        META_OP_UNPIN: begin
          int unsigned slot;
          slot = int'(req.tag[1:0]);
          unpins++;
          if (!(pinned.exists(slot) && pinned[slot]))
            memory.fail($sformatf("unpin of slot %0d without a pin", slot));
          pinned[slot] = 0;
          answer(req, 0, '0);
        end
        META_OP_INSERT: begin
          insert_open = (req.word != BEAT_W'(BEATS_PER_LINE - 1));
          insert_line = line;
          insert_word = req.word;
          if (req.word == '0) begin
            if (!lines.exists(line) && !chance(insert_drop_percent)) begin
              data = '0;
              data[0] = req.wdata;
              lines[line] = data;
              owned[line] = 1;
              answer(req, 0, '0);
            end else begin
              insert_drops++;
              answer(req, 1, '0);
            end
          end else if (lines.exists(line) && owned.exists(line)) begin
            data = lines[line];
            data[req.word] = req.wdata;
            lines[line] = data;
            answer(req, 0, '0);
            if (req.word == BEAT_W'(BEATS_PER_LINE - 1)) begin
              owned.delete(line);
              inserts++;
              inserted_lines.push_back(line);
              check_insert(line, data);
            end
          end else begin
            answer(req, 1, '0);
          end
        end
        // A patch goes through the slot's pin, whatever line it names, and dirties the node
        META_OP_PATCH: begin
          int unsigned slot;
          slot = int'(req.tag[1:0]);
          patches++;
          if (pinned.exists(slot) && pinned[slot]) begin
            line_addr_t target;
            target = pin_line[slot];
            if (target != line)
              memory.fail($sformatf("patch of %h through a pin of %h", line, target));
            patch_hits++;
            patched_lines.push_back(target);
            data = lines[target];
            if (req.wmask[0]) data[req.word][TAG_W-1:0] = req.wdata[TAG_W-1:0];
            if (req.wmask[1]) data[req.word][AXI_DATA_W-1:TAG_W] = req.wdata[AXI_DATA_W-1:TAG_W];
            lines[target] = data;
            dirty[target] = 1;
            pinned[slot]  = 0;
            answer(req, 0, '0);
          end else begin
            memory.fail($sformatf("patch of %h by slot %0d without a pin", line, slot));
            answer(req, 1, '0);
          end
        end
        default: begin
          memory.fail($sformatf("node request with op %0d", req.op));
          answer(req, 1, '0);
        end
      endcase
    endfunction

    // A node goes on chip only as the engine last wrote it, which also keeps out nodes below a
    // zero entry and nodes that failed their check
    function void check_insert(line_addr_t line, line_data_t data);
      line_data_t written;
      if (!newest_write(port, line, written)) begin
        memory.fail($sformatf("node %h inserted but never written in this session", line));
      end else if (written != data) begin
        memory.fail($sformatf("node %h inserted as %h, last written as %h", line, data, written));
      end
    endfunction

    // Clean nodes on chip match memory, and no insert or pin is left open
    function void check_clean(string what);
      foreach (lines[line]) begin
        line_data_t written;
        if (owned.exists(line)) begin
          memory.fail($sformatf("%s: node %h still owned by an insert", what, line));
        end else if (!dirty.exists(
                line
            ) && (!newest_write(
                port, line, written
            ) || written != lines[line])) begin
          memory.fail($sformatf("%s: clean node %h on chip differs from memory", what, line));
        end
      end
      foreach (pinned[slot]) begin
        if (pinned[slot]) memory.fail($sformatf("%s: slot %0d still holds a pin", what, slot));
      end
    endfunction
  endclass

  typedef enum int {
    EXPECT_DATA,
    EXPECT_ERROR,
    EXPECT_ANY
  } expect_e;

  typedef struct {
    meta_req_t req;
    logic [AXI_DATA_W-1:0] data;
    expect_e outcome;
  } request_t;

  // One cache client with up to eight requests in flight, each checked against the value the
  // test expected when it queued it
  class client_driver;
    int unsigned index;
    shared_memory memory;
    request_t queue[$];
    request_t out[2**META_TAG_W];
    bit out_valid[2**META_TAG_W];
    int unsigned outstanding;
    int unsigned max_outstanding;
    bit valid;
    meta_req_t req;
    int unsigned responses;
    int unsigned error_responses;

    function new(int unsigned index, shared_memory memory);
      this.index = index;
      this.memory = memory;
      max_outstanding = 8;
      forget();
    endfunction

    function void forget();
      queue.delete();
      foreach (out_valid[t]) out_valid[t] = 0;
      outstanding = 0;
      valid = 0;
    endfunction

    function void push(meta_op_e op, line_addr_t line, logic [BEAT_W-1:0] word,
                       logic [AXI_DATA_W-1:0] data, expect_e outcome);
      request_t request;
      request.req = '0;
      request.req.op = op;
      request.req.cls = META_CLASS_CTR;
      request.req.line_addr = line;
      request.req.word = word;
      request.req.wmask = 2'b11;
      request.req.wdata = (op == META_OP_WRITE) ? data : '0;
      request.data = data;
      request.outcome = outcome;
      queue.push_back(request);
    endfunction

    function bit done();
      return queue.size() == 0 && outstanding == 0 && !valid;
    endfunction

    function void plan();
      if (valid || queue.size() == 0 || outstanding >= max_outstanding) return;
      for (int t = 0; t < 2 ** META_TAG_W; t++) begin
        if (!out_valid[t]) begin
          request_t request;
          request = queue.pop_front();
          request.req.tag = META_TAG_W'(t);
          out[t] = request;
          out_valid[t] = 1;
          req = request.req;
          valid = 1;
          return;
        end
      end
    endfunction

    function void on_accept();
      valid = 0;
      outstanding++;
    endfunction

    function void on_response(meta_rsp_t rsp);
      request_t request;
      responses++;
      if (!out_valid[rsp.tag]) begin
        memory.fail($sformatf(
                    "client %0d: response with tag %0d that has no request", index, rsp.tag));
        return;
      end
      request = out[rsp.tag];
      out_valid[rsp.tag] = 0;
      outstanding--;
      error_responses += int'(rsp.err);
      if (request.outcome == EXPECT_ANY) return;
      if (rsp.err != (request.outcome == EXPECT_ERROR)) begin
        memory.fail($sformatf(
                    "client %0d: line %h word %0d answered with err %0d",
                    index,
                    request.req.line_addr,
                    request.req.word,
                    rsp.err
                    ));
      end else if (!rsp.err && request.req.op == META_OP_READ && rsp.rdata != request.data) begin
        memory.fail($sformatf(
                    "client %0d: line %h word %0d read %h, expected %h",
                    index,
                    request.req.line_addr,
                    request.req.word,
                    rsp.rdata,
                    request.data
                    ));
      end
    endfunction
  endclass

  // Tree as the interface specification defines it, built from the counter blocks that have left
  // the chip. A node whose subtree holds no written block is all zero and is not compared.
  class reference_tree;
    layout map;
    aes_key_t key;
    line_data_t blocks[longint unsigned];

    function new(layout map, aes_key_t key);
      this.map = map;
      this.key = key;
    endfunction

    function tag_t tag_of(int unsigned level, longint unsigned node, line_data_t data);
      return node_tag_of(key, map.node_line(level, node), TREE_LEVEL_W'(level), line_t'(data));
    endfunction

    // Nodes of one level that have written descendants, with their contents
    function void build(output line_data_t levels[TREE_DEPTH_MAX][longint unsigned],
                        output tag_t root[TREE_ARITY]);
      foreach (root[e]) root[e] = '0;
      foreach (blocks[page]) levels[0][page] = blocks[page];
      for (int unsigned k = 1; k <= map.depth; k++) begin
        line_data_t children[longint unsigned];
        children = levels[k-1];
        foreach (children[child]) begin
          longint unsigned parent;
          int unsigned slot;
          tag_t entry;
          line_data_t node;
          parent = child >> 3;
          slot   = int'(child & 7);
          entry  = entry_of(tag_of(k - 1, child, children[child]));
          if (k == map.depth) begin
            root[slot] = entry;
          end else begin
            node = levels[k].exists(parent) ? levels[k][parent] : '0;
            node[slot/2][64*(slot%2)+:64] = entry;
            levels[k][parent] = node;
          end
        end
      end
    endfunction
  endclass

endpackage
