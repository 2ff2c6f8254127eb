// MAC share testbench classes
// verilator lint_off DECLFILENAME
// The package holds every class of the testbench, so class names never match the file name.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
// Lint does not see class members that are set and read through handles.
package mac_share_tb_pkg;

  import bm_pkg::*;
  import bm_check_log_pkg::*;
  import bm_crypto_pkg::*;

  localparam int unsigned NUM_SOURCES = 3;
  localparam int unsigned NUM_LEVELS = TREE_DEPTH_MAX;
  localparam int unsigned KEY_READY_LIMIT = 200;
  localparam int unsigned GEN_LIMIT = 400;
  localparam int unsigned RESULT_LIMIT = 400;
  localparam int unsigned DRAIN_LIMIT = 20000;

  typedef enum logic [2:0] {
    GROUP_MODEL,
    GROUP_ROUTE,
    GROUP_TAG,
    GROUP_LEVELS,
    GROUP_CHECK,
    GROUP_SEQ_SLOTS,
    GROUP_DRAIN,
    NUM_GROUPS
  } check_group_e;

  function automatic string source_name(int unsigned source);
    case (source)
      0: return "tracker";
      1: return "tree engine";
      default: return "sequencer";
    endcase
  endfunction

  function automatic block_t random_block();
    return block_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // One line on a generation source
  class gen_line;
    mac_kind_e kind;
    line_addr_t line_addr;
    major_t major;
    minor_t minor;
    logic [TREE_LEVEL_W-1:0] level;
    chk_slot_t dest;
    block_t beats[BEATS_PER_LINE];
    int unsigned beat_gap;
    int unsigned line_gap;
    tag_t tag;
    int unsigned done_cycle;
  endclass

  // Lines of one source for one randomize() call; fields are drawn in post_randomize
  class gen_batch;
    rand int unsigned count;
    rand int unsigned node_percent;
    rand bit busy_source;
    int unsigned source;
    int unsigned next_level;
    gen_line items[$];

    constraint count_c {count inside {[6 : 20]};}
    constraint node_c {node_percent inside {[0 : 100]};}

    function void post_randomize();
      gen_line item;
      items.delete();
      for (int unsigned n = 0; n < count; n++) begin
        item = new();
        item.kind = ($urandom_range(99) < node_percent) ? MAC_KIND_NODE : MAC_KIND_DATA;
        item.line_addr = line_addr_t'({$urandom(), $urandom()});
        item.major = major_t'({$urandom(), $urandom()});
        item.minor = minor_t'($urandom());
        // Node levels walk 0 to 7 so every level is met on every source
        item.level = TREE_LEVEL_W'(next_level % NUM_LEVELS);
        if (item.kind == MAC_KIND_NODE) next_level++;
        // Sources draw their destinations from a small range, so they often coincide
        item.dest = chk_slot_t'($urandom_range(7));
        if (source == 2) item.dest = chk_slot_t'(CHK_SLOT_REENC_BASE + $urandom_range(3));
        foreach (item.beats[b]) item.beats[b] = random_block();
        item.beat_gap = busy_source ? 0 : $urandom_range(3);
        item.line_gap = busy_source ? 0 : $urandom_range(12);
        items.push_back(item);
      end
    endfunction
  endclass

  // Drives the beats of one generation source; a beat stays until it is taken
  class gen_driver;
    virtual mac_share_if vif;
    int unsigned source;
    gen_line pending[$];
    gen_line current;
    int unsigned beat;
    int unsigned gap;
    bit halt;
    bit driven;
    int unsigned next_level;

    function new(virtual mac_share_if bus, int unsigned index);
      vif = bus;
      source = index;
    endfunction

    function bit idle();
      return pending.size() == 0 && current == null;
    endfunction

    function void flush();
      pending.delete();
      current = null;
      gap = 0;
    endfunction

    function void push(int unsigned batches, bit busy);
      gen_batch batch = new();
      repeat (batches) begin
        batch.source = source;
        batch.next_level = next_level;
        if (batch.randomize() with {busy_source == busy;} == 0) $fatal(1, "gen batch randomize");
        next_level = batch.next_level;
        foreach (batch.items[i]) pending.push_back(batch.items[i]);
      end
    endfunction

    task drive();
      if (halt || !vif.rst_n) begin
        driven = 1'b0;
        vif.gen_valid[source] <= 1'b0;
        return;
      end
      if (driven) return;
      vif.gen_valid[source] <= 1'b0;
      vif.gen_beat[source]  <= mac_gen_beat_t'({8{$urandom()}});
      if (gap > 0) begin
        gap--;
        return;
      end
      if (current == null) begin
        if (pending.size() == 0) return;
        current = pending.pop_front();
        beat = 0;
      end
      vif.gen_valid[source] <= 1'b1;
      vif.gen_beat[source] <= '{
          data: current.beats[beat],
          beat: BEAT_W'(beat),
          kind: current.kind,
          line_addr: current.line_addr,
          major: current.major,
          minor: current.minor,
          level: current.level,
          dest: current.dest
      };
      driven = 1'b1;
    endtask

    // Called at the falling edge, when ready of this cycle has settled
    function void sample ();
      if (!driven || !vif.gen_ready[source]) return;
      driven = 1'b0;
      beat++;
      gap = current.beat_gap;
      if (beat == BEATS_PER_LINE) begin
        gap = current.line_gap;
        current = null;
      end
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        #1;
        drive();
        @(negedge vif.clk);
        sample ();
      end
    endtask
  endclass

  // One data-line check, on a tracker slot or a sequencer slot
  class check_item;
    chk_slot_t slot;
    line_addr_t line_addr;
    major_t major;
    minor_t minor;
    block_t beats[BEATS_PER_LINE];
    bit corrupt;
    tag_t tag;
    bit opened;
    bit mask_taken;
    bit tag_taken;
    bit streamed;
    int unsigned open_cycle;
    int unsigned ready_cycle;

    function bit seq_slot();
      return slot >= chk_slot_t'(CHK_SLOT_REENC_BASE);
    endfunction
  endclass

  // Tracker and sequencer lanes of the check side, and the read-beat stream behind them
  class check_driver;
    virtual mac_share_if vif;
    aes_key_t key;
    int unsigned pending[2];
    check_item active[$];
    check_item by_slot[NUM_CHK_SLOTS];
    check_item stream;
    int unsigned stream_beat;
    check_item seq_open_item;
    check_item seq_tag_item;
    check_item trk_mask_item;
    check_item seq_mask_item;
    bit halt;
    int unsigned seq_checks;

    function new(virtual mac_share_if bus);
      vif = bus;
    endfunction

    function bit idle();
      return pending[0] == 0 && pending[1] == 0 && active.size() == 0 && seq_open_item == null;
    endfunction

    function void flush();
      pending[0] = 0;
      pending[1] = 0;
      active.delete();
      foreach (by_slot[s]) by_slot[s] = null;
      stream = null;
      seq_open_item = null;
      seq_tag_item = null;
      trk_mask_item = null;
      seq_mask_item = null;
    endfunction

    function check_item new_item(bit seq_lane);
      check_item item = new();
      int free_slots[$];
      int first = seq_lane ? CHK_SLOT_REENC_BASE : 0;
      int last = seq_lane ? NUM_CHK_SLOTS - 1 : CHK_SLOT_REENC_BASE - 1;
      int flip = $urandom_range(TAG_W - 1);
      for (int s = first; s <= last; s++) if (by_slot[s] == null) free_slots.push_back(s);
      if (free_slots.size() == 0) return null;
      item.slot = chk_slot_t'(free_slots[$urandom_range(free_slots.size()-1)]);
      item.line_addr = line_addr_t'({$urandom(), $urandom()});
      item.major = major_t'({$urandom(), $urandom()});
      item.minor = minor_t'($urandom());
      foreach (item.beats[b]) item.beats[b] = random_block();
      item.tag =
          data_tag_of(key, item.line_addr, item.major, item.minor, line_from_beats(item.beats));
      item.corrupt = ($urandom_range(3) == 0);
      if (item.corrupt) item.tag[flip] ^= 1'b1;
      by_slot[item.slot] = item;
      return item;
    endfunction

    function check_item pick(bit seq_lane, int what);
      check_item choices[$];
      foreach (active[i]) begin
        check_item item = active[i];
        if (item.seq_slot() != seq_lane || !item.opened || item.open_cycle >= vif.cycle) continue;
        if (what == 0 && !item.mask_taken && item != trk_mask_item && item != seq_mask_item)
          choices.push_back(item);
        if (what == 1 && !item.tag_taken && item != seq_tag_item) choices.push_back(item);
        if (what == 2 && !item.streamed && item.mask_taken && item.tag_taken)
          choices.push_back(item);
      end
      if (choices.size() == 0) return null;
      return choices[$urandom_range(choices.size()-1)];
    endfunction

    task reset_inputs();
      vif.trk_open_valid <= 1'b0;
      vif.trk_mask_valid <= 1'b0;
      vif.trk_tag_valid <= 1'b0;
      vif.seq_open_valid <= 1'b0;
      vif.seq_mask_valid <= 1'b0;
      vif.seq_tag_valid <= 1'b0;
      vif.rbeat_valid <= 1'b0;
      vif.trk_open_slot <= '0;
      vif.trk_mask <= '0;
      vif.trk_tag_slot <= '0;
      vif.trk_tag <= '0;
      vif.seq_open_slot <= '0;
      vif.seq_mask <= '0;
      vif.seq_tag_slot <= '0;
      vif.seq_tag <= '0;
      vif.rbeat_slot <= '0;
      vif.rbeat_index <= '0;
      vif.rbeat_data <= '0;
    endtask

    task drive();
      check_item item;
      vif.trk_open_valid <= 1'b0;
      vif.trk_tag_valid  <= 1'b0;
      if (halt || !vif.rst_n) begin
        reset_inputs();
        return;
      end

      // Tracker open and tag, no ready
      if (pending[0] > 0 && $urandom_range(1) == 0) begin
        item = new_item(1'b0);
        if (item != null) begin
          pending[0]--;
          item.opened = 1'b1;
          item.open_cycle = vif.cycle;
          active.push_back(item);
          vif.trk_open_valid <= 1'b1;
          vif.trk_open_slot  <= item.slot;
        end
      end
      item = pick(1'b0, 1);
      if (item != null && $urandom_range(1) == 0) begin
        item.tag_taken = 1'b1;
        vif.trk_tag_valid <= 1'b1;
        vif.trk_tag_slot <= item.slot;
        vif.trk_tag <= item.tag;
      end

      // Sequencer open and tag, held until ready
      if (seq_open_item == null && pending[1] > 0 && $urandom_range(1) == 0) begin
        seq_open_item = new_item(1'b1);
        if (seq_open_item != null) pending[1]--;
      end
      vif.seq_open_valid <= seq_open_item != null;
      if (seq_open_item != null) vif.seq_open_slot <= seq_open_item.slot;
      if (seq_tag_item == null && $urandom_range(1) == 0) seq_tag_item = pick(1'b1, 1);
      vif.seq_tag_valid <= seq_tag_item != null;
      if (seq_tag_item != null) begin
        vif.seq_tag_slot <= seq_tag_item.slot;
        vif.seq_tag <= seq_tag_item.tag;
      end

      // Mask requests on both lanes, held until ready
      if (trk_mask_item == null) trk_mask_item = pick(1'b0, 0);
      if (seq_mask_item == null) seq_mask_item = pick(1'b1, 0);
      vif.trk_mask_valid <= trk_mask_item != null;
      if (trk_mask_item != null) vif.trk_mask <= mask_of(trk_mask_item);
      vif.seq_mask_valid <= seq_mask_item != null;
      if (seq_mask_item != null) vif.seq_mask <= mask_of(seq_mask_item);
    endtask

    function mac_chk_req_t mask_of(check_item item);
      return
      '{slot: item.slot, line_addr: item.line_addr, major: item.major, minor: item.minor}
      ;
    endfunction

    // Read beats, once the hold output of this cycle has settled
    task drive_beat();
      vif.rbeat_valid <= 1'b0;
      if (halt || !vif.rst_n || vif.hold) return;
      if (stream == null) begin
        stream = pick(1'b0, 2);
        if (stream == null || $urandom_range(1) == 0) stream = pick(1'b1, 2);
        if (stream == null) return;
        stream.streamed = 1'b1;
        stream_beat = 0;
      end
      vif.rbeat_valid <= 1'b1;
      vif.rbeat_slot  <= stream.slot;
      vif.rbeat_index <= BEAT_W'(stream_beat);
      vif.rbeat_data  <= stream.beats[stream_beat];
      stream_beat++;
      if (stream_beat == BEATS_PER_LINE) begin
        stream.ready_cycle = vif.cycle;
        stream = null;
      end
    endtask

    function void sample ();
      if (seq_open_item != null && vif.seq_open_valid && vif.seq_open_ready) begin
        seq_open_item.opened = 1'b1;
        seq_open_item.open_cycle = vif.cycle;
        active.push_back(seq_open_item);
        seq_open_item = null;
      end
      if (seq_tag_item != null && vif.seq_tag_valid && vif.seq_tag_ready) begin
        seq_tag_item.tag_taken = 1'b1;
        seq_tag_item = null;
      end
      if (trk_mask_item != null && vif.trk_mask_valid && vif.trk_mask_ready) begin
        trk_mask_item.mask_taken = 1'b1;
        trk_mask_item = null;
      end
      if (seq_mask_item != null && vif.seq_mask_valid && vif.seq_mask_ready) begin
        seq_mask_item.mask_taken = 1'b1;
        seq_mask_item = null;
      end
    endfunction

    function void retire(chk_slot_t slot);
      foreach (active[i]) begin
        if (active[i].slot == slot) begin
          active.delete(i);
          break;
        end
      end
      by_slot[slot] = null;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        #1;
        drive();
        #1;
        drive_beat();
        @(negedge vif.clk);
        sample ();
      end
    endtask
  endclass

  // Expected tags per source in line order, and check results per slot
  class share_scoreboard;
    virtual mac_share_if vif;
    check_log log;
    check_driver checks;
    aes_key_t key;
    gen_line expect_lines[NUM_SOURCES][$];
    mac_gen_beat_t first_beat[NUM_SOURCES];
    block_t line_beats[NUM_SOURCES][BEATS_PER_LINE];
    int unsigned beat_count[NUM_SOURCES];
    int unsigned level_tags[NUM_SOURCES][NUM_LEVELS];
    int unsigned source_tags[NUM_SOURCES];
    int unsigned seq_results;
    int unsigned trk_results;
    int unsigned mismatches;
    int unsigned open_collisions;
    int unsigned tag_collisions;
    int unsigned mask_collisions;
    int unsigned gen_contention;

    function new(virtual mac_share_if bus, check_log checks_log, check_driver driver);
      vif = bus;
      log = checks_log;
      checks = driver;
    endfunction

    function void clear();
      foreach (expect_lines[s]) expect_lines[s].delete();
      foreach (beat_count[s]) beat_count[s] = 0;
    endfunction

    function void on_gen_beat(int unsigned source, mac_gen_beat_t beat);
      gen_line line;
      if (beat_count[source] == 0) first_beat[source] = beat;
      line_beats[source][beat_count[source]] = beat.data;
      beat_count[source]++;
      if (beat_count[source] < BEATS_PER_LINE) return;
      beat_count[source] = 0;
      line = new();
      line.kind = first_beat[source].kind;
      line.level = first_beat[source].level;
      line.dest = first_beat[source].dest;
      line.done_cycle = vif.cycle;
      if (line.kind == MAC_KIND_NODE)
        line.tag = node_tag_of(
            key, first_beat[source].line_addr, line.level, line_from_beats(line_beats[source])
        );
      else
        line.tag = data_tag_of(
            key,
            first_beat[source].line_addr,
            first_beat[source].major,
            first_beat[source].minor,
            line_from_beats(
                line_beats[source])
        );
      expect_lines[source].push_back(line);
    endfunction

    function void on_gen_rsp(int unsigned source, mac_gen_rsp_t rsp);
      gen_line line;
      log.check(GROUP_ROUTE, expect_lines[source].size() > 0, $sformatf(
                "cycle %0d: %s got a tag (destination %0d) for no line of its own",
                vif.cycle,
                source_name(
                    source
                ),
                rsp.dest
                ));
      if (expect_lines[source].size() == 0) return;
      line = expect_lines[source].pop_front();
      log.check(GROUP_ROUTE, rsp.dest == line.dest, $sformatf(
                "cycle %0d: %s got destination %0d, expected %0d",
                vif.cycle,
                source_name(
                    source
                ),
                rsp.dest,
                line.dest
                ));
      log.check(GROUP_TAG, rsp.tag == line.tag, $sformatf(
                "cycle %0d: %s %s tag %h, expected %h (level %0d)",
                vif.cycle,
                source_name(
                    source
                ),
                line.kind == MAC_KIND_NODE ? "node" : "data",
                rsp.tag,
                line.tag,
                line.level
                ));
      log.check(GROUP_TAG, vif.cycle <= line.done_cycle + GEN_LIMIT, $sformatf(
                "cycle %0d: %s tag after %0d cycles",
                vif.cycle,
                source_name(
                    source
                ),
                vif.cycle - line.done_cycle
                ));
      source_tags[source]++;
      if (line.kind == MAC_KIND_NODE && rsp.tag == line.tag) level_tags[source][line.level[2:0]]++;
    endfunction

    function void on_result(chk_slot_t slot, bit match);
      check_item item = checks.by_slot[slot];
      log.check(GROUP_CHECK, item != null && item.mask_taken && item.tag_taken && item.streamed,
                $sformatf("cycle %0d: result for slot %0d with no complete check", vif.cycle, slot
                ));
      if (item == null) return;
      log.check(GROUP_CHECK, match == !item.corrupt, $sformatf(
                "cycle %0d: slot %0d match %0b, expected %0b", vif.cycle, slot, match, !item.corrupt
                ));
      if (item.seq_slot()) begin
        seq_results++;
        log.check(GROUP_SEQ_SLOTS, match == !item.corrupt, $sformatf(
                  "cycle %0d: sequencer slot %0d match %0b", vif.cycle, slot, match));
      end else trk_results++;
      if (item.corrupt) mismatches++;
      checks.retire(slot);
    endfunction

    // Sampled at the falling edge, after every signal of the cycle has settled
    task run();
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) continue;
        for (int s = 0; s < NUM_SOURCES; s++) begin
          if (vif.rsp_valid[s]) on_gen_rsp(s, vif.rsp[s]);
          if (vif.gen_valid[s] && vif.gen_ready[s]) on_gen_beat(s, vif.gen_beat[s]);
        end
        if (vif.result_valid) on_result(vif.result_slot, vif.result_match);
        if (vif.trk_open_valid && vif.seq_open_valid) open_collisions++;
        if (vif.trk_tag_valid && vif.seq_tag_valid) tag_collisions++;
        if (vif.trk_mask_valid && vif.seq_mask_valid) mask_collisions++;
        if (vif.gen_valid == '1) gen_contention++;
      end
    endtask

    function int unsigned outstanding();
      int unsigned count = 0;
      foreach (expect_lines[s]) count += expect_lines[s].size();
      return count;
    endfunction
  endclass

  class share_env;
    virtual mac_share_if vif;
    check_log log;
    gen_driver gens[NUM_SOURCES];
    check_driver checks;
    share_scoreboard scoreboard;

    function new(virtual mac_share_if bus);
      vif = bus;
      log = new(NUM_GROUPS);
      log.names[GROUP_MODEL] = "model self test";
      log.names[GROUP_ROUTE] = "response routing";
      log.names[GROUP_TAG] = "generated tags";
      log.names[GROUP_LEVELS] = "node tag levels";
      log.names[GROUP_CHECK] = "check results";
      log.names[GROUP_SEQ_SLOTS] = "sequencer checks";
      log.names[GROUP_DRAIN] = "drain";
      foreach (gens[s]) gens[s] = new(bus, s);
      checks = new(bus);
      scoreboard = new(bus, log, checks);
    endfunction

    task wait_cycles(int unsigned count);
      repeat (count) @(posedge vif.clk);
    endtask

    task load_key();
      aes_key_t key = aes_key_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      int unsigned count = 0;
      @(posedge vif.clk);
      #1;
      vif.key_load <= 1'b1;
      vif.key <= key;
      checks.key = key;
      scoreboard.key = key;
      @(posedge vif.clk);
      #1;
      vif.key_load <= 1'b0;
      do begin
        @(negedge vif.clk);
        count++;
      end while (!vif.key_ready && count < KEY_READY_LIMIT);
      log.check(GROUP_MODEL, vif.key_ready, "key not ready");
    endtask

    task drain();
      int unsigned count = 0;
      while (count < DRAIN_LIMIT) begin
        bit done = checks.idle() && scoreboard.outstanding() == 0;
        foreach (gens[s]) done &= gens[s].idle();
        if (done) break;
        @(posedge vif.clk);
        count++;
      end
      log.check(GROUP_DRAIN, count < DRAIN_LIMIT, $sformatf(
                "%0d tags and %0d checks still open after %0d cycles",
                scoreboard.outstanding(),
                checks.active.size(),
                DRAIN_LIMIT
                ));
    endtask

    task traffic(int unsigned batches, bit busy, int unsigned trk_checks, int unsigned seq_checks);
      foreach (gens[s]) gens[s].push(batches, busy);
      checks.pending[0] += trk_checks;
      checks.pending[1] += seq_checks;
    endtask

    // Zeroize in mid-traffic: the engine drops every line it holds, and so must the share
    task zeroize();
      wait_cycles($urandom_range(20, 120));
      @(posedge vif.clk);
      foreach (gens[s]) gens[s].halt = 1'b1;
      checks.halt = 1'b1;
      #1;
      vif.zeroize <= 1'b1;
      @(posedge vif.clk);
      #1;
      vif.zeroize <= 1'b0;
      @(negedge vif.clk);
      foreach (gens[s]) gens[s].flush();
      checks.flush();
      scoreboard.clear();
      wait_cycles(20);
      foreach (gens[s]) gens[s].halt = 1'b0;
      checks.halt = 1'b0;
    endtask

    task run();
      vif.rst_n <= 1'b0;
      vif.key_load <= 1'b0;
      vif.key <= '0;
      vif.zeroize <= 1'b0;
      vif.gen_valid <= '0;
      checks.reset_inputs();
      wait_cycles(4);
      #1;
      vif.rst_n <= 1'b1;
      wait_cycles(2);
      log.check(GROUP_MODEL, model_self_test() == 0, "libcrypto model failed its self test");

      fork
        gens[0].run();
        gens[1].run();
        gens[2].run();
        checks.run();
        scoreboard.run();
      join_none

      load_key();

      // Sources with gaps, then all three back to back beside checks
      traffic(2, 1'b0, 20, 8);
      drain();
      traffic(3, 1'b1, 60, 24);
      drain();

      // Zeroize with lines in the engine, then a new key and more traffic
      repeat (2) begin
        traffic(2, 1'b1, 30, 8);
        zeroize();
        load_key();
        traffic(2, 1'b0, 20, 8);
        drain();
      end

      // Lone checks with nothing else in the engine, whose clock gate then closes at once
      repeat (4) begin
        traffic(0, 1'b0, 1, 0);
        drain();
        wait_cycles(30);
      end
      log.check(GROUP_CHECK, vif.gate_closed_after_result > 0, $sformatf(
                "engine clock gate closed right after a check result %0d times",
                vif.gate_closed_after_result
                ));

      for (int s = 0; s < NUM_SOURCES; s++) begin
        string counts = "";
        int unsigned missing = 0;
        for (int v = 0; v < NUM_LEVELS; v++) begin
          counts = {counts, $sformatf(" %0d", scoreboard.level_tags[s][v])};
          if (scoreboard.level_tags[s][v] == 0) missing++;
        end
        $display("%s: %0d tags, node tags by level 0 to 7:%s", source_name(s),
                 scoreboard.source_tags[s], counts);
        log.check(GROUP_LEVELS, missing == 0, $sformatf(
                  "%s: %0d levels without a node tag", source_name(s), missing));
      end
      $display("checks: %0d tracker results, %0d sequencer results, %0d mismatches",
               scoreboard.trk_results, scoreboard.seq_results, scoreboard.mismatches);
      $display("collisions: %0d opens, %0d tags, %0d masks, %0d cycles with three lines waiting",
               scoreboard.open_collisions, scoreboard.tag_collisions, scoreboard.mask_collisions,
               scoreboard.gen_contention);
      log.check(GROUP_SEQ_SLOTS, scoreboard.seq_results > 0, "no sequencer check finished");
      log.check(GROUP_SEQ_SLOTS,
                scoreboard.open_collisions > 0 && scoreboard.tag_collisions > 0
                && scoreboard.mask_collisions > 0,
                "the sequencer never met the tracker");
      log.check(GROUP_ROUTE, scoreboard.gen_contention > 0, "the three sources never met");
      log.report();
      if (log.total_errors() == 0) $display("PASS tb_mac_share");
      else $error("FAIL tb_mac_share: %0d errors", log.total_errors());
    endtask
  endclass

endpackage
