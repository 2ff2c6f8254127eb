// Protected reads in the R pipeline at the fail, members of bm_tb_tests

localparam int unsigned FAIL_R_LINES = 16;
localparam int unsigned FAIL_R_READS = 24;
localparam int unsigned FAIL_R_FIRST_ID = 10;
localparam int unsigned FAIL_R_IDS = 4;

// Reads over the whole test by their fail class, and by response where the class leaves it open
int unsigned fail_r_keep;
int unsigned fail_r_either_ok;
int unsigned fail_r_either_error;
int unsigned fail_r_ready;
int unsigned fail_r_behind;
int unsigned fail_r_later;
int unsigned fail_r_before;

// Twenty-four reads of lines whose counter block and MAC lines are on chip, on four IDs, come
// back in one stretch from a memory with a fixed latency. fail_i rises a swept number of cycles
// after the first R transfer, with RREADY high 100%, 50% or 25% of cycles, and every round ends
// with a reset. The scoreboard judges each read by the offer of its first beat, and the test
// checks the same from its log and counts the classes.
task fail_r_window();
  int unsigned ready_levels[3] = '{100, 50, 25};
  int unsigned offsets[11] = '{0, 1, 2, 3, 4, 5, 6, 7, 10, 14, 19};
  line_t lines[$];
  line_t meta_lines[$];
  for (int j = 0; j < FAIL_R_LINES; j++) lines.push_back(page_line(3, j));
  meta_lines.push_back(cfg.ctr_line(lines[0]));
  meta_lines.push_back(cfg.mac_line(lines[0]));
  meta_lines.push_back(cfg.mac_line(lines[8]));

  foreach (ready_levels[level])
    foreach (offsets[k]) begin
      string name = $sformatf(
          "fail_r_window rready %0d%% offset %0d", ready_levels[level], offsets[k]
      );
      longint start;
      longint first_transfer;
      longint raise_cycle;
      longint fail_cycle;
      longint transfers_before;
      int unsigned in_window = 0;
      int unsigned wrong = 0;
      int unsigned mixed = 0;
      int unsigned counts[6] = '{0, 0, 0, 0, 0, 0};
      int unsigned meta_reads = 0;
      string detail = "";

      // Lines written and read once, so that their metadata is on chip
      env.protect();
      env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
      write_all(lines);
      read_all(lines);
      env.wait_memory_quiet();
      env.mem.latency_min = 100;
      env.mem.latency_max = 100;
      env.master.ready_percent = ready_levels[level];
      env.sb.keep_log = 1;
      env.sb.accepted_log.delete();

      start = env.cycle;
      transfers_before = env.sb.r_transfers;
      for (int i = 0; i < FAIL_R_READS; i++)
      env.master.send(read_line(lines[i%FAIL_R_LINES], 6'(FAIL_R_FIRST_ID + i % FAIL_R_IDS)));
      while (env.sb.r_transfers == transfers_before && env.cycle < start + 2000) env.wait_cycles(1);
      first_transfer = env.cycle;
      env.wait_cycles(int'(offsets[k]));

      // fail_i set now is first sampled at the edge that ends the next cycle
      raise_cycle = env.cycle;
      env.keys.vif.fail = 1;
      fail_cycle = raise_cycle + 1 + longint'(FAIL_INPUT_DELAY);
      watch_fail(20_000);
      env.wait_idle();
      env.sb.keep_log = 0;
      env.master.ready_percent = 100;
      default_latency();

      foreach (meta_lines[m])
      if (env.mem.engine_read_between(meta_lines[m], start, fail_cycle)) meta_reads++;
      env.check(
          meta_reads == 0, {name, ", metadata on chip"}, $sformatf(
          "%0d of the counter block and MAC lines read from memory during the reads", meta_reads));
      env.check(env.sb.fail_first == fail_cycle, {name, ", first fail cycle"}, $sformatf(
                "fail_i raised at cycle %0d, first R transfer at %0d, first fail cycle %0d, scoreboard %0d, interrupt seen at %0d",
                raise_cycle,
                first_transfer,
                fail_cycle,
                env.sb.fail_first,
                fail_irq_seen
                ));

      // Each read against its class: SLVERR where the class demands it, the read's own OKAY where
      // it keeps its response, and one response on every beat
      foreach (env.sb.accepted_log[i]) begin
        bm_tb_req q = env.sb.accepted_log[i];
        bit demands_error;
        if (q.write || q.cls == REQ_PASS) continue;
        if (q.cls == REQ_FAILED) begin
          counts[int'(READ_FAIL_LATER)]++;
          fail_r_later++;
          if (q.resp != RESP_SLVERR) wrong++;
          if (q.resp != q.first_resp) mixed++;
          continue;
        end
        counts[int'(q.fail_verdict)]++;
        if (q.fail_verdict != READ_FAIL_NONE) in_window++;
        if (q.resp != q.first_resp) mixed++;
        demands_error = q.fail_verdict inside {READ_FAIL_READY, READ_FAIL_BEHIND, READ_FAIL_LATER};
        if ((demands_error && q.resp != RESP_SLVERR) ||
          ((q.fail_verdict inside {READ_FAIL_NONE, READ_FAIL_KEEP}) && q.resp != RESP_OKAY) ||
          (q.fail_verdict == READ_FAIL_EITHER && !(q.resp inside {RESP_OKAY, RESP_SLVERR}))) begin
          if (wrong++ == 0)
            detail = $sformatf(
                ", first %s, class %s, resp %0d, first beat offered at %0d",
                q.describe(),
                q.fail_verdict.name(),
                q.resp,
                q.first_offer
            );
        end
        if (q.fail_verdict inside {READ_FAIL_KEEP, READ_FAIL_EITHER, READ_FAIL_READY})
          $display(
              "%s: %s first beat offered at F + (%0d) behind %0d transfers from F, %s, resp %0d",
              name,
              q.describe(),
              q.first_offer - fail_cycle,
              q.offer_transfers - env.sb.fail_transfers_at,
              q.fail_verdict.name(),
              q.resp
          );
        case (q.fail_verdict)
          READ_FAIL_KEEP: fail_r_keep++;
          READ_FAIL_EITHER:
          if (q.resp == RESP_OKAY) fail_r_either_ok++;
          else fail_r_either_error++;
          READ_FAIL_READY: fail_r_ready++;
          READ_FAIL_BEHIND: fail_r_behind++;
          READ_FAIL_LATER: fail_r_later++;
          default: fail_r_before++;
        endcase
      end
      $display(
          "%s: first fail cycle %0d, RREADY %0d%0d around it, %0d reads answered before it, %0d kept, %0d either, %0d SLVERR after RREADY high, %0d SLVERR behind three beats, %0d accepted later",
          name, fail_cycle, env.sb.fail_ready_before, env.sb.fail_ready_at,
          counts[int'(READ_FAIL_NONE)], counts[int'(READ_FAIL_KEEP)],
          counts[int'(READ_FAIL_EITHER)], counts[int'(READ_FAIL_READY)],
          counts[int'(READ_FAIL_BEHIND)], counts[int'(READ_FAIL_LATER)]);
      env.check(wrong == 0, {name, ", responses by class"}, $sformatf(
                "%0d reads answered against their class%s", wrong, detail));
      env.check(mixed == 0, {name, ", one response per burst"}, $sformatf(
                "%0d reads with a different response on the first and last beat", mixed));
      env.check(in_window > 0, {name, ", reads in flight"}, $sformatf(
                "%0d reads in flight at the first fail cycle", in_window));

      check_fail_status(name);
      expect_fault_at(name, FAULT_FAIL_INPUT, '0, 1);
      env.keys.vif.fail = 0;
      env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
      leave_fail(name);
    end

  $display(
      "fail_r_window: %0d reads kept, %0d either answered OKAY and %0d SLVERR, %0d SLVERR after RREADY high, %0d SLVERR behind three beats, %0d accepted later, %0d answered before the fail",
      fail_r_keep, fail_r_either_ok, fail_r_either_error, fail_r_ready, fail_r_behind,
      fail_r_later, fail_r_before);
  env.check(
      fail_r_keep > 0 && fail_r_either_ok + fail_r_either_error > 0 && fail_r_ready > 0 &&
                fail_r_behind > 0,
      "fail_r_window, classes reached", $sformatf(
      "%0d kept, %0d either, %0d after RREADY high, %0d behind three beats",
      fail_r_keep,
      fail_r_either_ok + fail_r_either_error,
      fail_r_ready,
      fail_r_behind
      ));
endtask
