// MAC engine testbench classes
// verilator lint_off DECLFILENAME
// The package holds every class of the testbench, so class names never match the file name.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
// Lint does not see class members that are set and read through handles.
package mac_engine_tb_pkg;

  import bm_pkg::*;
  import bm_check_log_pkg::*;
  import bm_crypto_pkg::*;

  // A mask request taken this many cycles before beat 3 counts as in for the
  // timing rule. Taken requests can queue for the three mask cores behind
  // other masks and generated tags, so this allows for a queue of about a
  // dozen jobs and not just one pass of a core.
  localparam int unsigned MASK_LATENCY = 64;
  localparam int unsigned LATE_LIMIT = 64;
  localparam int unsigned GEN_LIMIT = 200;
  localparam int unsigned HOLD_SPACING = 8;
  localparam int unsigned KEY_READY_LIMIT = 200;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned NUM_DESTS = 2 ** CHK_SLOT_W;
  localparam int unsigned DROP_LIMIT = 400;

  typedef enum logic [3:0] {
    GROUP_MODEL,
    GROUP_MATCH,
    GROUP_TIMING,
    GROUP_PROTOCOL,
    GROUP_GEN_TAG,
    GROUP_GEN_PROGRESS,
    GROUP_HOLD,
    GROUP_KEY,
    GROUP_ZEROIZE,
    GROUP_BUSY,
    GROUP_RESET,
    NUM_GROUPS
  } check_group_e;

  typedef enum logic [1:0] {
    CORRUPT_NONE,
    CORRUPT_TAG,
    CORRUPT_DATA,
    CORRUPT_COUNTER
  } corrupt_e;

  typedef enum {
    ORDER_EARLY,
    ORDER_BETWEEN,
    ORDER_LATE,
    ORDER_MIXED
  } order_e;

  function automatic logic [63:0] random_word(int unsigned width);
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    case ($urandom_range(
        15
    ))
      0: value = '0;
      1: value = '1;
      default: ;
    endcase
    return value & ((64'd1 << width) - 1);
  endfunction

  function automatic block_t random_block();
    return block_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // One data-line check and its progress through the ports. A position p of
  // the mask or tag means it goes out once p beats have been presented, so 0
  // is before the beats and 4 after them.
  class mac_check;
    chk_slot_t slot;
    line_addr_t line_addr;
    major_t major;
    minor_t minor;
    block_t beats[BEATS_PER_LINE];
    corrupt_e corrupt;
    int unsigned corrupt_beat;
    int unsigned corrupt_bit;
    int unsigned mask_pos;
    int unsigned tag_pos;
    int unsigned mask_wait;
    int unsigned tag_wait;
    int unsigned stream_wait;

    int unsigned open_cycle;
    int unsigned tag_cycle;
    int unsigned complete_cycle;
    int unsigned beats_sent;
    bit mask_offered;
    bit mask_taken;
    bit tag_sent;
    bit in_stream;

    function bit complete();
      return beats_sent == BEATS_PER_LINE && mask_taken && tag_sent;
    endfunction
  endclass

  class gen_line;
    mac_kind_e kind;
    line_addr_t line_addr;
    major_t major;
    minor_t minor;
    logic [TREE_LEVEL_W-1:0] level;
    logic [CHK_SLOT_W-1:0] dest;
    block_t beats[BEATS_PER_LINE];
    int unsigned gap;
    int unsigned done_cycle;
  endclass

  // One randomize() call a batch; the checks are drawn in post_randomize
  class check_batch;
    rand int unsigned count;
    rand order_e order;
    rand int unsigned corrupt_percent;
    mac_check items[$];

    constraint count_c {count inside {[8 : 64]};}
    constraint corrupt_c {corrupt_percent inside {[0 : 60]};}

    function void post_randomize();
      mac_check item;
      items.delete();
      for (int unsigned n = 0; n < count; n++) begin
        item = new();
        item.line_addr = line_addr_t'(random_word(LINE_ADDR_W));
        item.major = major_t'(random_word(MAJOR_W));
        item.minor = minor_t'(random_word(MINOR_W));
        foreach (item.beats[b]) item.beats[b] = random_block();
        item.corrupt = CORRUPT_NONE;
        if ($urandom_range(99) < corrupt_percent) item.corrupt = corrupt_e'($urandom_range(1, 3));
        item.corrupt_beat = $urandom_range(BEATS_PER_LINE - 1);
        item.corrupt_bit  = $urandom_range(BLOCK_W - 1);
        case (order)
          ORDER_EARLY: begin
            item.mask_pos = 0;
            item.tag_pos  = 0;
          end
          ORDER_BETWEEN: begin
            item.mask_pos = $urandom_range(1, 3);
            item.tag_pos  = $urandom_range(1, 3);
          end
          ORDER_LATE: begin
            item.mask_pos = BEATS_PER_LINE;
            item.tag_pos  = BEATS_PER_LINE;
          end
          default: begin
            item.mask_pos = $urandom_range(BEATS_PER_LINE);
            item.tag_pos  = $urandom_range(BEATS_PER_LINE);
          end
        endcase
        item.mask_wait = ($urandom_range(1) == 0) ? 0 : $urandom_range(8);
        item.tag_wait = ($urandom_range(1) == 0) ? 0 : $urandom_range(8);
        item.stream_wait = (order == ORDER_EARLY) ?
            $urandom_range(MASK_LATENCY, MASK_LATENCY + 32) : $urandom_range(4);
        items.push_back(item);
      end
    endfunction
  endclass

  class gen_batch;
    rand int unsigned count;
    rand int unsigned node_percent;
    rand bit back_to_back;
    gen_line items[$];

    constraint count_c {count inside {[4 : 24]};}
    constraint node_c {node_percent inside {[0 : 100]};}

    function void post_randomize();
      gen_line item;
      items.delete();
      for (int unsigned n = 0; n < count; n++) begin
        item = new();
        item.kind = ($urandom_range(99) < node_percent) ? MAC_KIND_NODE : MAC_KIND_DATA;
        item.line_addr = line_addr_t'(random_word(LINE_ADDR_W));
        item.major = major_t'(random_word(MAJOR_W));
        item.minor = minor_t'(random_word(MINOR_W));
        item.level = TREE_LEVEL_W'($urandom_range(TREE_DEPTH_MAX - 1));
        foreach (item.beats[b]) item.beats[b] = random_block();
        item.gap = back_to_back ? 0 : $urandom_range(20);
        items.push_back(item);
      end
    endfunction
  endclass

  // Drives open, mask, tag and the read-beat stream of the data-line checks
  class check_driver;
    virtual mac_engine_if vif;
    aes_key_t key;
    mac_check pending[$];
    mac_check active[$];
    mac_check stream[$];
    mac_check current;
    mac_check mask_offer;
    bit slot_busy[NUM_CHK_SLOTS];
    bit halt;
    bit saturate;
    int unsigned line_gap;
    int unsigned max_line_gap;

    function new(virtual mac_engine_if bus);
      vif = bus;
      max_line_gap = 6;
    endfunction

    function bit idle();
      return pending.size() == 0 && active.size() == 0;
    endfunction

    function void flush();
      pending.delete();
      active.delete();
      stream.delete();
      current = null;
      mask_offer = null;
      foreach (slot_busy[s]) slot_busy[s] = 1'b0;
    endfunction

    task reset_inputs();
      vif.open_valid <= 1'b0;
      vif.open_slot <= '0;
      vif.mask_valid <= 1'b0;
      vif.mask <= '0;
      vif.tag_valid <= 1'b0;
      vif.tag_slot <= '0;
      vif.tag <= '0;
      vif.rbeat_valid <= 1'b0;
      vif.rbeat_slot <= '0;
      vif.rbeat_index <= '0;
      vif.rbeat_data <= '0;
    endtask

    function tag_t stored_tag(mac_check check);
      line_t  line;
      tag_t   tag;
      minor_t minor;
      line  = line_from_beats(check.beats);
      minor = (check.corrupt == CORRUPT_COUNTER) ? check.minor + 1'b1 : check.minor;
      tag   = data_tag_of(key, check.line_addr, check.major, minor, line);
      if (check.corrupt == CORRUPT_TAG) tag[check.corrupt_bit%TAG_W] ^= 1'b1;
      return tag;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        #1;
        drive_controls();
        #1;
        drive_beat();
        @(negedge vif.clk);
        sample ();
      end
    endtask

    function int pick_free_slot();
      int free_slots[$];
      foreach (slot_busy[s]) if (!slot_busy[s]) free_slots.push_back(s);
      if (free_slots.size() == 0) return -1;
      return free_slots[$urandom_range(free_slots.size()-1)];
    endfunction

    task drive_controls();
      int unsigned cycle = vif.cycle;
      bit tag_driven = 1'b0;
      int slot;

      vif.open_valid <= 1'b0;
      vif.open_slot <= chk_slot_t'($urandom());
      vif.tag_valid <= 1'b0;
      vif.tag_slot <= chk_slot_t'($urandom());
      vif.tag <= tag_t'({$urandom(), $urandom()});
      if (halt || !vif.rst_n) begin
        vif.mask_valid <= 1'b0;
        return;
      end

      // Stored tags
      foreach (active[i]) begin
        mac_check check = active[i];
        if (check.open_cycle < cycle && !check.tag_sent && check.beats_sent >= check.tag_pos) begin
          if (check.tag_wait > 0) check.tag_wait--;
          else if (!tag_driven) begin
            vif.tag_valid <= 1'b1;
            vif.tag_slot <= check.slot;
            vif.tag <= stored_tag(check);
            check.tag_sent = 1'b1;
            check.tag_cycle = cycle;
            tag_driven = 1'b1;
          end
        end
      end

      // Mask requests
      if (mask_offer == null) begin
        foreach (active[i]) begin
          mac_check check = active[i];
          if (check.open_cycle < cycle && !check.mask_offered && check.beats_sent >= check.mask_pos) begin
            if (check.mask_wait > 0) check.mask_wait--;
            else if (mask_offer == null) begin
              mask_offer = check;
              check.mask_offered = 1'b1;
            end
          end
        end
      end
      if (mask_offer != null) begin
        vif.mask_valid <= 1'b1;
        vif.mask <= '{
            slot: mask_offer.slot,
            line_addr: mask_offer.line_addr,
            major: mask_offer.major,
            minor: mask_offer.minor
        };
      end else begin
        vif.mask_valid <= 1'b0;
        vif.mask <= mac_chk_req_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      end

      // Lines whose early parts are in join the read stream
      foreach (active[i]) begin
        mac_check check = active[i];
        if (!check.in_stream && check.open_cycle < cycle &&
            (check.mask_pos > 0 || check.mask_taken) &&
            (check.tag_pos > 0 || (check.tag_sent && check.tag_cycle < cycle))) begin
          if (check.stream_wait > 0) check.stream_wait--;
          else begin
            check.in_stream = 1'b1;
            stream.push_back(check);
          end
        end
      end

      // Opens
      if (pending.size() > 0) begin
        slot = pick_free_slot();
        if (slot >= 0) begin
          mac_check check = pending.pop_front();
          check.slot = chk_slot_t'(slot);
          check.open_cycle = cycle;
          slot_busy[slot] = 1'b1;
          active.push_back(check);
          vif.open_valid <= 1'b1;
          vif.open_slot  <= check.slot;
        end
      end
    endtask

    // Called once the hold output of this cycle has settled
    task drive_beat();
      block_t data;
      vif.rbeat_valid <= 1'b0;
      vif.rbeat_slot  <= chk_slot_t'($urandom());
      vif.rbeat_index <= BEAT_W'($urandom());
      vif.rbeat_data  <= random_block();
      if (halt || !vif.rst_n || vif.hold) return;
      if (current == null) begin
        if (line_gap > 0) begin
          line_gap--;
          return;
        end
        if (stream.size() == 0) return;
        current = stream.pop_front();
      end
      data = current.beats[current.beats_sent];
      if (current.corrupt == CORRUPT_DATA && current.corrupt_beat == current.beats_sent)
        data[current.corrupt_bit] ^= 1'b1;
      vif.rbeat_valid <= 1'b1;
      vif.rbeat_slot  <= current.slot;
      vif.rbeat_index <= BEAT_W'(current.beats_sent);
      vif.rbeat_data  <= data;
      current.beats_sent++;
      if (current.beats_sent == BEATS_PER_LINE) begin
        current  = null;
        line_gap = saturate ? 0 : (($urandom_range(1) == 0) ? 0 : $urandom_range(max_line_gap));
      end
    endtask

    // Slots are freed by their result, or dropped long after the deadline
    // that the scoreboard has already reported
    function void sample ();
      int unsigned cycle = vif.cycle;
      if (mask_offer != null && vif.mask_ready) begin
        mask_offer.mask_taken = 1'b1;
        mask_offer = null;
      end
      for (int i = active.size() - 1; i >= 0; i--) begin
        mac_check check = active[i];
        if (check.complete() && check.complete_cycle == 0) check.complete_cycle = cycle;
        if ((vif.result_valid && vif.result_slot == check.slot && check.complete()) ||
            (check.complete() && cycle > check.complete_cycle + DROP_LIMIT)) begin
          slot_busy[check.slot] = 1'b0;
          active.delete(i);
        end
      end
    endfunction
  endclass

  // Drives line beats on the generation port
  class gen_driver;
    virtual mac_engine_if vif;
    gen_line pending[$];
    gen_line outstanding[$];
    gen_line current;
    int unsigned beat;
    int unsigned gap;
    bit halt;
    bit driven;
    bit dest_busy[NUM_DESTS];

    function new(virtual mac_engine_if bus);
      vif = bus;
    endfunction

    function bit idle();
      return pending.size() == 0 && current == null && outstanding.size() == 0;
    endfunction

    function void flush();
      pending.delete();
      outstanding.delete();
      current = null;
      foreach (dest_busy[d]) dest_busy[d] = 1'b0;
    endfunction

    task reset_inputs();
      vif.gen_valid <= 1'b0;
      vif.gen_beat  <= '0;
    endtask

    task run();
      forever begin
        @(posedge vif.clk);
        #1;
        drive();
        @(negedge vif.clk);
        sample ();
      end
    endtask

    function int pick_free_dest();
      int free_dests[$];
      foreach (dest_busy[d]) if (!dest_busy[d]) free_dests.push_back(d);
      if (free_dests.size() == 0) return -1;
      return free_dests[$urandom_range(free_dests.size()-1)];
    endfunction

    task drive();
      int dest;
      driven = 1'b0;
      vif.gen_valid <= 1'b0;
      vif.gen_beat <= mac_gen_beat_t'({
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      });
      if (halt || !vif.rst_n) return;
      if (current == null) begin
        if (gap > 0) begin
          gap--;
          return;
        end
        if (pending.size() == 0) return;
        dest = pick_free_dest();
        if (dest < 0) return;
        current = pending.pop_front();
        current.dest = CHK_SLOT_W'(dest);
        dest_busy[dest] = 1'b1;
        beat = 0;
      end
      vif.gen_valid <= 1'b1;
      vif.gen_beat <= '{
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

    function void sample ();
      int unsigned cycle = vif.cycle;
      if (driven && vif.gen_ready) begin
        beat++;
        if (beat == BEATS_PER_LINE) begin
          current.done_cycle = cycle;
          outstanding.push_back(current);
          gap = current.gap;
          current = null;
        end
      end
      for (int i = outstanding.size() - 1; i >= 0; i--) begin
        gen_line line = outstanding[i];
        if ((vif.rsp_valid && vif.rsp.dest == line.dest) || cycle > line.done_cycle + DROP_LIMIT) begin
          dest_busy[line.dest] = 1'b0;
          outstanding.delete(i);
        end
      end
    endfunction
  endclass

  class slot_state;
    bit open;
    bit done;
    bit has_mask;
    bit has_tag;
    bit reported;
    bit strict;
    bit expect_match;
    mac_chk_req_t mask;
    int unsigned mask_cycle;
    tag_t tag;
    int unsigned tag_cycle;
    int unsigned beats;
    block_t data[BEATS_PER_LINE];
    int unsigned beat3_cycle;
    int unsigned deadline;

    function bit complete();
      return open && has_mask && has_tag && beats == BEATS_PER_LINE;
    endfunction
  endclass

  typedef struct {
    tag_t tag;
    int unsigned cycle;
    mac_kind_e kind;
  } gen_expect_t;

  class mac_scoreboard;
    check_log log;
    aes_key_t key;
    bit key_loaded;
    bit zeroized;
    bit waiting_ready;
    int unsigned load_cycle;
    int unsigned zeroize_cycle;
    slot_state slots[NUM_CHK_SLOTS];
    gen_expect_t gen_expect[chk_slot_t];
    mac_gen_beat_t gen_first;
    block_t gen_data[BEATS_PER_LINE];
    int unsigned gen_beats;
    bit any_hold;
    int unsigned last_hold;
    int unsigned wait_count;
    int unsigned results;
    int unsigned mismatches;
    int unsigned strict_results;
    int unsigned node_tags;
    int unsigned data_tags;
    int unsigned holds;
    int unsigned beats_seen;

    function new(check_log checks);
      log = checks;
      foreach (slots[s]) slots[s] = new();
    endfunction

    function void clear();
      foreach (slots[s]) slots[s] = new();
      gen_expect.delete();
      gen_beats = 0;
    endfunction

    // Result expected once every part of a check is in
    function void try_complete(chk_slot_t slot, int unsigned cycle);
      slot_state state = slots[slot];
      int unsigned last;
      line_t line;
      if (!state.complete()) return;
      line = line_from_beats(state.data);
      state.expect_match = data_tag_of(key, state.mask.line_addr, state.mask.major,
                                       state.mask.minor, line) == state.tag;
      state.strict = state.tag_cycle < state.beat3_cycle &&
          state.mask_cycle + MASK_LATENCY <= state.beat3_cycle;
      last = cycle;
      state.deadline = state.strict ? state.beat3_cycle + 1 : last + LATE_LIMIT;
    endfunction

    function void on_open(chk_slot_t slot, int unsigned cycle);
      log.check(GROUP_PROTOCOL, !slots[slot].open || slots[slot].done, $sformatf(
                "cycle %0d: slot %0d reopened before its result", cycle, slot));
      slots[slot] = new();
      slots[slot].open = 1'b1;
    endfunction

    function void on_mask(mac_chk_req_t mask, int unsigned cycle);
      slot_state state = slots[mask.slot];
      log.check(GROUP_PROTOCOL, state.open && !state.has_mask && !state.done, $sformatf(
                "cycle %0d: mask for slot %0d taken without an open check", cycle, mask.slot));
      state.has_mask = 1'b1;
      state.mask = mask;
      state.mask_cycle = cycle;
      try_complete(mask.slot, cycle);
    endfunction

    function void on_tag(chk_slot_t slot, tag_t tag, int unsigned cycle);
      slot_state state = slots[slot];
      state.has_tag = 1'b1;
      state.tag = tag;
      state.tag_cycle = cycle;
      try_complete(slot, cycle);
    endfunction

    function void on_beat(chk_slot_t slot, logic [BEAT_W-1:0] index, block_t data,
                          int unsigned cycle);
      slot_state state = slots[slot];
      beats_seen++;
      if (state.beats >= BEATS_PER_LINE) return;
      state.data[state.beats] = data;
      if (index == BEAT_W'(BEATS_PER_LINE - 1)) state.beat3_cycle = cycle;
      state.beats++;
      try_complete(slot, cycle);
    endfunction

    function void on_result(chk_slot_t slot, bit match, int unsigned cycle);
      slot_state state = slots[slot];
      results++;
      if (zeroized) begin
        log.check(GROUP_ZEROIZE, 1'b0, $sformatf(
                  "cycle %0d: result for slot %0d after zeroize", cycle, slot));
        return;
      end
      log.check(GROUP_PROTOCOL, state.complete() && !state.done, $sformatf(
                "cycle %0d: result for slot %0d (open %0b, done %0b, mask %0b, tag %0b, %0d beats)",
                cycle,
                slot,
                state.open,
                state.done,
                state.has_mask,
                state.has_tag,
                state.beats
                ));
      if (!state.complete() || state.done) return;
      state.done = 1'b1;
      if (!state.expect_match) mismatches++;
      log.check(GROUP_MATCH, match == state.expect_match, $sformatf(
                "cycle %0d: slot %0d line %h major %h minor %h: match %0b, expected %0b",
                cycle,
                slot,
                state.mask.line_addr,
                state.mask.major,
                state.mask.minor,
                match,
                state.expect_match
                ));
      if (state.strict) begin
        strict_results++;
        log.check(GROUP_TIMING, cycle == state.beat3_cycle + 1, $sformatf(
                  "cycle %0d: slot %0d result %0d cycles after beat 3 (mask taken in cycle %0d, tag in cycle %0d, beat 3 in cycle %0d)",
                  cycle,
                  slot,
                  cycle - state.beat3_cycle,
                  state.mask_cycle,
                  state.tag_cycle,
                  state.beat3_cycle
                  ));
      end else begin
        log.check(GROUP_TIMING, cycle <= state.deadline, $sformatf(
                  "cycle %0d: slot %0d result %0d cycles late", cycle, slot, cycle - state.deadline
                  ));
      end
    endfunction

    function void on_gen_beat(mac_gen_beat_t beat, int unsigned cycle);
      line_t line;
      tag_t  tag;
      if (gen_beats == 0) gen_first = beat;
      gen_data[gen_beats] = beat.data;
      gen_beats++;
      if (gen_beats < BEATS_PER_LINE) return;
      gen_beats = 0;
      line = line_from_beats(gen_data);
      if (gen_first.kind == MAC_KIND_NODE)
        tag = node_tag_of(key, gen_first.line_addr, gen_first.level, line);
      else tag = data_tag_of(key, gen_first.line_addr, gen_first.major, gen_first.minor, line);
      gen_expect[gen_first.dest] = '{tag: tag, cycle: cycle, kind: gen_first.kind};
    endfunction

    function void on_gen_rsp(mac_gen_rsp_t rsp, int unsigned cycle);
      if (zeroized) begin
        log.check(GROUP_ZEROIZE, 1'b0, $sformatf("cycle %0d: generated tag after zeroize", cycle));
        return;
      end
      if (!gen_expect.exists(rsp.dest)) begin
        log.check(GROUP_GEN_TAG, 1'b0, $sformatf(
                  "cycle %0d: generated tag for destination %0d, which has no line", cycle, rsp.dest
                  ));
        return;
      end
      if (gen_expect[rsp.dest].kind == MAC_KIND_NODE) node_tags++;
      else data_tags++;
      log.check(GROUP_GEN_TAG, rsp.tag == gen_expect[rsp.dest].tag, $sformatf(
                "cycle %0d: destination %0d %s tag %h, expected %h",
                cycle,
                rsp.dest,
                gen_expect[rsp.dest].kind == MAC_KIND_NODE ? "node" : "data",
                rsp.tag,
                gen_expect[rsp.dest].tag
                ));
      log.check(GROUP_GEN_PROGRESS, cycle <= gen_expect[rsp.dest].cycle + GEN_LIMIT, $sformatf(
                "cycle %0d: tag for destination %0d after %0d cycles",
                cycle,
                rsp.dest,
                cycle - gen_expect[rsp.dest].cycle
                ));
      gen_expect.delete(rsp.dest);
    endfunction

    // Parts that arrived before a key load belong to no check
    function void on_key_load(aes_key_t new_key, int unsigned cycle);
      clear();
      key = new_key;
      key_loaded = 1'b1;
      zeroized = 1'b0;
      waiting_ready = 1'b1;
      load_cycle = cycle;
    endfunction

    // Nothing is taken or answered in reset, and the key is gone after it
    function void on_reset(bit key_ready, bit mask_ready, bit gen_ready, bit result_valid,
                           bit rsp_valid, int unsigned cycle);
      log.check(GROUP_RESET, !key_ready && !mask_ready && !gen_ready && !result_valid && !rsp_valid,
                $sformatf(
                "cycle %0d: in reset with key ready %0b, mask ready %0b, generation ready %0b, result %0b, tag %0b",
                cycle,
                key_ready,
                mask_ready,
                gen_ready,
                result_valid,
                rsp_valid
                ));
      on_zeroize(cycle);
    endfunction

    function void on_zeroize(int unsigned cycle);
      clear();
      key_loaded = 1'b0;
      zeroized = 1'b1;
      waiting_ready = 1'b0;
      zeroize_cycle = cycle;
    endfunction

    // Per-cycle rules on hold, key ready and overdue results
    function void on_cycle(bit hold, bit rbeat_valid, bit gen_valid, bit gen_ready, bit key_ready,
                           int unsigned cycle);
      if (hold) begin
        holds++;
        log.check(GROUP_HOLD, !any_hold || cycle - last_hold >= HOLD_SPACING, $sformatf(
                  "cycle %0d: hold %0d cycles after the previous one", cycle, cycle - last_hold));
        any_hold  = 1'b1;
        last_hold = cycle;
      end
      log.check(GROUP_PROTOCOL, !(hold && rbeat_valid), $sformatf(
                "cycle %0d: testbench presented a beat during hold", cycle));

      if (gen_valid && !gen_ready && key_ready && !hold) begin
        wait_count++;
        log.check(GROUP_HOLD, wait_count < HOLD_SPACING, $sformatf(
                  "cycle %0d: generation beat waited %0d cycles without a hold", cycle, wait_count
                  ));
        if (wait_count >= HOLD_SPACING) wait_count = 0;
      end else wait_count = 0;

      if (zeroized && cycle > zeroize_cycle)
        log.check(GROUP_ZEROIZE, !key_ready, $sformatf("cycle %0d: key ready after zeroize", cycle
                  ));
      if (key_loaded && cycle == load_cycle + 1)
        log.check(GROUP_KEY, !key_ready, $sformatf(
                  "cycle %0d: key ready right after a key load", cycle));
      if (waiting_ready && cycle > load_cycle + 1) begin
        if (key_ready) begin
          waiting_ready = 1'b0;
          log.check(GROUP_KEY, 1'b1, "");
        end else if (cycle - load_cycle > KEY_READY_LIMIT) begin
          waiting_ready = 1'b0;
          log.check(GROUP_KEY, 1'b0, $sformatf(
                    "cycle %0d: key not ready %0d cycles after its load", cycle, cycle - load_cycle
                    ));
        end
      end
    endfunction

    function void check_overdue(int unsigned cycle);
      foreach (slots[s]) begin
        slot_state state = slots[s];
        if (state.complete() && !state.done && !state.reported && cycle > state.deadline) begin
          state.reported = 1'b1;
          log.check(GROUP_TIMING, 1'b0, $sformatf(
                    "cycle %0d: slot %0d has no result, due in cycle %0d%s",
                    cycle,
                    s,
                    state.deadline,
                    state.strict ? " by the timing rule" : ""
                    ));
        end
      end
      foreach (gen_expect[d]) begin
        if (cycle == gen_expect[d].cycle + GEN_LIMIT + 1)
          log.check(GROUP_GEN_PROGRESS, 1'b0, $sformatf(
                    "cycle %0d: no tag for destination %0d within %0d cycles", cycle, d, GEN_LIMIT
                    ));
      end
    endfunction

    function int unsigned outstanding();
      int unsigned count = gen_expect.size();
      foreach (slots[s]) if (slots[s].open && !slots[s].done) count++;
      return count;
    endfunction
  endclass

  class mac_monitor;
    virtual mac_engine_if vif;
    mac_scoreboard scoreboard;

    function new(virtual mac_engine_if bus, mac_scoreboard board);
      vif = bus;
      scoreboard = board;
    endfunction

    // Sampled mid-cycle, after every input and output of the cycle has settled
    task run();
      int unsigned cycle;
      forever begin
        @(negedge vif.clk);
        cycle = vif.cycle;
        if (!vif.rst_n) begin
          scoreboard.on_reset(vif.key_ready, vif.mask_ready, vif.gen_ready, vif.result_valid,
                              vif.rsp_valid, cycle);
          continue;
        end
        scoreboard.on_cycle(vif.hold, vif.rbeat_valid, vif.gen_valid, vif.gen_ready, vif.key_ready,
                            cycle);
        if (vif.result_valid) scoreboard.on_result(vif.result_slot, vif.result_match, cycle);
        if (vif.rsp_valid) scoreboard.on_gen_rsp(vif.rsp, cycle);
        scoreboard.check_overdue(cycle);
        if (vif.open_valid) scoreboard.on_open(vif.open_slot, cycle);
        if (vif.mask_valid && vif.mask_ready) scoreboard.on_mask(vif.mask, cycle);
        if (vif.tag_valid) scoreboard.on_tag(vif.tag_slot, vif.tag, cycle);
        if (vif.rbeat_valid)
          scoreboard.on_beat(vif.rbeat_slot, vif.rbeat_index, vif.rbeat_data, cycle);
        if (vif.gen_valid && vif.gen_ready) scoreboard.on_gen_beat(vif.gen_beat, cycle);
        if (vif.zeroize) scoreboard.on_zeroize(cycle);
        if (vif.key_load) scoreboard.on_key_load(vif.key, cycle);
      end
    endtask
  endclass

  class mac_env;
    virtual mac_engine_if vif;
    check_log log;
    check_driver checks;
    gen_driver gens;
    mac_monitor monitor;
    mac_scoreboard scoreboard;

    function new(virtual mac_engine_if bus);
      vif = bus;
      log = new(NUM_GROUPS);
      log.names[GROUP_MODEL] = "model self test";
      log.names[GROUP_MATCH] = "check results";
      log.names[GROUP_TIMING] = "check timing";
      log.names[GROUP_PROTOCOL] = "check protocol";
      log.names[GROUP_GEN_TAG] = "generated tags";
      log.names[GROUP_GEN_PROGRESS] = "generation progress";
      log.names[GROUP_HOLD] = "read hold";
      log.names[GROUP_KEY] = "key load";
      log.names[GROUP_ZEROIZE] = "zeroize";
      log.names[GROUP_BUSY] = "busy flag";
      log.names[GROUP_RESET] = "reset";
      checks = new(bus);
      gens = new(bus);
      scoreboard = new(log);
      monitor = new(bus, scoreboard);
    endfunction

    function aes_key_t random_key();
      return aes_key_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    endfunction

    task wait_cycles(int unsigned count);
      repeat (count) @(posedge vif.clk);
    endtask

    task push_checks(int unsigned batches, bit force_order = 1'b0,
                     order_e batch_order = ORDER_MIXED);
      check_batch batch = new();
      repeat (batches) begin
        if (force_order) begin
          if (batch.randomize() with {order == batch_order;} == 0)
            $fatal(1, "check batch randomize failed");
        end else if (batch.randomize() == 0) $fatal(1, "check batch randomize failed");
        foreach (batch.items[i]) checks.pending.push_back(batch.items[i]);
      end
    endtask

    task push_gens(int unsigned batches, bit no_gaps = 1'b0);
      gen_batch batch = new();
      repeat (batches) begin
        if (batch.randomize() with {back_to_back == no_gaps;} == 0)
          $fatal(1, "generation batch randomize failed");
        foreach (batch.items[i]) gens.pending.push_back(batch.items[i]);
      end
    endtask

    task drain();
      int unsigned count = 0;
      while (!(checks.idle() && gens.idle()) && count < 100000) begin
        @(posedge vif.clk);
        count++;
      end
      wait_cycles(4);
      log.check(GROUP_PROTOCOL, scoreboard.outstanding() == 0, $sformatf(
                "%0d checks or tags never answered", scoreboard.outstanding()));
    endtask

    task check_idle_busy();
      wait_cycles(IDLE_CYCLES);
      @(negedge vif.clk);
      log.check(GROUP_BUSY, !vif.busy, $sformatf(
                "busy still high after %0d idle cycles", IDLE_CYCLES));
    endtask

    task pulse_key_load(aes_key_t key);
      @(posedge vif.clk);
      #1;
      vif.key_load <= 1'b1;
      vif.key <= key;
      checks.key = key;
      @(posedge vif.clk);
      #1;
      vif.key_load <= 1'b0;
      vif.key <= random_key();
    endtask

    task load_key(aes_key_t key);
      int unsigned count = 0;
      pulse_key_load(key);
      do begin
        @(negedge vif.clk);
        count++;
      end while (!vif.key_ready && count < 2 * KEY_READY_LIMIT);
    endtask

    // Traffic stops in the cycle of the zeroize pulse
    task zeroize();
      @(posedge vif.clk);
      checks.halt = 1'b1;
      gens.halt   = 1'b1;
      #1;
      vif.zeroize <= 1'b1;
      @(posedge vif.clk);
      #1;
      vif.zeroize <= 1'b0;
      checks.flush();
      gens.flush();
    endtask

    // Reset in mid-traffic. Open, stored tag and a beat of one slot arrive in
    // the first cycle after it, before any key.
    task reset_in_traffic();
      chk_slot_t slot = chk_slot_t'($urandom_range(NUM_CHK_SLOTS - 1));
      checks.saturate = 1'b1;
      push_checks(10);
      push_gens(4, 1'b1);
      wait_cycles($urandom_range(50, 300));
      @(posedge vif.clk);
      checks.halt = 1'b1;
      gens.halt   = 1'b1;
      #1;
      vif.rst_n <= 1'b0;
      wait_cycles($urandom_range(1, 4));
      checks.flush();
      gens.flush();
      #1;
      vif.rst_n <= 1'b1;
      #1;
      vif.open_valid <= 1'b1;
      vif.open_slot <= slot;
      vif.tag_valid <= 1'b1;
      vif.tag_slot <= slot;
      vif.rbeat_valid <= 1'b1;
      vif.rbeat_slot <= slot;
      vif.rbeat_index <= '0;
      wait_cycles(40);
      checks.halt = 1'b0;
      gens.halt = 1'b0;
      checks.saturate = 1'b0;
      load_key(random_key());
      push_checks(6);
      push_gens(3);
      drain();
    endtask

    task reset();
      checks.reset_inputs();
      gens.reset_inputs();
      vif.key_load <= 1'b0;
      vif.key <= '0;
      vif.zeroize <= 1'b0;
      vif.rst_n <= 1'b0;
      wait_cycles(5);
      #1;
      vif.rst_n <= 1'b1;
      wait_cycles(2);
      log.check(GROUP_KEY, !vif.key_ready && !vif.result_valid && !vif.rsp_valid,
                "key ready or a result valid out of reset");
    endtask

    task run();
      reset();
      log.check(GROUP_MODEL, model_self_test() == 0, "libcrypto model failed its self test");

      fork
        checks.run();
        gens.run();
        monitor.run();
      join_none

      load_key(random_key());

      // Each arrival order alone, then mixed with gaps
      push_checks(4, 1'b1, ORDER_EARLY);
      drain();
      push_checks(4, 1'b1, ORDER_LATE);
      drain();
      push_checks(4, 1'b1, ORDER_BETWEEN);
      drain();
      push_checks(10);
      drain();
      check_idle_busy();

      // Generation alone
      push_gens(6);
      drain();

      // Saturated read stream with generation beside it
      begin
        int unsigned start_cycle = vif.cycle;
        int unsigned start_beats = scoreboard.beats_seen;
        int unsigned start_holds = scoreboard.holds;
        int unsigned start_tags = scoreboard.data_tags + scoreboard.node_tags;
        checks.saturate = 1'b1;
        push_checks(60);
        push_gens(20, 1'b1);
        drain();
        checks.saturate = 1'b0;
        $display("saturated phase: %0d beats and %0d holds in %0d cycles, %0d tags generated",
                 scoreboard.beats_seen - start_beats, scoreboard.holds - start_holds,
                 vif.cycle - start_cycle, scoreboard.data_tags + scoreboard.node_tags - start_tags);
      end
      check_idle_busy();

      // Key reload between streams
      load_key(random_key());
      push_checks(8);
      push_gens(4);
      drain();

      // Zeroize in mid-traffic, then a new key
      repeat (2) begin
        checks.saturate = 1'b1;
        push_checks(10);
        push_gens(4, 1'b1);
        wait_cycles($urandom_range(50, 300));
        zeroize();
        wait_cycles(40);
        checks.halt = 1'b0;
        gens.halt = 1'b0;
        checks.saturate = 1'b0;
        load_key(random_key());
        push_checks(6);
        push_gens(3);
        drain();
      end
      check_idle_busy();

      repeat (2) reset_in_traffic();
      check_idle_busy();

      $display(
          "MAC engine: %0d check results (%0d mismatches, %0d under the timing rule), %0d data tags, %0d node tags, %0d holds",
          scoreboard.results, scoreboard.mismatches, scoreboard.strict_results,
          scoreboard.data_tags, scoreboard.node_tags, scoreboard.holds);
      log.check(GROUP_TIMING, scoreboard.strict_results > 0,
                "no result fell under the timing rule");
      log.check(GROUP_MATCH, scoreboard.mismatches > 0, "no mismatching check was seen");
      log.report();
      if (log.total_errors() == 0) $display("PASS tb_mac_engine");
      else $error("FAIL tb_mac_engine: %0d errors", log.total_errors());
    endtask
  endclass

endpackage
