// Mode-change tests under traffic, members of bm_tb_tests

// Last mode change as seen on the register port
longint mode_write_cycle;
longint mode_changing_last;
longint mode_done_cycle;

bit [5:0] mode_id;

// Mode-change helpers

// IDs in turn, so that a batch never has two requests of one ID waiting behind each other
function bm_tb_txn mode_request(bit write, line_t line);
  mode_id++;
  return write ? write_line(line, mode_id) : read_line(line, mode_id);
endfunction

// Reads and writes of distinct lines, so that every read is checked in full
task mode_send_held(line_t read_lines[$], line_t write_lines[$]);
  foreach (read_lines[i]) env.master.send(mode_request(0, read_lines[i]));
  foreach (write_lines[i]) env.master.send(mode_request(1, write_lines[i]));
endtask

// Every request accepted, and at least this much downstream with its response held
function bit mode_held(int unsigned reads, int unsigned writes);
  return env.master.idle() && env.mem.reads.size() >= reads && env.mem.b_q.size() >= writes;
endfunction

task mode_wait_held(string name, int unsigned reads, int unsigned writes);
  int unsigned waited = 0;
  bit held = mode_held(reads, writes);
  while (!held && waited < 1000) begin
    env.wait_cycles(1);
    waited++;
    held = mode_held(reads, writes);
  end
  env.check(held, {name, ", traffic held"}, $sformatf(
            "%0d outstanding, %0d reads and %0d writes held in memory, %0d in the master",
            env.sb.outstanding(),
            env.mem.reads.size(),
            env.mem.b_q.size(),
            env.master.pending()
            ));
endtask

function int unsigned mode_accepted_after(longint first);
  int unsigned count = 0;
  foreach (env.sb.accepted_log[i]) if (env.sb.accepted_log[i].accept_cycle > first) count++;
  return count;
endfunction

// CTRL.BYPASS written while memory holds every response, with more requests offered during the
// change. The change is then watched on the register port until it completes.
task mode_change(string name, bit to_bypass, bm_tb_txn offered[$]);
  bit [31:0] status;
  bit [31:0] events;
  bit [31:0] ctrl;
  bit slverr;
  bit [1:0] old_mode = to_bypass ? 2'd1 : 2'd0;
  bit [1:0] new_mode = to_bypass ? 2'd0 : 2'd1;
  int unsigned held = env.sb.outstanding();
  int unsigned wrong_status = 0;
  int unsigned early_done = 0;
  int unsigned wrong_ctrl = 0;
  int unsigned early;
  longint start;

  env.check(held > 0 && env.mem.valid_percent == 0, {name, ", requests outstanding"}, $sformatf(
            "%0d accepted requests wait for memory", held));
  if (!to_bypass) begin
    env.sb.key_enc = env.keys.enc;
    env.sb.key_mac = env.keys.mac;
    env.sb.fail_on_tamper = 0;
    env.sb.engine_allowed = 1;
  end
  env.apb.write_ok(REG_CTRL, {31'b0, to_bypass});
  mode_write_cycle = env.cycle;
  env.sb.request_mode(to_bypass ? MODE_BYPASS : MODE_PROTECTED, mode_write_cycle);
  foreach (offered[i]) env.master.send(offered[i]);

  // Drain held by memory
  mode_changing_last = -1;
  for (int poll = 0; poll < 8; poll++) begin
    env.read_status(status);
    if (status[3]) mode_changing_last = env.cycle;
    // The mode shown while a disable drains is not specified, so only an enable checks it
    if (!status[3] || !status[2] || status[1:0] == 2'd2) wrong_status++;
    else if (!to_bypass && status[1:0] != old_mode) wrong_status++;
    env.apb.read_ok(REG_EVENTS, events);
    if (events[3]) early_done++;
    if (!to_bypass) begin
      env.apb.read_ok(REG_CTRL, ctrl);
      if (ctrl[0]) wrong_ctrl++;
    end
  end
  env.check(wrong_status == 0, {name, ", status while held"}, $sformatf(
            "%0d of 8 reads without CHANGING and KEYS_READY in mode %0d, last %h",
            wrong_status,
            old_mode,
            status
            ));
  env.check(early_done == 0, {name, ", no MODE_DONE while held"}, $sformatf(
            "%0d of 8 EVENTS reads show MODE_DONE", early_done));
  if (!to_bypass)
    env.check(wrong_ctrl == 0, {name, ", CTRL.BYPASS reads 0"}, $sformatf(
              "%0d of 8 CTRL reads show BYPASS", wrong_ctrl));
  early = mode_accepted_after(mode_write_cycle + 2);
  env.check(early == 0 && env.master.pending() > 0, {name, ", offered requests wait"}, $sformatf(
            "%0d accepted after the write in cycle %0d, %0d still offered",
            early,
            mode_write_cycle,
            env.master.pending()
            ));

  // Register writes refused while the change runs
  env.apb.write(REG_CTRL, {31'b0, !to_bypass}, slverr);
  env.check(slverr, {name, ", CTRL write while changing"}, "answered PSLVERR");
  env.apb.write(REG_REGION_SIZE, 32'd27, slverr);
  env.check(slverr, {name, ", configuration write while changing"}, "answered PSLVERR");

  // Release and watch the change complete
  env.mem.valid_percent = 100;
  mode_done_cycle = -1;
  start = env.cycle;
  do begin
    env.read_status(status);
    if (status[3]) mode_changing_last = env.cycle;
    env.apb.read_ok(REG_EVENTS, events);
    if (events[3] && mode_done_cycle < 0) mode_done_cycle = env.cycle;
  end while ((status[1:0] != new_mode || status[3] || mode_done_cycle < 0) &&
             env.cycle < start + 40_000);
  env.check(status[1:0] == new_mode && !status[3] && mode_done_cycle >= 0, {name, ", change done"},
            $sformatf("STATUS %h, MODE_DONE seen in cycle %0d", status, mode_done_cycle));
  env.apb.write_ok(REG_EVENTS, 32'h8);
  if (to_bypass) begin
    env.check(!status[2], {name, ", keys zeroized"}, $sformatf("STATUS %h", status));
    env.apb.read_ok(REG_CTRL, ctrl);
    env.check(ctrl[0], {name, ", CTRL.BYPASS reads 1"}, $sformatf("CTRL %h", ctrl));
  end
endtask

// Requests accepted up to two cycles after the CTRL write belong to the old mode. Every one of
// them must be answered before the first later request is accepted and before MODE_DONE. An APB
// read returns a register value one or two cycles old, so a request accepted in the cycle before
// the last read that showed CHANGING is allowed.
function void mode_check_order(string name);
  longint boundary = mode_write_cycle + 2;
  longint old_done = -1;
  longint first_new = -1;
  int unsigned old_count = 0;
  int unsigned new_count = 0;
  int unsigned unanswered = 0;
  foreach (env.sb.accepted_log[i]) begin
    bm_tb_req q = env.sb.accepted_log[i];
    if (q.accept_cycle <= boundary) begin
      old_count++;
      if (q.done_cycle <= q.accept_cycle) unanswered++;
      else if (q.done_cycle > old_done) old_done = q.done_cycle;
    end else begin
      new_count++;
      if (first_new < 0 || q.accept_cycle < first_new) first_new = q.accept_cycle;
    end
  end
  env.check(old_count > 0 && unanswered == 0, {name, ", old requests answered"}, $sformatf(
            "%0d accepted before the change, %0d unanswered, last answer in cycle %0d",
            old_count,
            unanswered,
            old_done
            ));
  env.check(new_count > 0 && first_new > old_done && first_new >= mode_changing_last - 1, {
            name, ", no accept while changing"}, $sformatf(
            "%0d accepted after the change, first in cycle %0d, CHANGING last read 1 in cycle %0d",
            new_count,
            first_new,
            mode_changing_last
            ));
  env.check(mode_done_cycle > old_done, {name, ", MODE_DONE after the drain"}, $sformatf(
            "MODE_DONE seen in cycle %0d, last old answer in cycle %0d", mode_done_cycle, old_done
            ));
endfunction

// Engine reads and writes accepted before the first bypass request are answered by then
function void mode_check_engine_drain(string name, output int unsigned at_change);
  longint first_new = -1;
  int unsigned late = 0;
  at_change = 0;
  foreach (env.sb.accepted_log[i])
  if (env.sb.accepted_log[i].accept_cycle > mode_write_cycle + 2 &&
      (first_new < 0 || env.sb.accepted_log[i].accept_cycle < first_new))
    first_new = env.sb.accepted_log[i].accept_cycle;
  foreach (env.mem.engine_reads[i]) begin
    bm_tb_mem_read r = env.mem.engine_reads[i];
    if (r.accepted <= mode_write_cycle && (r.last < 0 || r.last > mode_write_cycle)) at_change++;
    if (r.accepted < first_new && (r.last < 0 || r.last >= first_new)) late++;
  end
  foreach (env.mem.engine_writes[i]) begin
    bm_tb_mem_write w = env.mem.engine_writes[i];
    if (w.accepted <= mode_write_cycle && (w.done < 0 || w.done > mode_write_cycle)) at_change++;
    if (w.accepted < first_new && (w.done < 0 || w.done >= first_new)) late++;
  end
  env.check(first_new >= 0 && late == 0, {name, ", engine drained first"}, $sformatf(
            "%0d engine transactions unanswered when bypass traffic was accepted in cycle %0d",
            late,
            first_new
            ));
endfunction

function bit mode_written_back_after(line_t line, longint first);
  foreach (env.mem.engine_writes[i])
  if (line_of(env.mem.engine_writes[i].addr) == line && env.mem.engine_writes[i].accepted > first)
    return 1;
  return 0;
endfunction

// Protected writes answered OKAY whose counter block was not written back after them
function int unsigned mode_dirty_blocks();
  bit seen[line_t];
  foreach (env.sb.accepted_log[i]) begin
    bm_tb_req q = env.sb.accepted_log[i];
    if (q.write && q.cls == REQ_PROT && q.resp == RESP_OKAY) begin
      line_t block = cfg.ctr_line(q.line);
      if (!mode_written_back_after(block, q.accept_cycle)) seen[block] = 1;
    end
  end
  return seen.size();
endfunction

// A bad configuration with keys ready: the enable is refused with exactly this reason
task mode_refused(string name, bit [3:0] reason);
  bit [31:0] value;
  bit [31:0] status;
  int unsigned polls = 0;
  env.apb.write_ok(REG_CTRL, 32'h0);
  do begin
    env.apb.read_ok(REG_CTRL, value);
    polls++;
  end while (!value[0] && polls < 20);
  env.check(value[0], {name, ", CTRL.BYPASS reads 1 again"}, $sformatf(
            "CTRL %h after %0d reads", value, polls));
  env.apb.read_ok(REG_REFUSE_REASON, value);
  env.check(value[3:0] == reason, {name, ", refuse reason"}, $sformatf(
            "REFUSE_REASON %h, expected %h", value, reason));
  env.apb.read_ok(REG_EVENTS, value);
  env.check(value[0] && !value[3], {name, ", REFUSED without MODE_DONE"}, $sformatf(
            "EVENTS %h", value));
  env.apb.write_ok(REG_EVENTS, 32'h1);
  env.read_status(status);
  env.check(status[3:0] == 4'b0100, {name, ", status unchanged"}, $sformatf(
            "STATUS %h, expected bypass with keys ready", status));
endtask

// Tests

task mode_change_traffic();
  line_t region_lines[$];
  line_t spread_lines[$];
  line_t plain_lines[$];
  line_t meta_lines[$];
  bm_tb_txn offered[$];
  bm_tb_txn bypass_writes[$];
  int unsigned checks_before;
  int unsigned engine_at_change;
  int unsigned dirty;
  int unsigned matched;
  int unsigned dropped;

  footprint(region_lines, 8, 4);
  footprint(spread_lines, 300, 2, 3, 10);
  for (int i = 0; i < 24; i++) plain_lines.push_back(pass_line(64 * i + 1));
  for (int i = 0; i < 8; i++) meta_lines.push_back(line_of(cfg.meta_base) + 34'(i));

  // Bypass contents that the protected sessions must not show
  env.configure();
  env.load_keys();
  write_all(region_lines[0:15]);
  write_all(plain_lines);
  env.sb.keep_log = 1;

  // Enable with pass-through traffic held in memory
  env.sb.accepted_log.delete();
  env.mem.valid_percent = 0;
  mode_send_held({region_lines[0:2], plain_lines[0:2]}, {region_lines[16:18], plain_lines[3:5]});
  mode_wait_held("enable", 6, 6);
  offered.delete();
  foreach (region_lines[i]) if (i < 8) offered.push_back(mode_request(0, region_lines[i]));
  offered.push_back(mode_request(1, region_lines[20]));
  offered.push_back(mode_request(1, plain_lines[6]));
  offered.push_back(mode_request(0, plain_lines[7]));
  offered.push_back(mode_request(0, meta_lines[0]));
  mode_change("enable", 0, offered);
  env.wait_idle();
  mode_check_order("enable");

  // First protected accesses see an empty region
  checks_before = env.sb.data_checks;
  read_all(region_lines);
  env.check(env.sb.data_checks == checks_before + 4 * region_lines.size(),
            "enable, first region reads", $sformatf(
            "%0d of %0d beats compared", env.sb.data_checks - checks_before, 4 * region_lines.size()
            ));
  write_all(region_lines);
  region_lines.shuffle();
  read_all(region_lines);
  check_no_fault("enable");

  // Dirty metadata and slow write-backs, then protected traffic held in memory
  env.mem.engine_write_extra = 600;
  random_traffic(400, spread_lines, 100, 32, 0);
  write_all(region_lines[0:15]);
  env.wait_idle();
  env.sb.accepted_log.delete();
  env.mem.valid_percent = 0;
  mode_send_held(region_lines[0:3], region_lines[16:21]);
  env.master.send(shaped(1, region_lines[24], 60));
  env.master.send(shaped(0, region_lines[25]));
  mode_send_held(plain_lines[8:9], plain_lines[10:11]);
  mode_wait_held("disable", 2, 0);
  env.check(env.mem.engine_busy(), "disable, engine busy", "engine transactions outstanding");

  // Disable, with bypass requests offered over region, metadata and plain lines
  offered.delete();
  for (int i = 0; i < 4; i++) offered.push_back(mode_request(0, region_lines[i]));
  for (int i = 0; i < 4; i++) offered.push_back(mode_request(0, meta_lines[i]));
  bypass_writes.delete();
  bypass_writes.push_back(mode_request(1, region_lines[28]));
  bypass_writes.push_back(mode_request(1, meta_lines[6]));
  bypass_writes.push_back(mode_request(1, plain_lines[12]));
  foreach (bypass_writes[i]) offered.push_back(bypass_writes[i]);
  mode_change("disable", 1, offered);
  mode_check_engine_drain("disable", engine_at_change);
  env.check(engine_at_change > 0, "disable, engine traffic at the change", $sformatf(
            "%0d engine transactions outstanding at the CTRL write", engine_at_change));
  env.sb.engine_allowed = 0;
  env.mem.engine_write_extra = 0;
  env.wait_idle();
  mode_check_order("disable");
  dirty = mode_dirty_blocks();
  env.check(dirty > 0, "disable, dirty metadata", $sformatf(
            "%0d counter blocks changed by the held writes and never written back", dirty));

  // A walk writes a node before its counter block, and the block's write-back may be one of the
  // dirty lines that leaving protection drops on purpose. Entries still waiting for their child
  // are therefore cleared here, or the next enable would report them.
  matched = env.sb.entry_checks;
  env.sb.check_entries(0);
  matched = env.sb.entry_checks - matched;
  dropped = env.sb.entry_child.size();
  $display("disable: %0d tree entries matched their child, %0d children dropped", matched, dropped);
  env.sb.entry_child.delete();
  env.sb.entry_value.delete();
  env.sb.entry_parent.delete();

  // Bypass writes reach memory unchanged
  foreach (bypass_writes[i]) begin
    line_t line = line_of(bypass_writes[i].addr);
    line_data_t seen = env.mem.peek(line);
    bit same = 1;
    for (int b = 0; b < 4; b++) same &= seen[128*b+:128] == bypass_writes[i].wdata[b];
    env.check(same, "disable, bypass write", $sformatf("line %h holds what was written", line));
  end
  read_all({region_lines[4:11], meta_lines, spread_lines[0:7]});
  write_all({region_lines[8:11], plain_lines[13:15]});
  read_all({region_lines[8:11], plain_lines[13:15]});

  // Refused enables with pass-through traffic held
  env.load_keys();
  env.sb.accepted_log.delete();
  env.mem.valid_percent = 0;
  mode_send_held({region_lines[0:1], plain_lines[0:1]}, {region_lines[2:3], plain_lines[2:3]});
  mode_wait_held("refused", 4, 4);
  env.apb.write_ok(REG_REGION_SIZE, 32'd25);
  mode_refused("refused size", 4'b0001);
  env.apb.write_ok(REG_REGION_SIZE, cfg.region_log2);
  env.apb.write_ok(REG_REGION_BASE_LO, cfg.region_base[31:0] + 32'h0010_0000);
  mode_refused("refused base", 4'b0010);
  env.apb.write_ok(REG_REGION_BASE_LO, cfg.region_base[31:0]);
  env.apb.write_ok(REG_META_BASE_LO, cfg.region_base[31:0] + 32'h0100_0000);
  mode_refused("refused metadata base", 4'b0100);
  env.apb.write_ok(REG_META_BASE_LO, cfg.meta_base[31:0]);

  // Traffic goes on without a drain
  mode_send_held({region_lines[4], plain_lines[4]}, {region_lines[5], plain_lines[5]});
  mode_wait_held("refused, later requests", 6, 6);
  env.check(env.sb.outstanding() == 12, "refused, no drain", $sformatf(
            "%0d requests outstanding, 12 expected", env.sb.outstanding()));
  env.mem.valid_percent = 100;
  env.wait_idle();
  read_all({region_lines[0:5], plain_lines[0:5]});

  // Second session under the keys loaded above, enabled under traffic
  env.sb.accepted_log.delete();
  env.mem.valid_percent = 0;
  mode_send_held({region_lines[6:7], plain_lines[6:7]}, {region_lines[12:13], plain_lines[8:9]});
  mode_wait_held("second enable", 4, 4);
  offered.delete();
  for (int i = 0; i < 4; i++) offered.push_back(mode_request(0, region_lines[i]));
  for (int i = 0; i < 4; i++) offered.push_back(mode_request(0, spread_lines[i]));
  mode_change("second enable", 0, offered);
  env.wait_idle();
  mode_check_order("second enable");
  checks_before = env.sb.data_checks;
  read_all({region_lines, spread_lines[0:63]});
  env.check(env.sb.data_checks == checks_before + 4 * (region_lines.size() + 64),
            "second session, region reads zero", $sformatf(
            "%0d beats compared", env.sb.data_checks - checks_before));
  write_all(region_lines[0:7]);
  read_all(region_lines[0:7]);
  check_no_fault("second session");
  env.sb.keep_log = 0;
endtask
