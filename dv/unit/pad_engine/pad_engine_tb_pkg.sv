// Pad engine testbench classes
// verilator lint_off DECLFILENAME
// The package holds every class of the testbench, so class names never match the file name.
// verilator lint_off UNUSEDSIGNAL
// Lint does not see class members that are set and read through handles.
package pad_engine_tb_pkg;

  import bm_pkg::*;
  import bm_check_log_pkg::*;
  import bm_crypto_pkg::*;

  localparam int unsigned PAD_LATENCY = AES_ROUNDS + 1;
  localparam int unsigned KEY_READY_LIMIT = 40;

  typedef enum logic [2:0] {
    GROUP_MODEL,
    GROUP_PAD,
    GROUP_ORDER,
    GROUP_HANDSHAKE,
    GROUP_KEY,
    GROUP_ZEROIZE,
    GROUP_BUSY,
    GROUP_RESET
  } check_group_e;

  localparam int unsigned NUM_GROUPS = 8;

  class pad_request;
    pad_req_t req;
    int unsigned gap;
  endclass

  typedef enum {
    GAPS_NONE,
    GAPS_SHORT,
    GAPS_LONG
  } gap_mode_e;

  // One randomize() call a burst; the requests are drawn in post_randomize
  class pad_burst;
    rand int unsigned count;
    rand gap_mode_e gap_mode;
    rand bit line_walk;
    pad_request items[$];

    constraint count_c {count inside {[1 : 96]};}
    constraint gap_c {
      gap_mode dist {
        GAPS_NONE  := 5,
        GAPS_SHORT := 3,
        GAPS_LONG  := 1
      };
    }

    function automatic logic [63:0] corner_or_random(int unsigned width);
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

    function void post_randomize();
      pad_request item;
      line_addr_t line_addr;
      items.delete();
      line_addr = line_addr_t'(corner_or_random(LINE_ADDR_W));
      for (int unsigned n = 0; n < count; n++) begin
        int unsigned line_index = n / BEATS_PER_LINE;
        item = new();
        if (line_walk) begin
          item.req.line_addr = line_addr + line_addr_t'(line_index);
          item.req.block = BEAT_W'(n % BEATS_PER_LINE);
        end else begin
          item.req.line_addr = line_addr_t'(corner_or_random(LINE_ADDR_W));
          item.req.block = BEAT_W'($urandom_range(BEATS_PER_LINE - 1));
        end
        item.req.major = major_t'(corner_or_random(MAJOR_W));
        item.req.minor = minor_t'(corner_or_random(MINOR_W));
        item.req.dest  = pad_dest_t'($urandom());
        case (gap_mode)
          GAPS_NONE: item.gap = 0;
          GAPS_SHORT: item.gap = ($urandom_range(3) == 0) ? $urandom_range(1, 3) : 0;
          default: item.gap = $urandom_range(0, 20);
        endcase
        items.push_back(item);
      end
    endfunction
  endclass

  class pad_driver;
    virtual pad_engine_if vif;
    pad_request queue[$];

    function new(virtual pad_engine_if bus);
      vif = bus;
    endfunction

    task reset_inputs();
      vif.key_load <= 1'b0;
      vif.key <= '0;
      vif.zeroize <= 1'b0;
      vif.req_valid <= 1'b0;
      vif.req <= '0;
    endtask

    // A request stays on the port until it is taken, whatever its gap said
    task run();
      pad_request item;
      forever begin
        @(posedge vif.clk);
        #1;
        if (queue.size() == 0) begin
          vif.req_valid <= 1'b0;
          continue;
        end
        item = queue[0];
        if (item.gap > 0) begin
          item.gap--;
          vif.req_valid <= 1'b0;
          vif.req <= pad_req_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
          continue;
        end
        vif.req_valid <= 1'b1;
        vif.req <= item.req;
        @(negedge vif.clk);
        if (vif.req_ready) void'(queue.pop_front());
      end
    endtask

    task pulse_key_load(aes_key_t key);
      @(posedge vif.clk);
      #1;
      vif.key_load <= 1'b1;
      vif.key <= key;
      @(posedge vif.clk);
      #1;
      vif.key_load <= 1'b0;
      vif.key <= aes_key_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    endtask

    task pulse_zeroize();
      @(posedge vif.clk);
      #1;
      vif.zeroize <= 1'b1;
      @(posedge vif.clk);
      #1;
      vif.zeroize <= 1'b0;
    endtask
  endclass

  typedef struct {
    pad_req_t req;
    block_t pad;
    int unsigned cycle;
  } pad_expect_t;

  class pad_scoreboard;
    check_log log;
    aes_key_t key;
    bit key_loaded;
    bit zeroized;
    pad_expect_t pending[$];
    int unsigned accepted;
    int unsigned responses;
    int unsigned load_cycle;
    int unsigned zeroize_cycle;
    int unsigned last_accept_cycle;
    bit any_accept;
    bit key_ready_q;
    bit waiting_ready;

    function new(check_log checks);
      log = checks;
    endfunction

    function void on_response(pad_rsp_t rsp, int unsigned cycle);
      pad_expect_t head;
      responses++;
      if (pending.size() == 0) begin
        log.check(zeroized ? GROUP_ZEROIZE : GROUP_ORDER, 1'b0, $sformatf(
                  "cycle %0d: response with no request outstanding (pad %h)", cycle, rsp.pad));
        return;
      end
      head = pending.pop_front();
      log.check(GROUP_PAD, rsp.pad == head.pad, $sformatf(
                "cycle %0d: line %h major %h minor %h block %0d: pad %h, expected %h",
                cycle,
                head.req.line_addr,
                head.req.major,
                head.req.minor,
                head.req.block,
                rsp.pad,
                head.pad
                ));
      log.check(GROUP_ORDER, rsp.dest == head.req.dest, $sformatf(
                "cycle %0d: destination %h, expected %h", cycle, rsp.dest, head.req.dest));
      log.check(GROUP_ORDER, cycle - head.cycle == PAD_LATENCY, $sformatf(
                "cycle %0d: request of cycle %0d answered after %0d cycles",
                cycle,
                head.cycle,
                cycle - head.cycle
                ));
    endfunction

    function void on_accept(pad_req_t req, int unsigned cycle);
      pad_expect_t entry;
      accepted++;
      any_accept = 1'b1;
      last_accept_cycle = cycle;
      log.check(GROUP_HANDSHAKE, key_loaded, $sformatf(
                "cycle %0d: request taken without a key", cycle));
      entry.req   = req;
      entry.pad   = pad_of(key, req.line_addr, req.major, req.minor, req.block);
      entry.cycle = cycle;
      pending.push_back(entry);
    endfunction

    function void on_key_load(aes_key_t new_key, int unsigned cycle);
      log.check(GROUP_KEY, pending.size() == 0, $sformatf(
                "cycle %0d: key load with %0d pads in flight", cycle, pending.size()));
      key = new_key;
      key_loaded = 1'b1;
      zeroized = 1'b0;
      load_cycle = cycle;
      waiting_ready = 1'b1;
    endfunction

    // Pads of requests taken up to and including the zeroize cycle are dropped
    function void on_zeroize(int unsigned cycle);
      pending.delete();
      any_accept = 1'b0;
      key_loaded = 1'b0;
      zeroized = 1'b1;
      waiting_ready = 1'b0;
      zeroize_cycle = cycle;
    endfunction

    // Nothing is taken or returned in reset, and the key is gone after it
    function void on_reset(bit key_ready, bit req_ready, bit rsp_valid, int unsigned cycle);
      log.check(GROUP_RESET, !key_ready && !req_ready && !rsp_valid, $sformatf(
                "cycle %0d: in reset with key ready %0b, request ready %0b, response valid %0b",
                cycle,
                key_ready,
                req_ready,
                rsp_valid
                ));
      on_zeroize(cycle);
    endfunction

    // Ready, key ready and busy of one cycle, before its own request is counted.
    // Ready may already drop in the cycle of a key load or zeroize pulse.
    function void on_status(bit key_ready, bit req_ready, bit busy, bit key_load, bit zeroize,
                            int unsigned cycle);
      bit in_flight;

      if (!key_load && !zeroize)
        log.check(GROUP_HANDSHAKE, req_ready == key_ready, $sformatf(
                  "cycle %0d: request ready %0b with key ready %0b", cycle, req_ready, key_ready));

      if (zeroized && cycle > zeroize_cycle) begin
        log.check(GROUP_ZEROIZE, !key_ready && !req_ready, $sformatf(
                  "cycle %0d: ready after zeroize or reset (key ready %0b, request ready %0b)",
                  cycle,
                  key_ready,
                  req_ready
                  ));
      end

      if (key_loaded && cycle == load_cycle + 1)
        log.check(GROUP_KEY, !key_ready, $sformatf(
                  "cycle %0d: key ready right after a key load", cycle));
      if (waiting_ready && cycle > load_cycle + 1) begin
        if (key_ready) begin
          waiting_ready = 1'b0;
          log.check(GROUP_KEY, 1'b1, "");
        end else begin
          log.check(GROUP_KEY, cycle - load_cycle <= KEY_READY_LIMIT, $sformatf(
                    "cycle %0d: key not ready %0d cycles after its load", cycle, cycle - load_cycle
                    ));
          if (cycle - load_cycle > KEY_READY_LIMIT) waiting_ready = 1'b0;
        end
      end

      in_flight = any_accept && cycle - last_accept_cycle <= PAD_LATENCY;
      if (in_flight)
        log.check(GROUP_BUSY, busy, $sformatf("cycle %0d: busy low with pads in flight", cycle));
      else if (key_ready && key_ready_q && !key_load)
        log.check(GROUP_BUSY, !busy, $sformatf("cycle %0d: busy high while idle", cycle));
      key_ready_q = key_ready;
    endfunction
  endclass

  class pad_monitor;
    virtual pad_engine_if vif;
    pad_scoreboard scoreboard;
    int unsigned cycle;

    function new(virtual pad_engine_if bus, pad_scoreboard board);
      vif = bus;
      scoreboard = board;
    endfunction

    // Sampled mid-cycle, after every input and output of the cycle has settled
    task run();
      forever begin
        @(negedge vif.clk);
        cycle++;
        if (!vif.rst_n) begin
          scoreboard.on_reset(vif.key_ready, vif.req_ready, vif.rsp_valid, cycle);
          continue;
        end
        scoreboard.on_status(vif.key_ready, vif.req_ready, vif.busy, vif.key_load, vif.zeroize,
                             cycle);
        if (vif.rsp_valid) scoreboard.on_response(vif.rsp, cycle);
        if (vif.req_valid && vif.req_ready) scoreboard.on_accept(vif.req, cycle);
        if (vif.zeroize) scoreboard.on_zeroize(cycle);
        if (vif.key_load) scoreboard.on_key_load(vif.key, cycle);
      end
    endtask
  endclass

  class pad_env;
    virtual pad_engine_if vif;
    check_log log;
    pad_driver driver;
    pad_monitor monitor;
    pad_scoreboard scoreboard;

    function new(virtual pad_engine_if bus);
      vif = bus;
      log = new(NUM_GROUPS);
      log.names[GROUP_MODEL] = "model self test";
      log.names[GROUP_PAD] = "pad values";
      log.names[GROUP_ORDER] = "order and latency";
      log.names[GROUP_HANDSHAKE] = "request handshake";
      log.names[GROUP_KEY] = "key load";
      log.names[GROUP_ZEROIZE] = "zeroize";
      log.names[GROUP_BUSY] = "busy flag";
      log.names[GROUP_RESET] = "reset";
      driver = new(vif);
      scoreboard = new(log);
      monitor = new(vif, scoreboard);
    endfunction

    function aes_key_t random_key();
      return aes_key_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    endfunction

    task wait_cycles(int unsigned count);
      repeat (count) @(posedge vif.clk);
    endtask

    task push_bursts(int unsigned count);
      pad_burst burst = new();
      repeat (count) begin
        if (burst.randomize() == 0) $fatal(1, "burst randomize failed");
        foreach (burst.items[i]) driver.queue.push_back(burst.items[i]);
      end
    endtask

    task drain();
      while (driver.queue.size() > 0) @(posedge vif.clk);
      wait_cycles(PAD_LATENCY + 2);
      log.check(GROUP_ORDER, scoreboard.pending.size() == 0, $sformatf(
                "%0d pads never returned", scoreboard.pending.size()));
    endtask

    task wait_key_ready();
      int unsigned count = 0;
      do begin
        @(negedge vif.clk);
        count++;
      end while (!vif.key_ready && count < 2 * KEY_READY_LIMIT);
    endtask

    // Requests offered while the key expands must wait for it
    task load_key_with_traffic(aes_key_t key);
      driver.pulse_key_load(key);
      push_bursts(1);
      wait_key_ready();
    endtask

    task reset();
      driver.reset_inputs();
      vif.rst_n <= 1'b0;
      wait_cycles(5);
      #1;
      vif.rst_n <= 1'b1;
      wait_cycles(2);
      log.check(GROUP_HANDSHAKE, !vif.req_ready && !vif.key_ready && !vif.rsp_valid,
                "ready or response valid out of reset");
    endtask

    task run();
      reset();
      log.check(GROUP_MODEL, model_self_test() == 0, "libcrypto model failed its self test");

      fork
        driver.run();
        monitor.run();
      join_none

      // First key and a mixed stream
      load_key_with_traffic(random_key());
      push_bursts(60);
      drain();

      // Key reload between streams
      repeat (3) begin
        load_key_with_traffic(random_key());
        push_bursts(20);
        drain();
      end

      // Zeroize with pads in flight
      repeat (3) begin
        push_bursts(10);
        wait_cycles($urandom_range(20, 200));
        driver.pulse_zeroize();
        wait_cycles(30);
        load_key_with_traffic(random_key());
        drain();
        push_bursts(10);
        drain();
      end

      // Reset in mid-traffic, with a request waiting in the first cycle after it
      repeat (2) begin
        push_bursts(10);
        wait_cycles($urandom_range(20, 200));
        @(posedge vif.clk);
        #1;
        vif.rst_n <= 1'b0;
        wait_cycles($urandom_range(1, 4));
        #1;
        vif.rst_n <= 1'b1;
        wait_cycles(30);
        load_key_with_traffic(random_key());
        drain();
      end

      // Zeroize while the key expands
      driver.pulse_key_load(random_key());
      wait_cycles($urandom_range(1, 6));
      driver.pulse_zeroize();
      push_bursts(1);
      wait_cycles(30);
      load_key_with_traffic(random_key());
      push_bursts(20);
      drain();

      // Long back-to-back stream
      for (int n = 0; n < 2000; n++) begin
        pad_request item = new();
        item.req = pad_req_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
        item.gap = 0;
        driver.queue.push_back(item);
      end
      drain();
      wait_cycles(20);

      $display("pad engine: %0d requests taken, %0d pads returned", scoreboard.accepted,
               scoreboard.responses);
      log.report();
      if (log.total_errors() == 0) $display("PASS tb_pad_engine");
      else $error("FAIL tb_pad_engine: %0d errors", log.total_errors());
    endtask
  endclass

endpackage
