// Pad share testbench classes
// verilator lint_off DECLFILENAME
// The package holds every class of the testbench, so class names never match the file name.
// verilator lint_off UNUSEDSIGNAL
// Lint does not see class members that are set and read through handles.
package pad_share_tb_pkg;

  import bm_pkg::*;
  import bm_check_log_pkg::*;
  import bm_crypto_pkg::*;

  localparam int unsigned NUM_SOURCES = 2;
  localparam int unsigned PAD_LATENCY = AES_ROUNDS + 1;
  localparam int unsigned KEY_READY_LIMIT = 40;
  localparam int unsigned DRAIN_LIMIT = 5000;

  typedef enum logic [2:0] {
    GROUP_MODEL,
    GROUP_PAD,
    GROUP_ORDER,
    GROUP_SHARE,
    GROUP_DRAIN,
    NUM_GROUPS
  } check_group_e;

  class pad_request;
    pad_req_t req;
    int unsigned gap;
  endclass

  // Requests of one source for one randomize() call; fields are drawn in post_randomize
  class pad_batch;
    rand int unsigned count;
    rand bit busy_source;
    int unsigned source;
    pad_request items[$];

    constraint count_c {count inside {[8 : 64]};}

    function void post_randomize();
      pad_request item;
      items.delete();
      for (int unsigned n = 0; n < count; n++) begin
        item = new();
        item.req.line_addr = line_addr_t'({$urandom(), $urandom()});
        item.req.major = major_t'({$urandom(), $urandom()});
        item.req.minor = minor_t'($urandom());
        item.req.block = BEAT_W'($urandom());
        item.req.dest.slot = (source == 0) ? chk_slot_t'($urandom_range(CHK_SLOT_REENC_BASE - 1)) :
            chk_slot_t'(CHK_SLOT_REENC_BASE + $urandom_range(NUM_REENC_SLOTS - 1));
        item.req.dest.beat = BEAT_W'($urandom());
        item.req.dest.old_ctr = 1'($urandom());
        item.gap = busy_source ? 0 : $urandom_range(4);
        items.push_back(item);
      end
    endfunction
  endclass

  // A request stays on its source until it is taken
  class pad_driver;
    virtual pad_share_if vif;
    int unsigned source;
    pad_request queue[$];
    bit driven;
    bit halt;
    int unsigned gap;

    function new(virtual pad_share_if bus, int unsigned index);
      vif = bus;
      source = index;
    endfunction

    function void push(int unsigned batches, bit busy);
      pad_batch batch = new();
      batch.source = source;
      repeat (batches) begin
        if (batch.randomize() with {busy_source == busy;} == 0) $fatal(1, "pad batch randomize");
        foreach (batch.items[i]) queue.push_back(batch.items[i]);
      end
    endfunction

    function bit idle();
      return queue.size() == 0 && !driven;
    endfunction

    task drive();
      if (halt || !vif.rst_n) begin
        driven = 1'b0;
        vif.req_valid[source] <= 1'b0;
        return;
      end
      if (driven) return;
      vif.req_valid[source] <= 1'b0;
      vif.req[source] <= pad_req_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      if (gap > 0) begin
        gap--;
        return;
      end
      if (queue.size() == 0) return;
      vif.req_valid[source] <= 1'b1;
      vif.req[source] <= queue[0].req;
      driven = 1'b1;
    endtask

    function void sample ();
      if (!driven || !vif.req_ready[source]) return;
      driven = 1'b0;
      gap = queue[0].gap;
      void'(queue.pop_front());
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

  typedef struct {
    pad_req_t req;
    int unsigned source;
    int unsigned cycle;
  } pad_expect_t;

  class pad_scoreboard;
    virtual pad_share_if vif;
    check_log log;
    aes_key_t key;
    pad_expect_t expected[$];
    int unsigned pads[NUM_SOURCES];
    int unsigned collisions;

    function new(virtual pad_share_if bus, check_log checks_log);
      vif = bus;
      log = checks_log;
    endfunction

    function void on_response(pad_rsp_t rsp);
      pad_expect_t item;
      block_t pad;
      log.check(GROUP_ORDER, expected.size() > 0, $sformatf(
                "cycle %0d: pad for slot %0d with no request", vif.cycle, rsp.dest.slot));
      if (expected.size() == 0) return;
      item = expected.pop_front();
      pad  = pad_of(key, item.req.line_addr, item.req.major, item.req.minor, item.req.block);
      log.check(GROUP_ORDER, vif.cycle == item.cycle + PAD_LATENCY, $sformatf(
                "cycle %0d: pad of a request from cycle %0d", vif.cycle, item.cycle));
      log.check(GROUP_ORDER, rsp.dest == item.req.dest, $sformatf(
                "cycle %0d: destination %p, expected %p", vif.cycle, rsp.dest, item.req.dest));
      log.check(GROUP_PAD, rsp.pad == pad, $sformatf(
                "cycle %0d: pad %h, expected %h", vif.cycle, rsp.pad, pad));
      pads[item.source]++;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) continue;
        if (vif.rsp_valid) on_response(vif.rsp);
        log.check(GROUP_SHARE,
                  !(vif.req_valid[0] && vif.req_ready[0] && vif.req_valid[1] && vif.req_ready[1]),
                  $sformatf("cycle %0d: both sources taken", vif.cycle));
        if (vif.req_valid == '1) collisions++;
        for (int s = 0; s < NUM_SOURCES; s++) begin
          if (vif.req_valid[s] && vif.req_ready[s])
            expected.push_back('{req: vif.req[s], source: s, cycle: vif.cycle});
        end
      end
    endtask
  endclass

  class pad_share_env;
    virtual pad_share_if vif;
    check_log log;
    pad_driver drivers[NUM_SOURCES];
    pad_scoreboard scoreboard;

    function new(virtual pad_share_if bus);
      vif = bus;
      log = new(NUM_GROUPS);
      log.names[GROUP_MODEL] = "model self test";
      log.names[GROUP_PAD]   = "pad values";
      log.names[GROUP_ORDER] = "order and latency";
      log.names[GROUP_SHARE] = "sharing";
      log.names[GROUP_DRAIN] = "drain";
      foreach (drivers[s]) drivers[s] = new(bus, s);
      scoreboard = new(bus, log);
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
        if (drivers[0].idle() && drivers[1].idle() && scoreboard.expected.size() == 0) break;
        @(posedge vif.clk);
        count++;
      end
      log.check(GROUP_DRAIN, count < DRAIN_LIMIT, $sformatf(
                "%0d pads outstanding after %0d cycles", scoreboard.expected.size(), DRAIN_LIMIT));
    endtask

    task traffic(int unsigned batches, bit busy);
      foreach (drivers[s]) drivers[s].push(batches, busy);
    endtask

    // Zeroize in mid-traffic drops every pad in flight
    task zeroize();
      wait_cycles($urandom_range(5, 40));
      @(posedge vif.clk);
      foreach (drivers[s]) drivers[s].halt = 1'b1;
      #1;
      vif.zeroize <= 1'b1;
      @(posedge vif.clk);
      #1;
      vif.zeroize <= 1'b0;
      @(negedge vif.clk);
      foreach (drivers[s]) drivers[s].queue.delete();
      scoreboard.expected.delete();
      foreach (drivers[s]) drivers[s].halt = 1'b0;
    endtask

    task run();
      vif.rst_n <= 1'b0;
      vif.key_load <= 1'b0;
      vif.key <= '0;
      vif.zeroize <= 1'b0;
      vif.req_valid <= '0;
      wait_cycles(4);
      #1;
      vif.rst_n <= 1'b1;
      wait_cycles(2);
      log.check(GROUP_MODEL, model_self_test() == 0, "libcrypto model failed its self test");

      fork
        drivers[0].run();
        drivers[1].run();
        scoreboard.run();
      join_none

      load_key();
      traffic(2, 1'b0);
      drain();
      traffic(3, 1'b1);
      drain();
      traffic(2, 1'b1);
      zeroize();
      load_key();
      traffic(2, 1'b0);
      drain();

      $display("pads: %0d tracker, %0d sequencer, %0d cycles with both asking", scoreboard.pads[0],
               scoreboard.pads[1], scoreboard.collisions);
      log.check(GROUP_SHARE, scoreboard.collisions > 0, "the two sources never met");
      log.check(GROUP_SHARE, scoreboard.pads[1] > 0, "no sequencer pad");
      log.report();
      if (log.total_errors() == 0) $display("PASS tb_pad_share");
      else $error("FAIL tb_pad_share: %0d errors", log.total_errors());
    endtask
  endclass

endpackage
