// MAC-line refetch of a write after its increment, members of bm_tb_tests


// Cycles a round may take from the counter block's release to the write's answer
localparam int unsigned REFILL_LIMIT = 20_000;

// Refill helpers

// On chip in a complete way, or waiting in the eviction buffer
function bit meta_present(line_t line);
  bit dirty;
  line_data_t data;
  return tree_view.get_line(line, dirty, data) || tree_view.in_evict(line);
endfunction

// Engine reads of a line accepted from a cycle on, oldest first
function void reads_since(line_t line, longint first, ref bm_tb_mem_read found[$]);
  found.delete();
  foreach (env.mem.engine_reads[i])
  if (line_of(env.mem.engine_reads[i].addr) == line && env.mem.engine_reads[i].accepted >= first)
    found.push_back(env.mem.engine_reads[i]);
endfunction

function string presence(line_t line);
  return meta_present(line) ? "present" : "absent";
endfunction

function string read_answers(bm_tb_mem_read found[$]);
  string text = "";
  foreach (found[i])
  text = {
    text, $sformatf(" %s at %0d", found[i].resp == RESP_OKAY ? "OKAY" : "SLVERR", found[i].accepted)
  };
  return found.size() == 0 ? " none" : text;
endfunction

// The upstream requests sent so far have all been answered, but for the given number
task refill_settle(int unsigned left, int unsigned limit = 20_000);
  int unsigned waited = 0;
  while (env.sb.outstanding() > left || !env.master.idle()) begin
    if (waited++ >= limit) break;
    env.wait_cycles(1);
  end
endtask

// Writes to pages from first on until none of the lines is on chip or in the eviction buffer
task refill_flush(line_t lines[$], longint unsigned first, output bit gone);
  int unsigned pages = 6 * tree_view.sets();
  gone = 0;
  for (int pass = 0; pass < 3 && !gone; pass++) begin
    flush_metadata(int'(first + 64'(pass * pages)), int'(pages));
    gone = 1;
    foreach (lines[i]) if (meta_present(lines[i])) gone = 0;
  end
endtask

// Brings the target's MAC line and counter block on chip with a read of its neighbour, then
// writes pages whose counter blocks share the block's set until the block alone has left. A
// node insert can take the MAC line first, so the read is repeated a few times.
task refill_prepare(line_t target, line_t neighbour, output bit ready);
  line_t mac = cfg.mac_line(target);
  line_t block = cfg.ctr_line(target);
  longint unsigned sets = 64'(tree_view.sets());
  longint unsigned page = cfg.page_of(target);
  int unsigned slot = int'(cfg.offset_lines(target) % 64) / 8;
  ready = 0;
  for (int attempt = 0; attempt < 4 && !ready; attempt++) begin
    send(read_line(neighbour, 6'(1 + attempt)));
    env.wait_idle();
    for (int k = 0; k < 16 && !ready && meta_present(mac); k++) begin
      longint unsigned other = 12288 + (page + sets * 64'(16 * attempt + k + 1)) % 4096;
      send(write_line(cfg.page_line(other, 8 * ((slot + 4) % 8) + k % 8), 6'(8 + k % 8)));
      env.wait_idle();
      ready = meta_present(mac) && !meta_present(block);
    end
  end
endtask

// One round. A written line's MAC line is on chip and its counter block is not when a full write
// arrives. The counter block's read is held while writes whose MAC lines share the set push the
// MAC line out, so the tag must be written after a refetch, and the memory answers the next
// reads of the MAC line SLVERR (errors of them). Reads and writes of other pages go in beside it,
// so that the fail meets requests in flight. With release_record set, the test reads the type 3
// record between the two errors, so that the second one is captured.
task tag_refill_round(int round, int unsigned errors, bit release_record, output bit reached);
  string name = $sformatf("tag_refill round %0d, %0d error", round, errors);
  longint unsigned page = 40 + 64'(8 * round);
  line_t target = cfg.page_line(page, 17 + round % 4);
  line_t neighbour = target ^ 34'd1;
  line_t mac = cfg.mac_line(target);
  line_t block = cfg.ctr_line(target);
  bit [5:0] id = 6'(48 + round);
  int flush_first = 4096 + 512 * round;
  longint unsigned sets = 64'(tree_view.sets());
  line_t both[$];
  bm_tb_mem_read found[$];
  bm_tb_mem_read block_read;
  bm_tb_req writer;
  bit ready;
  bit gone;
  bit left;
  bit held;
  bit rearmed = 0;
  bit replied;
  int unsigned early_reads;
  int unsigned pushes = 0;
  longint unsigned push_offset;
  longint start;
  longint released;
  longint record_cycle = -1;
  longint unsigned accepted_before;
  int unsigned answered_before;
  bit [31:0] first_info = '0;
  bit [39:0] first_addr = '0;
  bit [31:0] info;
  bit [39:0] addr;
  bit [31:0] events;
  bit [31:0] status;
  bit [39:0] mac_addr = {mac, 6'b0};
  bit [39:0] target_addr = {target, 6'b0};
  bit fetched;
  bit record_ok;
  string record;
  int answered;
  int accepted;
  int unsigned errors_before;
  int unsigned refetched;
  longint second_ready = -1;
  if (errors > 1) name = {name, "s"};
  if (release_record) name = {name, ", record released between"};
  both.push_back(target);
  both.push_back(neighbour);
  reached = 0;

  env.protect();
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
  write_all(both);
  refill_flush('{mac, block}, 64'(flush_first), gone);
  env.check(gone, {name, ", metadata flushed"}, $sformatf(
            "MAC line %h and counter block %h off chip", mac, block));
  check_no_fault({name, ", before"});
  refill_prepare(target, neighbour, ready);
  env.check(ready, {name, ", MAC line on chip, counter block not"}, $sformatf(
            "MAC line %h %s, counter block %h %s", mac, presence(mac), block, presence(block)));

  // The write, with its counter block's read held
  env.mem.hold_r_line[block] = 1;
  if (errors > 1) env.sb.fail_possible = 1;
  env.sb.keep_log = 1;
  env.sb.accepted_log.delete();
  accepted_before = env.sb.accepted;
  answered_before = env.sb.reads_done + env.sb.writes_done;
  start = env.cycle;
  send(write_line(target, id));
  for (int waited = 0; waited < 5000 && first_fill(block, start) == null; waited++)
    env.wait_cycles(1);
  block_read  = first_fill(block, start);

  // Writes whose MAC lines share the MAC line's set, far from the target's tree path
  push_offset = cfg.offset_lines(target) + 64'd8192 * 64;
  while (block_read != null && pushes < 24) begin
    if (!meta_present(mac)) break;
    pushes++;
    send(write_line(cfg.region_line(int'(push_offset + 8 * sets * pushes)), 6'(16 + pushes % 16)));
    refill_settle(1);
  end
  left = !meta_present(mac);
  held = block_read != null && block_read.last < 0;
  early_reads = fills_since(mac, start);
  writer = logged(1, target);
  reached = ready && left && held && early_reads == 0 && writer != null;
  $display(
      "%s: write accepted at %0d, counter block read accepted at %0d, MAC line %s after %0d writes",
      name, writer != null ? writer.accept_cycle : -1,
      block_read != null ? block_read.accepted : -1, presence(mac), pushes);

  // Errors armed, counter block let in
  env.mem.read_inject[mac] = RESP_SLVERR;
  if (release_record) env.mem.line_read_extra[mac] = 400;
  released = env.cycle;
  env.mem.hold_r_line.delete(block);
  fork
    for (int k = 0; k < 8; k++) begin
      int i = 5 * k;
      line_t line = cfg.region_line(64 * (flush_first + i) + (i * 9) % 64);
      bm_tb_txn t = k % 2 == 0 ? read_line(line, 6'(32 + k)) : write_line(line, 6'(32 + k));
      t.gap = $urandom_range(60);
      env.master.send(t);
    end
    begin
      if (errors > 1) begin
        for (int waited = 0; waited < REFILL_LIMIT && env.mem.read_inject.exists(mac); waited++)
        env.wait_cycles(1);
        if (!env.mem.read_inject.exists(mac)) begin
          env.mem.read_inject[mac] = RESP_SLVERR;
          rearmed = 1;
        end
      end
    end
    begin
      if (release_record) begin
        bit done = 0;
        for (int waited = 0; waited < REFILL_LIMIT && !done; waited++) begin
          reads_since(mac, released, found);
          done = found.size() > 0 && found[0].last >= 0;
          env.wait_cycles(1);
        end
        for (int polls = 0; done && polls < 200 && !first_info[0]; polls++)
        env.apb.read_ok(REG_FAULT_INFO, first_info);
        if (first_info[0]) begin
          bit [31:0] low;
          bit [31:0] high;
          env.apb.read_ok(REG_FAULT_ADDR_LO, low);
          env.apb.read_ok(REG_FAULT_ADDR_HI, high);
          first_addr   = {high[7:0], low};
          record_cycle = env.cycle;
        end
      end
    end
  join

  // Outcome
  if (errors > 1) watch_fail(REFILL_LIMIT);
  for (int waited = 0; waited < REFILL_LIMIT && writer != null && writer.done_cycle == 0; waited++)
    env.wait_cycles(1);
  env.wait_idle();
  env.wait_memory_quiet();
  env.sb.keep_log = 0;
  reads_since(mac, released, found);
  replied = writer != null && writer.done_cycle > 0;
  $display("%s: MAC line reads after the release:%s, write answered %0d at %0d", name,
           read_answers(found), replied ? writer.resp : -1, replied ? writer.done_cycle : -1);

  answered = env.sb.reads_done + env.sb.writes_done - answered_before;
  accepted = int'(env.sb.accepted - accepted_before);
  env.check(answered == accepted && env.sb.outstanding() == 0, {name, ", one response each"},
            $sformatf("%0d requests accepted, %0d answered", accepted, answered));
  fetched = found.size() == 2 && found[0].resp == RESP_SLVERR;
  if (fetched) fetched = found[1].resp == (errors > 1 ? RESP_SLVERR : RESP_OKAY);
  env.check(fetched, {name, ", MAC line fetched twice"}, $sformatf(
            "reads of %h:%s", mac, read_answers(found)));
  if (errors > 1 && fetched) reached &= rearmed;
  if (release_record) begin
    second_ready = found.size() >= 2 ? found[1].ready_at : -1;
    reached &= record_cycle >= 0 && record_cycle < second_ready;
  end
  env.check(reached, {name, ", case reached"}, $sformatf(
            "counter block read %s, MAC line %s, %0d MAC line reads before the release%s",
            held ? "held" : "not held",
            left ? "pushed out" : "still on chip",
            early_reads,
            release_record ? $sformatf(
                ", record read at %0d, second MAC line read ready at %0d",
                record_cycle,
                second_ready
            ) : ""
            ));
  env.check(replied && writer.resp == (errors > 1 ? RESP_SLVERR : RESP_OKAY), {
            name, ", write response"}, replied ? writer.describe() : "no response");
  env.apb.read_ok(REG_EVENTS, events);
  read_fault(info, addr);
  record = $sformatf("FAULT_INFO %h FAULT_ADDR %h", info, addr);

  if (errors == 1) begin
    // The retry served the tag, one type 3 fault and no fail
    env.read_status(status);
    env.check(status[1:0] == 2'd1 && events[1] && !events[2], {name, ", protected"}, $sformatf(
              "STATUS %h EVENTS %h", status, events));
    record_ok = info[0] && info[4:1] == 4'(FAULT_META_READ_ERROR) && addr == mac_addr && !info[16];
    env.check(record_ok, {name, ", fault record"}, $sformatf(
              "%s, expected type %0d at %h and LOST clear", record, FAULT_META_READ_ERROR, mac_addr
              ));
    env.apb.write_ok(REG_EVENTS, 32'h2);

    // The write's data comes back, from the cache and then from memory
    read_all(both);
    refill_flush('{mac}, 64'(flush_first) + 18 * sets, gone);
    start = env.cycle;
    errors_before = env.sb.error_responses;
    read_all(both);
    refetched = fills_since(mac, start);
    env.check(gone && refetched > 0 && env.sb.error_responses == errors_before, {
              name, ", read back from memory"}, $sformatf(
              "MAC line %s, %0d reads of it, %0d error responses",
              gone ? "flushed" : "still on chip",
              refetched,
              env.sb.error_responses - errors_before
              ));
    check_no_fault({name, ", after"});
  end else begin
    // The second error is fatal
    env.check(events[1] && events[2], {name, ", events"}, $sformatf(
              "EVENTS %h, expected FAULT and FAIL", events));
    if (release_record) begin
      record_ok = first_info[0] && first_info[4:1] == 4'(FAULT_META_READ_ERROR);
      env.check(record_ok && first_addr == mac_addr, {name, ", first record"}, $sformatf(
                "FAULT_INFO %h FAULT_ADDR %h, expected type %0d at %h",
                first_info,
                first_addr,
                FAULT_META_READ_ERROR,
                mac_addr
                ));
      // The retry's own type 3 fault comes first and is captured, and the type 4 that follows
      // sets LOST. The fail state shows that the type 4 was raised.
      record_ok = info[0] && info[4:1] == 4'(FAULT_META_READ_ERROR) && addr == mac_addr;
      record_ok &= info[16];
      env.check(record_ok, {name, ", fault record"}, $sformatf(
                "%s, expected type %0d at %h with LOST set", record, FAULT_META_READ_ERROR, mac_addr
                ));
    end else begin
      record_ok = info[0] && info[4:1] == 4'(FAULT_META_READ_ERROR) && addr == mac_addr && info[16];
      env.check(record_ok, {name, ", fault record"}, $sformatf(
                "%s, expected type %0d at %h with LOST set", record, FAULT_META_READ_ERROR, mac_addr
                ));
    end
    check_fail_status(name);
  end

  env.mem.read_inject.delete(mac);
  env.mem.line_read_extra.delete(mac);
  leave_fail(name);
endtask

// A full write whose MAC line leaves the cache between its lookup and its tag write, with the
// refetch answered SLVERR once (retried, the write completes) or twice (fault type 4, fail)
task tag_refill();
  int unsigned errors[4] = '{1, 2, 2, 1};
  bit release_record[4] = '{0, 0, 1, 0};
  int unsigned rounds_reached = 0;
  if (tree_view == null || tree_view.sets() == 0) begin
    env.check(0, "tag_refill, cache view", "the metadata cache view is missing");
    return;
  end
  foreach (errors[round]) begin
    bit reached;
    tag_refill_round(round, errors[round], release_record[round], reached);
    rounds_reached += reached;
  end
  env.check(rounds_reached == $size(errors), "tag_refill, rounds reached", $sformatf(
            "%0d of %0d rounds", rounds_reached, $size(errors)));
endtask
