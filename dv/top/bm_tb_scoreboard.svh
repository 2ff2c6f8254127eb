// Reference model of the memory as software sees it, response scoreboard and seed checker

class bm_tb_scoreboard;
  bm_tb_cfg cfg;
  bm_tb_memory mem;
  longint cycle;
  int unsigned errors;
  int unsigned max_reports = 30;

  // Mode as the model applies it to accepted requests
  tb_mode_e mode = MODE_BYPASS;
  tb_mode_e mode_next = MODE_BYPASS;
  longint switch_after = -1;
  bit sync_pending = 1;
  bit fail_on_tamper;
  bit engine_allowed;
  bit [127:0] key_enc;
  bit [127:0] key_mac;

  // Set to model a block that answers a minor overflow with SLVERR instead of re-encrypting
  bit overflow_is_error = 0;
  int unsigned mode_lag = 2;

  // Plaintext views
  bm_tb_version prot_head[line_t];
  int unsigned accepted_minor[line_t];
  int unsigned prot_inflight[line_t];
  line_data_t pass_view[line_t];
  int unsigned pass_out[line_t];
  bit pass_resync[line_t];

  // Counters and ciphertext seen on the memory side
  bit [47:0] page_major[line_t];
  bit [6:0] line_minor[line_t];
  bit [54:0] last_ctr[line_t];
  line_data_t last_cipher[line_t];
  bit seeds[string];
  bm_tb_req dn_wait[line_t][$];
  int unsigned searches;
  int unsigned rereads;

  // Metadata lines that a protected write since the last enable can have changed
  bit meta_changeable[line_t];
  longint session_start;
  int unsigned clean_checks;

  // Tree entries of written nodes, checked against every content their child was written with
  bit child_entries[line_t][bit [63:0]];
  line_t entry_child[$];
  bit [63:0] entry_value[$];
  line_t entry_parent[$];
  int unsigned entry_checks;

  // Expected errors that the tests announce. Region requests may fail while fail_possible is set,
  // reads and writes of must_fail lines must fail, and after a fail raised inside the block every
  // region write answered past the interrupt must be an error. A write to a may_fail line either
  // fails whole or is written, and we only learn which from whether it reaches memory.
  bit fail_possible;
  bit must_fail[line_t];
  bit may_fail[line_t];
  longint fail_irq_cycle = -1;
  int unsigned fail_margin = 2;

  // First fail cycle, from fail_i, or from the interrupt for a fail raised inside the block. The
  // interrupt follows the first fail cycle by two registers.
  longint fail_first = -1;
  bit fail_from_input;
  bit fail_input_high;
  int unsigned fail_input_delay = 3;
  int unsigned fail_irq_delay = 2;

  // Upstream R channel around the fail: RREADY and the transfers before each cycle, kept for a
  // short stretch because the interrupt names the first fail cycle only afterwards
  bit r_ready_seen[longint];
  longint r_transfers_before[longint];
  longint r_transfers;
  bit fail_window_known;
  bit fail_ready_before;
  bit fail_ready_at;
  longint fail_transfers_at;

  // Protected writes in flight at a fail taken from fail_i, by their B
  int unsigned fail_writes_kept;
  int unsigned fail_writes_refused;

  // Accepted requests, kept while a test asks for them
  bit keep_log;
  bm_tb_req accepted_log[$];

  // Outstanding upstream requests
  bm_tb_req rd_q[64][$];
  bm_tb_req wr_q[64][$];
  bm_tb_req w_order[$];
  bm_tb_req r_active;

  // Results
  longint accepted;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned error_responses;
  int unsigned data_checks;
  int unsigned seed_checks;
  int unsigned tag_checks;
  int unsigned ctr_checks;
  longint last_progress;
  bit measure_latency;
  int latency_hit[$];
  int latency_miss[$];
  bit measure_beats;
  int unsigned beat_count;
  longint first_beat = -1;
  longint first_ar = -1;
  int unsigned w_beats;
  longint first_w = -1;
  longint last_w;
  longint last_beat;

  function new(bm_tb_cfg geometry, bm_tb_memory memory);
    cfg = geometry;
    mem = memory;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_reports) $error("[sb %0d] %s", cycle, msg);
  endfunction

  // Mode changes

  function void request_mode(tb_mode_e next, longint apb_cycle);
    mode_next = next;
    switch_after = apb_cycle + longint'(mode_lag);
  endfunction

  function void update_mode(longint now);
    if (fail_first >= 0 && now > fail_first) enter_fail();
    if (switch_after >= 0 && now > switch_after) begin
      switch_after = -1;
      if (mode_next == MODE_PROTECTED && mode != MODE_PROTECTED) begin
        prot_head.delete();
        accepted_minor.delete();
        page_major.delete();
        line_minor.delete();
        last_ctr.delete();
        last_cipher.delete();
        dn_wait.delete();
        meta_changeable.delete();
        session_start = now;
        check_entries(1);
        child_entries.delete();
      end
      if (mode_next == MODE_BYPASS) sync_pending = 1;
      mode = mode_next;
    end
  endfunction

  // Reads in flight are judged by their first beat's offer once the first fail cycle is known, and
  // writes by their B's first offer when it came from fail_i. Without it, as for a fail found
  // inside the block before the test reports the interrupt, every request in flight may fail.
  function void enter_fail();
    if (fail_first < 0 && fail_irq_cycle >= 0)
      fail_first = fail_irq_cycle - longint'(fail_irq_delay);
    if (mode == MODE_FAIL) return;
    mode = MODE_FAIL;
    switch_after = -1;
    for (int id = 0; id < 64; id++) begin
      if (fail_first < 0) for (int i = 0; i < rd_q[id].size(); i++) rd_q[id][i].error_ok = 1;
      if (!fail_from_input) for (int i = 0; i < wr_q[id].size(); i++) wr_q[id][i].error_ok = 1;
    end
  endfunction

  // fail_i first sampled high at the edge that ends cycle t makes t + 3 the first fail cycle
  function void sample_fail_input(bit fail_in);
    if (fail_in && !fail_input_high && fail_first < 0) begin
      fail_first = cycle + longint'(fail_input_delay);
      fail_from_input = mode != MODE_FAIL;
    end
    fail_input_high = fail_in;
  endfunction

  // The first offer of each write's B
  function void sample_b_channel(bit valid, bit [5:0] id);
    if (valid && wr_q[id].size() > 0 && wr_q[id][0].first_offer < 0)
      wr_q[id][0].first_offer = cycle;
  endfunction

  // The first offer of each read's first beat, the transfers before it, and RREADY around the
  // first fail cycle
  function void sample_r_channel(bit valid, bit ready, bit [5:0] id);
    r_ready_seen[cycle] = ready;
    r_transfers_before[cycle] = r_transfers;
    r_ready_seen.delete(cycle - 64);
    r_transfers_before.delete(cycle - 64);
    if (valid && rd_q[id].size() > 0) begin
      bm_tb_req q = rd_q[id][0];
      if (q.beats_seen == 0 && q.first_offer < 0) begin
        q.first_offer = cycle;
        q.offer_transfers = r_transfers;
      end
    end
    if (valid && ready) r_transfers++;
    if (fail_first >= 0 && !fail_window_known && cycle >= fail_first) begin
      fail_window_known = 1;
      fail_ready_before = r_ready_seen.exists(fail_first - 1) && r_ready_seen[fail_first-1];
      fail_ready_at = r_ready_seen.exists(fail_first) && r_ready_seen[fail_first];
      fail_transfers_at = r_transfers_before.exists(fail_first) ? r_transfers_before[fail_first] :
          r_transfers;
    end
  endfunction

  // A protected read in flight keeps its own response if its first beat is offered by the cycle
  // after the first fail cycle, and gets SLVERR if three beats went ahead of it from the first
  // fail cycle on. In between, RREADY high in the first fail cycle and the one before decides for
  // SLVERR, and otherwise either response is right.
  function read_fail_e judge_fail(bm_tb_req q);
    if (fail_first < 0 || !fail_window_known) return READ_FAIL_NONE;
    if (q.accept_cycle > fail_first) return READ_FAIL_LATER;
    if (q.first_offer < 0) q.first_offer = cycle;
    if (q.first_offer <= fail_first + 1) return READ_FAIL_KEEP;
    if (q.offer_transfers - fail_transfers_at >= 3) return READ_FAIL_BEHIND;
    if (fail_ready_before && fail_ready_at) return READ_FAIL_READY;
    return READ_FAIL_EITHER;
  endfunction

  function void sync_from_memory();
    pass_view.delete();
    foreach (mem.store[line]) pass_view[line] = mem.store[line];
    pass_out.delete();
    pass_resync.delete();
    sync_pending = 0;
  endfunction

  function void reset();
    for (int id = 0; id < 64; id++) begin
      rd_q[id].delete();
      wr_q[id].delete();
    end
    w_order.delete();
    r_active = null;
    mode = MODE_BYPASS;
    switch_after = -1;
    prot_inflight.delete();
    engine_allowed = 0;
    key_enc = 0;
    key_mac = 0;
    sync_pending = 1;
    fail_possible = 0;
    fail_irq_cycle = -1;
    fail_first = -1;
    fail_from_input = 0;
    fail_input_high = 0;
    fail_window_known = 0;
    r_ready_seen.delete();
    r_transfers_before.delete();
    must_fail.delete();
    may_fail.delete();
    entry_child.delete();
    entry_value.delete();
    entry_parent.delete();
  endfunction

  function int unsigned outstanding();
    int unsigned n = 0;
    for (int id = 0; id < 64; id++) n += rd_q[id].size() + wr_q[id].size();
    return n;
  endfunction

  // Classification at acceptance

  function void lines_of(bm_tb_req q, ref line_t lines[$]);
    line_t last = '1;
    lines.delete();
    for (int b = 0; b <= q.len; b++) begin
      line_t l = line_of(beat_addr(q.addr, q.size, q.len, q.burst, b));
      if (l != last && !(l inside {lines})) lines.push_back(l);
      last = l;
    end
  endfunction

  // By start address; the burst rule applies to protected accesses only
  function req_class_e classify(bm_tb_req q);
    if (mode == MODE_BYPASS) return REQ_PASS;
    if (cfg.in_region(q.addr)) begin
      if (mode == MODE_FAIL) return REQ_FAILED;
      return burst_in_line(q.addr, q.size, q.len, q.burst) ? REQ_PROT : REQ_ERROR;
    end
    if (cfg.in_meta(q.addr) && mode == MODE_PROTECTED) return REQ_ERROR;
    return REQ_PASS;
  endfunction

  function void accept(bm_tb_req q);
    line_t lines[$];
    q.seq = ++accepted;
    if (measure_beats && !q.write && first_ar < 0) first_ar = q.accept_cycle;
    update_mode(q.accept_cycle);
    if (sync_pending && mode == MODE_BYPASS) sync_from_memory();
    q.cls  = classify(q);
    q.line = line_of(q.addr);
    lines_of(q, lines);
    if (keep_log) accepted_log.push_back(q);
    if (q.cls == REQ_PROT) begin
      q.error_ok   = fail_possible;
      q.must_error = must_fail.exists(q.line);
      q.may_error  = q.write && may_fail.exists(q.line);
    end
    if (q.write) begin
      wr_q[q.id].push_back(q);
      w_order.push_back(q);
      if (q.cls == REQ_PROT) begin
        bm_tb_version v = new();
        v.prev = prot_head.exists(q.line) ? prot_head[q.line] : null;
        v.writer = q;
        prot_head[q.line] = v;
        q.ver = v;
        dn_wait[q.line].push_back(q);
        prot_inflight[q.line] = prot_inflight.exists(q.line) ? prot_inflight[q.line] + 1 : 1;
        note_changeable(q.line);
      end else if (q.cls == REQ_PASS) begin
        foreach (lines[i]) begin
          line_t l = lines[i];
          if (pass_out.exists(l) && pass_out[l] > 0) pass_resync[l] = 1;
          pass_out[l] = pass_out.exists(l) ? pass_out[l] + 1 : 1;
          for (int id = 0; id < 64; id++)
          for (int k = 0; k < rd_q[id].size(); k++)
          if (rd_q[id][k].cls == REQ_PASS && rd_q[id][k].snapshot.exists(l))
            rd_q[id][k].relaxed = 1;
        end
      end
    end else begin
      rd_q[q.id].push_back(q);
      if (q.cls == REQ_PROT) q.ver = prot_head.exists(q.line) ? prot_head[q.line] : null;
      else if (q.cls == REQ_PASS)
        foreach (lines[i]) begin
          q.snapshot[lines[i]] = pass_view.exists(lines[i]) ? pass_view[lines[i]] : '0;
          if (pass_out.exists(lines[i]) && pass_out[lines[i]] > 0) q.relaxed = 1;
        end
    end
  endfunction

  // A write changes its counter block, its MAC line and the tree path above the block
  function void note_changeable(line_t line);
    longint unsigned node = cfg.page_of(line);
    meta_changeable[cfg.mac_line(line)] = 1;
    meta_changeable[cfg.ctr_line(line)] = 1;
    for (int level = 1; level < cfg.depth(); level++) begin
      node >>= 3;
      meta_changeable[cfg.tree_line(level, node)] = 1;
    end
  endfunction

  // Re-encryption gives every line of the page a new tag
  function void note_reencrypted(line_t line);
    line_t first = line & ~34'h3f;
    for (int j = 0; j < 64; j += 8) meta_changeable[cfg.mac_line(first+34'(j))] = 1;
  endfunction

  // Upstream monitor entry points

  function void up_w(bit [127:0] data, bit [15:0] strb, bit last);
    bm_tb_req q;
    if (w_order.size() == 0) begin
      fail("W beat accepted with no accepted AW waiting for data");
      return;
    end
    q = w_order[0];
    w_beats++;
    if (first_w < 0) first_w = cycle;
    last_w = cycle;
    q.wdata.push_back(data);
    q.wstrb.push_back(strb);
    if (q.wdata.size() == int'(q.len) + 1) begin
      void'(w_order.pop_front());
      q.data_done   = 1;
      q.data_cycle  = cycle;
      q.full_strobe = covers_line(q);
      if (q.cls == REQ_PROT) begin
        int unsigned minor = accepted_minor.exists(q.line) ? accepted_minor[q.line] : 0;
        if (minor >= 127) note_reencrypted(q.line);
        if (overflow_is_error && minor >= 127) q.overflow = 1;
        else accepted_minor[q.line] = minor + 1;
      end
    end
  endfunction

  function bit covers_line(bm_tb_req q);
    bit [63:0] seen = '0;
    for (int b = 0; b <= q.len; b++) begin
      bit [39:0] a = beat_addr(q.addr, q.size, q.len, q.burst, b);
      for (int k = 0; k < 16; k++) if (q.wstrb[b][k] && line_of(a) == q.line) seen[16*a[5:4]+k] = 1;
    end
    return &seen;
  endfunction

  function line_data_t merge(line_data_t base, bm_tb_req q);
    for (int b = 0; b <= q.len; b++) begin
      bit [39:0] a = beat_addr(q.addr, q.size, q.len, q.burst, b);
      bit [15:0] lanes = lane_mask(a, q.size);
      for (int k = 0; k < 16; k++)
      if (q.wstrb[b][k] && lanes[k]) base[128*a[5:4]+8*k+:8] = q.wdata[b][8*k+:8];
    end
    return base;
  endfunction

  // Content and error state of a version, from its predecessors and its write's outcome
  function bit resolve(bm_tb_version v);
    bm_tb_req w;
    line_data_t prev_content = '0;
    bit prev_bad = 0;
    if (v == null || v.final_state || v.writer == null) return 1;
    w = v.writer;
    if (!w.data_done) return 0;
    if (w.may_error && !w.dn_written && !w.must_error) return 0;
    if (v.prev != null) begin
      if (!resolve(v.prev)) return 0;
      prev_content = v.prev.content;
      prev_bad = v.prev.bad;
    end
    v.failed = w.overflow || w.merge_error || w.must_error || (prev_bad && !w.full_strobe);
    v.content = v.failed ? prev_content : merge(prev_content, w);
    v.bad = v.failed ? prev_bad : w.dn_error;
    if (v.bad && v.bad_from < 0 && v.prev != null && prev_bad && v.failed)
      v.bad_from = v.prev.bad_from;
    return 1;
  endfunction

  // Tampering or a lost write makes every later read of the line fail
  function void mark_bad(line_t line);
    bm_tb_version v = new();
    v.prev = prot_head.exists(line) ? prot_head[line] : null;
    if (v.prev != null && resolve(v.prev)) v.content = v.prev.content;
    v.bad = 1;
    v.bad_from = cycle;
    v.final_state = 1;
    prot_head[line] = v;
  endfunction

  function line_data_t prot_content(line_t line);
    if (!prot_head.exists(line) || !resolve(prot_head[line])) return '0;
    return prot_head[line].content;
  endfunction

  function void up_r(bit [5:0] id, bit [127:0] data, bit [1:0] resp, bit last);
    bm_tb_req q;
    last_progress = cycle;
    if (r_active != null && r_active.id != id)
      fail($sformatf("R beat of ID %0d inside the burst of %s", id, r_active.describe()));
    if (rd_q[id].size() == 0) begin
      fail($sformatf("R beat for ID %0d with no outstanding read", id));
      return;
    end
    q = rd_q[id][0];
    if (measure_beats) begin
      if (first_beat < 0) first_beat = cycle;
      last_beat = cycle;
      beat_count++;
    end
    if (q.beats_seen == 0) q.first_resp = resp;
    else if (q.cls != REQ_PASS && resp != q.first_resp)
      fail($sformatf(
           "beat %0d resp %0d, first beat resp %0d for %s",
           q.beats_seen,
           resp,
           q.first_resp,
           q.describe()
           ));
    check_read_beat(q, data, resp);
    if (last != (q.beats_seen == int'(q.len)))
      fail($sformatf("RLAST %0d on beat %0d of %s", last, q.beats_seen, q.describe()));
    q.beats_seen++;
    r_active = q;
    if (q.beats_seen > int'(q.len)) begin
      void'(rd_q[id].pop_front());
      r_active = null;
      q.done_cycle = cycle;
      q.resp = resp;
      reads_done++;
      if (resp != RESP_OKAY) error_responses++;
      note_latency(q, resp);
    end
  endfunction

  // Read beats measured over the cycles from the first AR handshake to the last RLAST
  function real stream_share();
    if (first_ar < 0 || beat_count == 0) return 0.0;
    return real'(beat_count) / real'(last_beat - first_ar + 1);
  endfunction

  function void check_read_beat(bm_tb_req q, bit [127:0] data, bit [1:0] resp);
    bit [ 39:0] a = beat_addr(q.addr, q.size, q.len, q.burst, q.beats_seen);
    bit [ 15:0] lanes = lane_mask(a, q.size);
    bit [127:0] expected;
    bit error_required, error_allowed;
    bm_tb_version v = q.ver;

    case (q.cls)
      REQ_ERROR: begin
        if (resp != RESP_SLVERR)
          fail($sformatf("resp %0d, expected SLVERR for %s", resp, q.describe()));
        if (data != 0) fail($sformatf("refused read carries data %h for %s", data, q.describe()));
        return;
      end
      REQ_FAILED: error_required = 1;
      REQ_PASS: begin
        if (q.inject_resp != RESP_OKAY) begin
          if (resp != q.inject_resp)
            fail($sformatf("resp %0d, memory answered %0d for %s", resp, q.inject_resp, q.describe()
                 ));
          return;
        end
        if (resp != RESP_OKAY) fail($sformatf("resp %0d for pass-through %s", resp, q.describe()));
        if (q.relaxed) return;
        expected = q.snapshot[line_of(a)][128*a[5:4]+:128];
      end
      default: begin
        if (q.beats_seen == 0) q.fail_verdict = judge_fail(q);
        if (q.inject_resp != RESP_OKAY) begin
          if (fail_requires_error(q) && resp != RESP_SLVERR)
            fail($sformatf(
                 "resp %0d, expected SLVERR at the fail (%s) for %s",
                 resp,
                 q.fail_verdict.name(),
                 q.describe()
                 ));
          else if (resp != q.inject_resp && !q.error_ok && !(q.fail_verdict == READ_FAIL_EITHER &&
                                                               resp == RESP_SLVERR))
            fail($sformatf("resp %0d, memory answered %0d for %s", resp, q.inject_resp, q.describe()
                 ));
          if (resp != RESP_OKAY && data != 0)
            fail($sformatf("error beat carries data %h for %s", data, q.describe()));
          return;
        end
        if (!resolve(v)) begin
          fail($sformatf(
               "read answered before the data of the write ahead of it arrived: %s", q.describe()));
          return;
        end
        if (v != null) begin
          error_required = v.bad && v.bad_from >= 0 && q.accept_cycle > v.bad_from;
          error_allowed  = v.bad;
        end
        error_required |= q.must_error || fail_requires_error(q);
        error_allowed |= q.error_ok || q.fail_verdict == READ_FAIL_EITHER;
        if (fail_requires_error(q) && resp != RESP_SLVERR && resp != RESP_OKAY)
          fail($sformatf(
               "resp %0d, expected SLVERR at the fail (%s) for %s",
               resp,
               q.fail_verdict.name(),
               q.describe()
               ));
        expected = (v == null) ? '0 : v.content[128*a[5:4]+:128];
      end
    endcase

    if (resp != RESP_OKAY) begin
      if (!error_required && !error_allowed)
        fail($sformatf("resp %0d, expected OKAY for %s", resp, q.describe()));
      if (data != 0) fail($sformatf("error beat carries data %h for %s", data, q.describe()));
      if (q.cls == REQ_PROT && error_required && fail_on_tamper) enter_fail();
      return;
    end
    if (error_required) begin
      fail($sformatf("OKAY, expected an error (%s) for %s", q.fail_verdict.name(), q.describe()));
      return;
    end
    data_checks++;
    if ((data & expand(lanes)) != (expected & expand(lanes)))
      fail($sformatf(
           "beat %0d data %h, expected %h (lanes %h) for %s",
           q.beats_seen,
           data & expand(
               lanes
           ),
           expected & expand(
               lanes
           ),
           lanes,
           q.describe()
           ));
  endfunction

  function bit fail_requires_error(bm_tb_req q);
    return q.fail_verdict inside {READ_FAIL_READY, READ_FAIL_BEHIND, READ_FAIL_LATER};
  endfunction

  function bit late_for_fail();
    return fail_irq_cycle >= 0 && cycle > fail_irq_cycle + longint'(fail_margin);
  endfunction

  // A protected write accepted by the first fail cycle and answered from it on, with that cycle
  // taken from fail_i
  function bit write_at_fail(bm_tb_req q);
    return fail_from_input && q.cls == REQ_PROT && q.accept_cycle <= fail_first &&
        cycle >= fail_first;
  endfunction

  function bit [127:0] expand(bit [15:0] lanes);
    bit [127:0] m;
    for (int k = 0; k < 16; k++) m[8*k+:8] = {8{lanes[k]}};
    return m;
  endfunction

  function void up_b(bit [5:0] id, bit [1:0] resp);
    bm_tb_req q;
    bit [1:0] expected = RESP_OKAY;
    bit either = 0;
    bit at_fail;
    bit refused;
    bit cut_short;
    last_progress = cycle;
    if (wr_q[id].size() == 0) begin
      fail($sformatf("B for ID %0d with no outstanding write", id));
      return;
    end
    q = wr_q[id].pop_front();
    q.done_cycle = cycle;
    q.resp = resp;
    writes_done++;
    if (resp != RESP_OKAY) error_responses++;
    if (!q.data_done) fail($sformatf("B before the last W beat of %s", q.describe()));

    // Fail verdict from the first offer of the B
    at_fail = write_at_fail(q);
    if (at_fail && q.first_offer < 0) q.first_offer = cycle;
    refused   = at_fail && q.first_offer > fail_first + 1;
    cut_short = at_fail ? refused : q.error_ok;

    case (q.cls)
      REQ_ERROR, REQ_FAILED: expected = RESP_SLVERR;
      REQ_PASS: begin
        expected = q.inject_resp;
        if (!q.dn_b_seen) fail($sformatf("B ahead of the memory's B for %s", q.describe()));
        finish_pass_write(q, resp);
      end
      default: begin
        prot_inflight[q.line]--;
        if (q.may_error && !q.dn_written) q.must_error = 1;
        if (resolve(q.ver)) begin
          if (q.ver.failed) expected = RESP_SLVERR;
          else begin
            expected = q.inject_resp;

            // A write cut short by the fail state has no downstream B to wait for
            if (!q.dn_b_seen && (q.dn_written || !cut_short))
              fail($sformatf("B ahead of the memory's B for %s", q.describe()));
            if (!q.dn_written && resp == RESP_OKAY)
              fail($sformatf("OKAY for a write that never reached memory: %s", q.describe()));
          end
          if (q.ver.bad && q.ver.bad_from < 0) q.ver.bad_from = cycle;
          q.ver.final_state = 1;
        end else fail($sformatf("B for a write whose data never completed: %s", q.describe()));
        if (q.ver.failed) begin
          for (int i = 0; i < dn_wait[q.line].size(); i++)
          if (dn_wait[q.line][i] == q) begin
            dn_wait[q.line].delete(i);
            break;
          end
        end
      end
    endcase
    either = q.error_ok && q.cls == REQ_PROT;
    if (at_fail) begin
      either = 0;
      if (refused) begin
        expected = RESP_SLVERR;
        fail_writes_refused++;
      end else fail_writes_kept++;
    end else if (q.cls == REQ_PROT && late_for_fail()) begin
      expected = RESP_SLVERR;
      either   = 0;
    end
    if (at_fail && resp != expected)
      fail($sformatf(
           "B resp %0d, expected %0d for a B first offered at cycle %0d, first fail cycle %0d, for %s",
           resp,
           expected,
           q.first_offer,
           fail_first,
           q.describe()
           ));
    else if (resp != expected && !(either && resp != RESP_OKAY))
      fail($sformatf("B resp %0d, expected %0d for %s", resp, expected, q.describe()));
  endfunction

  function void finish_pass_write(bm_tb_req q, bit [1:0] resp);
    line_t lines[$];
    lines_of(q, lines);
    if (resp == RESP_OKAY && q.data_done) begin
      for (int b = 0; b <= q.len; b++) begin
        bit [39:0] a = beat_addr(q.addr, q.size, q.len, q.burst, b);
        line_data_t d = pass_view.exists(line_of(a)) ? pass_view[line_of(a)] : '0;
        bit [15:0] lanes = lane_mask(a, q.size);
        for (int k = 0; k < 16; k++)
        if (q.wstrb[b][k] && lanes[k]) d[128*a[5:4]+8*k+:8] = q.wdata[b][8*k+:8];
        pass_view[line_of(a)] = d;
      end
    end
    foreach (lines[i]) begin
      line_t l = lines[i];
      if (pass_out.exists(l) && pass_out[l] > 0) pass_out[l]--;
      if (pass_out[l] == 0 && pass_resync.exists(l)) begin
        pass_view[l] = mem.peek(l);
        pass_resync.delete(l);
      end
    end
  endfunction

  // Memory-side entry points

  function bit whole_line(bit [39:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    return addr[5:0] == 0 && len == 3 && size == 4 && burst == BURST_INCR;
  endfunction

  function bit same_command(bm_tb_req q, bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                            bit [1:0] burst);
    return q.addr == addr && q.len == len && q.size == size && q.burst == burst;
  endfunction

  // Protected data and engine traffic: lock 0, cache 0b0010, prot 0, qos 0
  function void check_own_attributes(string what, bit [39:0] addr, bit lock, bit [3:0] cache,
                                     bit [2:0] prot, bit [3:0] qos);
    if (lock != 0 || cache != 4'b0010 || prot != 0 || qos != 0)
      fail($sformatf(
           "%s of %h carries lock %0d cache %b prot %b qos %0d", what, addr, lock, cache, prot, qos
           ));
  endfunction

  function bit same_attributes(bm_tb_req q, bit lock, bit [3:0] cache, bit [2:0] prot,
                               bit [3:0] qos);
    return q.lock == lock && q.cache == cache && q.prot == prot && q.qos == qos;
  endfunction

  function void dn_read(bm_tb_mem_read r);
    bm_tb_req q;
    line_t line = line_of(r.addr);
    bit [5:0] id = r.id[5:0];
    if (r.id[7]) begin
      check_own_attributes("engine read", r.addr, r.lock, r.cache, r.prot, r.qos);
      if (!engine_allowed)
        fail($sformatf("engine read of %h while the engine must be quiet", r.addr));
      if (!whole_line(r.addr, r.len, r.size, r.burst))
        fail($sformatf("engine read of %h is not one whole line", r.addr));
      if (!cfg.in_meta(r.addr) && !(r.id[6:4] == 3'd2 && cfg.in_region(r.addr)))
        fail($sformatf("engine read of %h outside the metadata area", r.addr));
      return;
    end
    if (r.id[6]) begin
      fail($sformatf("downstream read ID %h outside the data ID range", r.id));
      return;
    end
    // Oldest unmatched request of this ID that can read this line: a read, or a write that is not whole
    for (int i = 0; i < rd_q[id].size(); i++) begin
      bm_tb_req c = rd_q[id][i];
      if (c.dn_matched) continue;
      if ((c.cls == REQ_PROT && c.line == line) || (c.cls == REQ_PASS && same_command(
              c, r.addr, r.len, r.size, r.burst
          ))) begin
        q = c;
        break;
      end
    end
    for (int i = 0; i < wr_q[id].size(); i++) begin
      bm_tb_req c = wr_q[id][i];
      if (c.dn_matched || c.cls != REQ_PROT || c.line != line || (c.data_done && c.full_strobe))
        continue;
      if (q == null || c.seq < q.seq) q = c;
      break;
    end
    if (q == null && !overflow_is_error) q = reread_owner(id, line);
    if (q == null) begin
      fail($sformatf(
           "downstream read ID %h addr %h len %0d matches no accepted request", r.id, r.addr, r.len
           ));
      for (int i = 0; i < rd_q[id].size(); i++)
      $display("  outstanding %s", rd_q[id][i].describe());
      for (int i = 0; i < wr_q[id].size(); i++)
      $display("  outstanding %s", wr_q[id][i].describe());
      return;
    end
    if (q.cls == REQ_PROT) begin
      if (!whole_line(r.addr, r.len, r.size, r.burst))
        fail($sformatf(
             "protected line read issued as addr %h len %0d size %0d", r.addr, r.len, r.size));
      check_own_attributes("protected line read", r.addr, r.lock, r.cache, r.prot, r.qos);
    end else if (!same_attributes(q, r.lock, r.cache, r.prot, r.qos))
      fail($sformatf("pass-through read attributes changed for %s", q.describe()));
    q.dn_matched = 1;
    q.dn_offer = r.offer;
    r.owner = q;
    if (r.resp != RESP_OKAY) begin
      q.inject_resp = r.resp;
      if (q.write) begin
        q.merge_error = 1;
        for (int i = 0; i < dn_wait[line].size(); i++)
        if (dn_wait[line][i] == q) begin
          dn_wait[line].delete(i);
          break;
        end
      end
    end
  endfunction

  // A request held by a page re-encryption reads its line again after the release
  function bm_tb_req reread_owner(bit [5:0] id, line_t line);
    for (int i = 0; i < rd_q[id].size(); i++) begin
      bm_tb_req c = rd_q[id][i];
      if (c.cls == REQ_PROT && c.line == line && c.dn_matched && c.beats_seen == 0) begin
        rereads++;
        return c;
      end
    end
    for (int i = 0; i < wr_q[id].size(); i++) begin
      bm_tb_req c = wr_q[id][i];
      if (c.cls == REQ_PROT && c.line == line && c.dn_matched && !c.dn_written) begin
        rereads++;
        return c;
      end
    end
    return null;
  endfunction

  function void dn_read_done(bm_tb_mem_read r);
    if (r.owner != null) r.owner.dn_last = r.last;
  endfunction

  function line_data_t beats_to_line(bm_tb_mem_write w);
    line_data_t d;
    for (int b = 0; b < 4; b++) d[128*b+:128] = w.data[b];
    return d;
  endfunction

  function void dn_write(bm_tb_mem_write w);
    line_t line = line_of(w.addr);
    bit full = whole_line(w.addr, w.len, w.size, w.burst);
    if (full) foreach (w.strb[b]) full &= &w.strb[b];
    if (w.id[7]) begin
      check_own_attributes("engine write", w.addr, w.lock, w.cache, w.prot, w.qos);
      if (!engine_allowed)
        fail($sformatf("engine write of %h while the engine must be quiet", w.addr));
      if (cfg.in_meta(w.addr)) begin
        clean_checks++;
        if (!meta_changeable.exists(line))
          fail($sformatf(
               "metadata line %h written back, but no write since the enable can have changed it",
               line
               ));
      end
      if (!full)
        fail($sformatf("engine write of %h is not one whole line with all strobes", w.addr));
      else if (cfg.is_mac_line(line)) check_mac_line(line, beats_to_line(w));
      else if (cfg.is_ctr_line(line)) begin
        check_ctr_block(line, beats_to_line(w));
        note_node(line, beats_to_line(w));
      end else if (cfg.in_meta(w.addr)) note_node(line, beats_to_line(w));
      else if (cfg.in_region(w.addr) && w.id[6:4] == 3'd2)
        check_cipher(null, line, beats_to_line(w), 1);
      else if (!cfg.in_meta(w.addr))
        fail($sformatf("engine write of %h outside the metadata area", w.addr));
      return;
    end
    if (w.id[6]) begin
      fail($sformatf("downstream write ID %h outside the data ID range", w.id));
      return;
    end
    if (cfg.in_region(w.addr) && dn_wait.exists(line) && dn_wait[line].size() > 0)
      dn_prot_write(w, line, full);
    else if (mode != MODE_BYPASS && cfg.in_region(w.addr))
      fail($sformatf("downstream write of line %h ID %h matches no accepted write", line, w.id));
    else dn_pass_write(w);
  endfunction

  function void dn_prot_write(bm_tb_mem_write w, line_t line, bit full);
    bm_tb_req q;
    if (!full)
      fail($sformatf(
           "protected line write issued as addr %h len %0d size %0d", w.addr, w.len, w.size));
    check_own_attributes("protected line write", w.addr, w.lock, w.cache, w.prot, w.qos);
    if (!dn_wait.exists(line) || dn_wait[line].size() == 0) begin
      fail($sformatf("downstream write of line %h ID %h matches no accepted write", line, w.id));
      return;
    end
    q = dn_wait[line].pop_front();
    if (q.id != w.id[5:0])
      fail($sformatf("downstream write of line %h carries ID %h, expected %h", line, w.id, q.id));
    if (!q.data_done) begin
      fail($sformatf("downstream write before all upstream data of %s", q.describe()));
      return;
    end
    q.dn_written = 1;
    w.owner = q;
    if (w.resp != RESP_OKAY) begin
      q.inject_resp = w.resp;
      q.dn_error = 1;
    end
    if (!resolve(q.ver)) return;
    if (q.ver.failed) fail($sformatf("write that must fail reached memory: %s", q.describe()));
    else if (full) check_cipher(q, line, beats_to_line(w), 0);
  endfunction

  function void dn_pass_write(bm_tb_mem_write w);
    bm_tb_req q;
    bit [5:0] id = w.id[5:0];
    for (int i = 0; i < wr_q[id].size(); i++) begin
      bm_tb_req c = wr_q[id][i];
      if (!c.dn_written && c.cls == REQ_PASS && same_command(
              c, w.addr, w.len, w.size, w.burst
          )) begin
        q = c;
        break;
      end
    end
    if (q == null) begin
      fail($sformatf(
           "downstream write ID %h addr %h len %0d matches no accepted request", w.id, w.addr, w.len
           ));
      return;
    end
    q.dn_written = 1;
    w.owner = q;
    if (w.resp != RESP_OKAY) q.inject_resp = w.resp;
    if (!q.data_done) begin
      fail($sformatf("pass-through write reached memory before its upstream data: %s", q.describe()
           ));
      return;
    end
    if (!same_attributes(q, w.lock, w.cache, w.prot, w.qos))
      fail($sformatf("pass-through write attributes changed for %s", q.describe()));
    foreach (w.data[b]) begin
      if (w.strb[b] != q.wstrb[b] || (w.data[b] & expand(
              w.strb[b]
          )) != (q.wdata[b] & expand(
              w.strb[b]
          )))
        fail($sformatf(
             "pass-through beat %0d changed: %h/%h, sent %h/%h",
             b,
             w.data[b],
             w.strb[b],
             q.wdata[b],
             q.wstrb[b]
             ));
    end
  endfunction

  function void dn_write_done(bm_tb_mem_write w);
    if (w.owner != null) w.owner.dn_b_seen = 1;
  endfunction

  // Seed checker: find the counter the ciphertext was made with, then demand it is new
  function void check_cipher(bm_tb_req q, line_t line, line_data_t cipher, bit reencrypt);
    line_data_t plain = prot_content(line);
    line_t page = line >> 6;
    bit [47:0] major = page_major.exists(page) ? page_major[page] : '0;
    bit [6:0] minor = line_minor.exists(line) ? line_minor[line] + 7'd1 : 7'd1;
    bit found = 0;
    string seed;
    if (q != null) plain = q.ver.content;
    // The sequencer re-encrypts what memory holds, which held writes have not changed yet
    if (reencrypt) begin
      bit [54:0] old_ctr = last_ctr.exists(line) ? last_ctr[line] : '0;
      plain = last_cipher.exists(line) ?
          last_cipher[line] ^ pad_line(key_enc, line, old_ctr[54:7], old_ctr[6:0]) : '0;
      major = old_ctr[54:7] + 48'd1;
      minor = 0;
    end
    if ((plain ^ pad_line(key_enc, line, major, minor)) == cipher) found = 1;
    else if (searches < 20) begin
      bit [47:0] major_try = major;
      searches++;
      for (int m = 0; m < 2 && !found; m++) begin
        for (int n = 0; n < 128 && !found; n++)
        if ((plain ^ pad_line(key_enc, line, major_try, 7'(n))) == cipher) begin
          fail($sformatf(
               "line %h encrypted under major %0d minor %0d, expected %0d/%0d",
               line,
               major_try,
               n,
               major,
               minor
               ));
          minor = 7'(n);
          major = major_try;
          found = 1;
        end
        major_try++;
      end
    end
    if (!found) begin
      fail($sformatf(
           "ciphertext of line %h matches no counter of its page (expected major %0d minor %0d)",
           line,
           major,
           minor
           ));
      return;
    end
    seed_checks++;
    seed = $sformatf("%h:%h:%h:%h", key_enc, line, major, minor);
    if (seeds.exists(seed))
      fail($sformatf("seed reused: line %h major %0d minor %0d", line, major, minor));
    seeds[seed] = 1;
    page_major[page] = major;
    line_minor[line] = minor;
    last_ctr[line] = {major, minor};
    last_cipher[line] = cipher;
  endfunction

  function bit line_busy(line_t line);
    return prot_inflight.exists(line) && prot_inflight[line] > 0;
  endfunction

  function void check_mac_line(line_t mac, line_data_t data);
    for (int j = 0; j < 8; j++) begin
      line_t l = cfg.data_line_of_mac(mac, j);
      bit [63:0] expected;
      if (!last_ctr.exists(l) || line_busy(l)) continue;
      expected = data_tag(key_mac, l, last_ctr[l][54:7], last_ctr[l][6:0], last_cipher[l]);
      tag_checks++;
      if (data[64*j+:64] != expected)
        fail($sformatf(
             "MAC line %h slot %0d holds %h, expected tag %h of line %h",
             mac,
             j,
             data[64*j+:64],
             expected,
             l
             ));
    end
  endfunction

  function void check_ctr_block(line_t block, line_data_t data);
    line_t first = cfg.data_line_of_ctr(block, 0);
    bit [47:0] major = page_major.exists(first >> 6) ? page_major[first>>6] : '0;
    ctr_checks++;
    if (block_major(data) != major)
      fail($sformatf("counter block %h major %0d, expected %0d", block, block_major(data), major));
    if ((data & block_unused_mask()) != 0)
      fail($sformatf("counter block %h has unused bits set", block));
    for (int j = 0; j < 64; j++) begin
      line_t l = cfg.data_line_of_ctr(block, j);
      bit [6:0] expected = line_minor.exists(l) ? line_minor[l] : '0;
      if (line_busy(l)) continue;
      if (block_minor(data, j) != expected)
        fail($sformatf(
             "counter block %h minor %0d is %0d, expected %0d",
             block,
             j,
             block_minor(
                 data, j
             ),
             expected
             ));
    end
  endfunction

  // Tree nodes: the tag of every written counter block or node, and the entries of every written
  // node for a check once its children have been written
  function void note_node(line_t line, line_data_t data);
    longint unsigned node;
    int level = cfg.level_of(line, node);
    bit [63:0] entry;
    if (level < 0) begin
      fail($sformatf("engine write of metadata line %h outside the MAC lines and the tree", line));
      return;
    end
    entry = bm_crypto_pkg::node_tag_of(key_mac, line, 4'(level), data) | 64'h8000_0000_0000_0000;
    child_entries[line][entry] = 1;
    if (level == 0) return;
    for (int c = 0; c < 8; c++) begin
      bit [63:0] value = data[64*c+:64];
      if (value == 0) continue;
      if (!value[63]) fail($sformatf("tree node %h entry %0d is %h, bit 63 clear", line, c, value));
      entry_child.push_back(cfg.child_line(level, node, c));
      entry_value.push_back(value);
      entry_parent.push_back(line);
    end
  endfunction

  // A walk writes a parent before the child, so entries are checked later. Unless final is set,
  // entries whose child has no matching write yet stay for the next call.
  function void check_entries(bit final_call);
    line_t keep_child[$];
    bit [63:0] keep_value[$];
    line_t keep_parent[$];
    foreach (entry_child[i]) begin
      line_t child = entry_child[i];
      if (child_entries.exists(child) && child_entries[child].exists(entry_value[i])) begin
        entry_checks++;
      end else if (!final_call) begin
        keep_child.push_back(child);
        keep_value.push_back(entry_value[i]);
        keep_parent.push_back(entry_parent[i]);
      end else if (mode != MODE_FAIL) begin
        fail($sformatf(
             "tree node %h holds entry %h for child %h, which matches no content written to the child",
             entry_parent[i],
             entry_value[i],
             child
             ));
      end
    end
    entry_child  = keep_child;
    entry_value  = keep_value;
    entry_parent = keep_parent;
  endfunction

  // Measurements

  function void note_latency(bm_tb_req q, bit [1:0] resp);
    int added;
    bit hit;
    if (!measure_latency || q.cls != REQ_PROT || resp != RESP_OKAY || !q.dn_matched || q.len != 3 || q.size != 4)
      return;
    added = int'((q.done_cycle - q.accept_cycle) - (q.dn_last - q.dn_offer));
    hit = !mem.engine_read_between(cfg.ctr_line(q.line), q.accept_cycle - 1, q.done_cycle) &&
        !mem.engine_read_between(cfg.mac_line(q.line), q.accept_cycle - 1, q.done_cycle);
    if (hit) latency_hit.push_back(added);
    else latency_miss.push_back(added);
  endfunction

  function int percentile(int values[$], int unsigned percent);
    int sorted[$] = values;
    int index;
    if (sorted.size() == 0) return -1;
    sorted.sort();
    index = (sorted.size() * percent + 99) / 100 - 1;
    if (index < 0) index = 0;
    return sorted[index];
  endfunction

  function bit idle();
    return outstanding() == 0;
  endfunction
endclass
