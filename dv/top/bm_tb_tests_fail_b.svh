// Protected writes whose B meets the fail, members of bm_tb_tests

localparam int unsigned FAIL_B_WRITES = 16;
localparam int unsigned FAIL_B_FIRST_ID = 20;
localparam int unsigned FAIL_B_IDS = 4;
localparam int FAIL_B_SPAN = 8;

// Writes over the whole test by the first offer of their B, from F - FAIL_B_SPAN to F + FAIL_B_SPAN
int unsigned fail_b_offers[2*FAIL_B_SPAN+1];
int unsigned fail_b_kept;
int unsigned fail_b_refused;

// Sixteen full writes to lines whose metadata is on chip, on four IDs, get their Bs in one
// stretch from a memory with a fixed latency. fail_i rises a swept number of cycles after the
// first B is offered, with BREADY high 100%, 50% or 25% of cycles, or held low until the fail
// interrupt so that the first B waits through the first fail cycle. The scoreboard judges each
// write by the first offer of its B, and the test checks the same from its log.
task fail_b_window();
  int unsigned ready_levels[4] = '{100, 50, 25, 0};
  int unsigned offsets[8] = '{0, 1, 2, 3, 4, 6, 9, 13};
  line_t lines[$];
  for (int j = 0; j < FAIL_B_WRITES; j++) lines.push_back(page_line(5, j));

  foreach (ready_levels[level])
    foreach (offsets[k]) begin
      string name = $sformatf(
          "fail_b_window bready %0d%% offset %0d", ready_levels[level], offsets[k]
      );
      longint start;
      longint first_offer;
      longint raise_cycle;
      longint fail_cycle;
      int unsigned in_window = 0;
      int unsigned kept = 0;
      int unsigned refused = 0;
      int unsigned wrong = 0;
      string detail = "";

      // Lines written and read once, so that their metadata is on chip
      env.protect();
      env.apb.write_ok(REG_IRQ_ENABLE, 32'h4);
      write_all(lines);
      read_all(lines);
      env.wait_memory_quiet();
      env.mem.latency_min = 40;
      env.mem.latency_max = 40;
      env.master.ready_percent = ready_levels[level] == 0 ? 100 : ready_levels[level];
      env.master.hold_bready = ready_levels[level] == 0;
      env.sb.keep_log = 1;
      env.sb.accepted_log.delete();

      start = env.cycle;
      for (int i = 0; i < FAIL_B_WRITES; i++)
      env.master.send(write_line(lines[i], 6'(FAIL_B_FIRST_ID + i % FAIL_B_IDS)));
      while (!env.up.bvalid && env.cycle < start + 2000) env.wait_cycles(1);
      first_offer = env.cycle;
      env.wait_cycles(int'(offsets[k]));

      // fail_i set now is first sampled at the edge that ends the next cycle
      raise_cycle = env.cycle;
      env.keys.vif.fail = 1;
      fail_cycle = raise_cycle + 1 + longint'(FAIL_INPUT_DELAY);
      wait_fail_irq(20_000);
      env.master.hold_bready = 0;
      wait_fail_drain(20_000);
      env.wait_idle();
      env.sb.keep_log = 0;
      env.master.ready_percent = 100;
      default_latency();

      env.check(env.sb.fail_first == fail_cycle, {name, ", first fail cycle"}, $sformatf(
                "fail_i raised at cycle %0d, first B offered at %0d, first fail cycle %0d, scoreboard %0d",
                raise_cycle,
                first_offer,
                fail_cycle,
                env.sb.fail_first
                ));

      // A B first offered by F + 1 keeps its OKAY, a later one gets SLVERR, and one taken before F
      // is OKAY
      foreach (env.sb.accepted_log[i]) begin
        bm_tb_req q = env.sb.accepted_log[i];
        bit [1:0] expected = RESP_OKAY;
        longint offset = q.first_offer - fail_cycle;
        if (!q.write || q.cls != REQ_PROT) continue;
        if (q.done_cycle >= fail_cycle) begin
          in_window++;
          if (offset >= -longint'(FAIL_B_SPAN) && offset <= longint'(FAIL_B_SPAN))
            fail_b_offers[int'(offset)+FAIL_B_SPAN]++;
          if (offset > 1) begin
            expected = RESP_SLVERR;
            refused++;
          end else kept++;
        end
        if (q.resp != expected && wrong++ == 0)
          detail = $sformatf(
              ", first %s, B offered at F + (%0d), answered at F + (%0d), resp %0d",
              q.describe(),
              offset,
              q.done_cycle - fail_cycle,
              q.resp
          );
      end
      fail_b_kept += kept;
      fail_b_refused += refused;
      $display("%s: first fail cycle %0d, %0d writes in flight, %0d kept their B, %0d refused",
               name, fail_cycle, in_window, kept, refused);
      env.check(wrong == 0, {name, ", responses by first offer"}, $sformatf(
                "%0d writes answered against the first offer of their B%s", wrong, detail));
      env.check(in_window > 0, {name, ", writes in flight"}, $sformatf(
                "%0d writes answered from the first fail cycle on", in_window));

      check_fail_status(name);
      expect_fault_at(name, FAULT_FAIL_INPUT, '0, 1);
      env.keys.vif.fail = 0;
      env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
      leave_fail(name);
    end

  for (int d = -FAIL_B_SPAN; d <= FAIL_B_SPAN; d++)
    if (fail_b_offers[d+FAIL_B_SPAN] > 0)
      $display(
          "fail_b_window: %0d Bs of writes in flight first offered at F + (%0d)",
          fail_b_offers[d+FAIL_B_SPAN],
          d
      );
  env.check(fail_b_kept > 0 && fail_b_refused > 0, "fail_b_window, both outcomes reached",
            $sformatf("%0d writes kept their B, %0d refused", fail_b_kept, fail_b_refused));
endtask
