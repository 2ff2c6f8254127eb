// Control unit testbench classes
// verilator lint_off DECLFILENAME
// The package holds every class of the testbench, so class names never match the file name.
// Registers are read as whole words of which a test looks at a few bits, and class members are
// used through handles, which lint does not follow.
// verilator lint_off UNUSEDSIGNAL
package ctrl_tb_pkg;

  import bm_pkg::*;

  // Register map
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_EVENTS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_REFUSE_REASON = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_REGION_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_REGION_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_REGION_SIZE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_META_BASE_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_META_BASE_HI = 12'h034;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h424D_0100;

  localparam int unsigned EVENT_REFUSED = 0;
  localparam int unsigned EVENT_MODE_DONE = 3;
  localparam int unsigned EVENT_KEY_LOADED = 4;
  localparam logic [APB_DATA_W-1:0] EVENTS_ALL = 32'h1F;

  localparam logic [3:0] REASON_SIZE = 4'b0001;
  localparam logic [3:0] REASON_REGION = 4'b0010;
  localparam logic [3:0] REASON_META = 4'b0100;
  localparam logic [3:0] REASON_KEYS = 4'b1000;

  localparam int unsigned STATUS_KEYS_READY = 2;
  localparam int unsigned STATUS_CHANGING = 3;

  localparam int unsigned APB_TIMEOUT = 16;
  localparam int unsigned SETTLE_TIMEOUT = 300;
  localparam int unsigned KEY_TIMEOUT = 200;
  localparam int unsigned PAD_EXPAND_CYCLES = 11;
  localparam longint unsigned ADDR_SPACE = 64'd1 << AXI_ADDR_W;
  localparam longint unsigned META_ALIGN = 4096;

  typedef enum logic [3:0] {
    GROUP_RESET,
    GROUP_REGMAP,
    GROUP_KEYS,
    GROUP_ENABLE,
    GROUP_REFUSE,
    GROUP_LEAVE,
    GROUP_DERIVED,
    GROUP_IRQ,
    GROUP_RESET_MID,
    GROUP_RANDOM,
    NUM_GROUPS
  } check_group_e;

  class check_log;
    string names[NUM_GROUPS];
    int unsigned checks[NUM_GROUPS];
    int unsigned errors[NUM_GROUPS];

    function new();
      names[GROUP_RESET] = "reset values and quiet ports";
      names[GROUP_REGMAP] = "register map, PSTRB and PSLVERR";
      names[GROUP_KEYS] = "key intake";
      names[GROUP_ENABLE] = "enable and drain";
      names[GROUP_REFUSE] = "refused enables";
      names[GROUP_LEAVE] = "leaving protected mode";
      names[GROUP_DERIVED] = "derived addresses and depth";
      names[GROUP_IRQ] = "interrupt";
      names[GROUP_RESET_MID] = "reset in mid-operation";
      names[GROUP_RANDOM] = "random operations";
    endfunction

    function void check(check_group_e group, bit ok, string message);
      checks[group]++;
      if (!ok) begin
        errors[group]++;
        if (errors[group] <= 10) $error("[%s] %s", names[group], message);
      end
    endfunction

    function int unsigned total_errors();
      int unsigned sum = 0;
      foreach (errors[i]) sum += errors[i];
      return sum;
    endfunction

    function void report();
      for (int i = 0; i < NUM_GROUPS; i++) begin
        if (checks[i] == 0) $error("FAIL %s: no checks ran", names[i]);
        else if (errors[i] == 0) $display("PASS %s (%0d checks)", names[i], checks[i]);
        else $display("FAIL %s (%0d of %0d checks failed)", names[i], errors[i], checks[i]);
      end
    endfunction
  endclass

  // Region geometry from the specification's formulas
  function automatic longint unsigned region_bytes(int unsigned log2);
    return 64'd1 << log2;
  endfunction

  function automatic int unsigned tree_depth(int unsigned log2);
    return (log2 - 12 + 2) / 3;
  endfunction

  function automatic longint unsigned level_bytes(int unsigned log2, int unsigned level);
    return (region_bytes(log2) >> (12 + 3 * level)) * 64;
  endfunction

  function automatic longint unsigned meta_area_exact(int unsigned log2);
    longint unsigned bytes;
    bytes = region_bytes(log2) / 8 + region_bytes(log2) / 64;
    for (int unsigned level = 1; level < tree_depth(log2); level++) begin
      bytes += level_bytes(log2, level);
    end
    return bytes;
  endfunction

  function automatic longint unsigned meta_area_nominal(int unsigned log2);
    return region_bytes(log2) * 37 / 256;
  endfunction

  function automatic longint unsigned tree_base(int unsigned log2, longint unsigned meta_base,
                                                int unsigned level);
    longint unsigned base;
    base = meta_base + region_bytes(log2) / 8 + region_bytes(log2) / 64;
    for (int unsigned below = 1; below < level; below++) base += level_bytes(log2, below);
    return base;
  endfunction

  function automatic logic [3:0] expected_refusal(int unsigned log2, longint unsigned region_base,
                                                  longint unsigned meta_base, bit keys_ready);
    logic [3:0] reason;
    longint unsigned meta_end;
    reason = '0;
    if (log2 < REGION_LOG2_MIN || log2 > REGION_LOG2_MAX) begin
      reason |= REASON_SIZE;
    end else begin
      meta_end = meta_base + meta_area_exact(log2);
      if (region_base % region_bytes(log2) != 0) reason |= REASON_REGION;
      if (meta_end > ADDR_SPACE) reason |= REASON_META;
      if (meta_base < region_base + region_bytes(log2) && region_base < meta_end)
        reason |= REASON_META;
    end
    if (meta_base % META_ALIGN != 0) reason |= REASON_META;
    if (!keys_ready) reason |= REASON_KEYS;
    return reason;
  endfunction

  function automatic longint unsigned align_down(longint unsigned value, longint unsigned unit);
    return value - value % unit;
  endfunction

  // Configuration drawn for the random test
  typedef enum {
    CONFIG_GOOD,
    CONFIG_BAD_SIZE,
    CONFIG_BAD_REGION,
    CONFIG_BAD_META_ALIGN,
    CONFIG_OVERLAP,
    CONFIG_ANY
  } config_kind_e;

  class ctrl_config;
    rand config_kind_e kind;
    rand int unsigned  log2;
    longint unsigned   region_base;
    longint unsigned   meta_base;

    constraint kind_c {
      kind dist {
        CONFIG_GOOD := 6,
        CONFIG_BAD_SIZE := 1,
        CONFIG_BAD_REGION := 1,
        CONFIG_BAD_META_ALIGN := 1,
        CONFIG_OVERLAP := 1,
        CONFIG_ANY := 1
      };
    }
    constraint log2_c {
      kind == CONFIG_BAD_SIZE -> log2 inside {[0 : 25], [35 : 63]};
      kind != CONFIG_BAD_SIZE -> log2 inside {[REGION_LOG2_MIN : REGION_LOG2_MAX]};
    }

    function longint unsigned random_address();
      return {$urandom(), $urandom()} % ADDR_SPACE;
    endfunction

    // A 4 KiB aligned metadata base whose area fits below the top and misses the region
    function longint unsigned free_meta_base();
      longint unsigned candidate;
      longint unsigned area = meta_area_exact(log2);
      for (int attempt = 0; attempt < 1000; attempt++) begin
        candidate = align_down(random_address() % (ADDR_SPACE - area), META_ALIGN);
        if (candidate + area <= region_base || candidate >= region_base + region_bytes(log2))
          return candidate;
      end
      return 0;
    endfunction

    function void post_randomize();
      int unsigned size_log2 = (log2 < 26 || log2 > 34) ? 26 : log2;
      region_base = align_down(random_address(), region_bytes(size_log2));
      if (region_base == 0) region_base = region_bytes(size_log2);
      case (kind)
        CONFIG_BAD_REGION: begin
          region_base += 64'd1 << $urandom_range(size_log2 - 1, 0);
          meta_base = 0;
        end
        CONFIG_BAD_META_ALIGN: begin
          meta_base = free_meta_base() | (64'd1 << $urandom_range(11, 0));
        end
        CONFIG_OVERLAP: begin
          meta_base =
              align_down(region_base + random_address() % region_bytes(size_log2), META_ALIGN);
        end
        CONFIG_ANY: begin
          region_base = random_address();
          meta_base   = random_address();
        end
        default: begin
          meta_base = (kind == CONFIG_BAD_SIZE) ? align_down(random_address(), META_ALIGN) :
              free_meta_base();
        end
      endcase
    endfunction
  endclass

  // Mirror of the writable registers
  class reg_mirror;
    logic [AXI_ADDR_W-1:0] region_base;
    logic [AXI_ADDR_W-1:0] meta_base;
    logic [REGION_LOG2_W-1:0] region_log2;
    logic [4:0] irq_enable;
    bit bypass;
    bit fail_on_tamper;

    function new();
      reset();
    endfunction

    function void reset();
      region_base = '0;
      meta_base = '0;
      region_log2 = REGION_LOG2_W'(REGION_LOG2_MIN);
      irq_enable = '0;
      bypass = 1'b1;
      fail_on_tamper = 1'b0;
    endfunction

    function logic [APB_DATA_W-1:0] value(logic [APB_ADDR_W-1:0] addr);
      case (addr)
        REG_CTRL: return {30'd0, fail_on_tamper, bypass};
        REG_IRQ_ENABLE: return {27'd0, irq_enable};
        REG_REGION_BASE_LO: return region_base[31:0];
        REG_REGION_BASE_HI: return {24'd0, region_base[39:32]};
        REG_REGION_SIZE: return {26'd0, region_log2};
        REG_META_BASE_LO: return meta_base[31:0];
        REG_META_BASE_HI: return {24'd0, meta_base[39:32]};
        default: return '0;
      endcase
    endfunction

    function void write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                        logic [3:0] strobe);
      logic [APB_DATA_W-1:0] merged;
      merged = value(addr);
      for (int b = 0; b < 4; b++) if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
      case (addr)
        REG_CTRL: {fail_on_tamper, bypass} = merged[1:0];
        REG_IRQ_ENABLE: irq_enable = merged[4:0];
        REG_REGION_BASE_LO: region_base[31:0] = merged;
        REG_REGION_BASE_HI: region_base[39:32] = merged[7:0];
        REG_REGION_SIZE: region_log2 = merged[5:0];
        REG_META_BASE_LO: meta_base[31:0] = merged;
        REG_META_BASE_HI: meta_base[39:32] = merged[7:0];
        default: ;
      endcase
    endfunction
  endclass

  class ctrl_env;
    virtual ctrl_if vif;
    check_log log;
    reg_mirror mirror;

    // Port model state
    longint unsigned cycle;
    longint unsigned release_cycle;
    longint unsigned last_ack_cycle;
    longint unsigned keys_ready_cycle;
    longint unsigned protect_fall_cycle;
    int unsigned ack_count;
    int unsigned load_count;
    int unsigned zeroize_count;
    int unsigned flush_count;
    aes_key_t loaded_enc;
    aes_key_t loaded_mac;
    bit drop_key_valid;
    bit previous_rst_n;
    bit previous_protect;
    bit check_keys_cleared;
    int unsigned pad_countdown;
    int unsigned mac_countdown;
    int unsigned trk_countdown;
    int unsigned eng_countdown;
    int unsigned handshake_due[2];
    bit handshake_in_flight;
    bit trk_hold;
    bit mac_hold;
    bit eng_hold;
    int unsigned trk_load_percent;
    int unsigned trk_lag_percent;
    int unsigned trk_max_length;
    int unsigned eng_load_percent;
    check_group_e group;

    // Test expectations
    bit expect_keys_ready;
    aes_key_t offered_enc;
    aes_key_t offered_mac;
    longint unsigned keys_ready_at_ack;
    int unsigned base_sizes[$] = '{26, 30, 34};

    function new(virtual ctrl_if bus);
      vif = bus;
      log = new();
      mirror = new();
      trk_load_percent = 20;
      trk_lag_percent = 50;
      trk_max_length = 40;
      eng_load_percent = 20;
      group = GROUP_RESET;
    endfunction

    function void drive_defaults();
      vif.rst_n = 1'b0;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
      vif.key_valid = 1'b0;
      vif.key_enc = '0;
      vif.key_mac = '0;
      vif.fail = 1'b0;
      vif.trk_idle = 1'b1;
      vif.eng_idle = 1'b1;
      vif.pad_key_ready = 1'b0;
      vif.mac_key_ready = 1'b0;
    endfunction

    // Tracker, engine and key-manager stand-ins. Inputs change on the falling edge and the
    // outputs are read a little later, so the values read are those the next rising edge acts on.
    task automatic port_model();
      forever begin
        @(negedge vif.clk);
        cycle++;

        // Key manager drops valid after the cycle with ack
        if (drop_key_valid) begin
          vif.key_valid  = 1'b0;
          drop_key_valid = 1'b0;
        end

        if (!vif.rst_n) begin
          pad_countdown = 0;
          mac_countdown = 0;
          trk_countdown = 0;
          eng_countdown = 0;
          handshake_due = '{0, 0};
          vif.pad_key_ready = 1'b0;
          vif.mac_key_ready = 1'b0;
          vif.trk_idle = 1'b1;
          vif.eng_idle = 1'b1;
        end else begin
          // Tracker: a handshake shows as busy from the next cycle, or one later where idle
          // is registered
          if (trk_countdown > 0) trk_countdown--;
          if (handshake_due[0] > trk_countdown) trk_countdown = handshake_due[0];
          handshake_due[0] = handshake_due[1];
          handshake_due[1] = 0;
          if (vif.accept && $urandom_range(99) < trk_load_percent) begin
            bit lag = $urandom_range(99) < trk_lag_percent;
            int unsigned length = $urandom_range(trk_max_length, 1);
            if (length > handshake_due[lag]) handshake_due[lag] = length;
          end
          vif.trk_idle = trk_countdown == 0 && !trk_hold;

          // Engine traffic only while protected and upstream work is around
          if (eng_countdown > 0) eng_countdown--;
          if (vif.cfg.protect && (vif.accept || !vif.trk_idle) && $urandom_range(
                  99
              ) < eng_load_percent) begin
            int unsigned length = $urandom_range(60, 1);
            if (length > eng_countdown) eng_countdown = length;
          end
          vif.eng_idle = eng_countdown == 0 && !eng_hold;

          // Key expansion in the pad and MAC engines
          if (pad_countdown > 0) begin
            pad_countdown--;
            if (pad_countdown == 0) vif.pad_key_ready = 1'b1;
          end
          if (mac_countdown > 0) begin
            mac_countdown--;
            if (mac_countdown == 0) vif.mac_key_ready = 1'b1;
          end
          if (vif.pad_key_ready && vif.mac_key_ready && keys_ready_cycle == 0)
            keys_ready_cycle = cycle;
        end

        #1;
        sample_outputs();
      end
    endtask

    function void sample_outputs();
      // Ports stay quiet in reset and in the cycle it is released
      if (!vif.rst_n || !previous_rst_n) begin
        log.check(vif.rst_n ? GROUP_RESET_MID : GROUP_RESET,
                  !vif.pready && !vif.key_ack && !vif.accept && !vif.pad_key_load &&
                  !vif.mac_key_load && !vif.flush && !vif.zeroize,
                  $sformatf("port active in reset or its release cycle (cycle %0d)", cycle));
        if (vif.rst_n) release_cycle = cycle;
      end
      previous_rst_n = vif.rst_n;

      if (check_keys_cleared) begin
        log.check(GROUP_LEAVE, vif.pad_key == '0 && vif.mac_key == '0,
                  "keys not cleared after zeroize");
        check_keys_cleared = 1'b0;
      end

      if (vif.key_ack) begin
        ack_count++;
        last_ack_cycle = cycle;
        keys_ready_at_ack = keys_ready_cycle;
        log.check(GROUP_KEYS, vif.key_valid, "ack without valid");
        log.check(GROUP_KEYS, !vif.cfg.protect, "ack in protected mode");
        drop_key_valid = 1'b1;
      end

      if (vif.pad_key_load || vif.mac_key_load) begin
        log.check(GROUP_KEYS, vif.pad_key_load && vif.mac_key_load,
                  "pad and MAC key loads not together");
        log.check(GROUP_KEYS, vif.key_ack, "key load without ack");
        load_count++;
        loaded_enc = vif.pad_key;
        loaded_mac = vif.mac_key;
        pad_countdown = PAD_EXPAND_CYCLES;
        mac_countdown = mac_hold ? 0 : $urandom_range(40, 12);
        keys_ready_cycle = 0;
        vif.pad_key_ready = 1'b0;
        vif.mac_key_ready = 1'b0;
      end

      if (vif.flush || vif.zeroize) begin
        log.check(GROUP_LEAVE, vif.flush && vif.zeroize, "flush and zeroize not together");
        log.check(GROUP_LEAVE,
                  vif.trk_idle && vif.eng_idle && !vif.accept && trk_countdown == 0 &&
                  handshake_due[0] == 0 && handshake_due[1] == 0,
                  "flush while not idle or while accepting");
        log.check(GROUP_LEAVE, vif.cfg.protect, "flush outside protected mode");
        flush_count++;
        zeroize_count++;
        pad_countdown = 0;
        mac_countdown = 0;
        vif.pad_key_ready = 1'b0;
        vif.mac_key_ready = 1'b0;
        check_keys_cleared = 1'b1;
      end

      if (previous_protect && !vif.cfg.protect && vif.rst_n) protect_fall_cycle = cycle;
      if (previous_protect != vif.cfg.protect && vif.rst_n) begin
        log.check(vif.cfg.protect ? GROUP_ENABLE : GROUP_LEAVE, !handshake_in_flight,
                  "mode changed with an upstream request in flight");
      end
      previous_protect = vif.cfg.protect;
      handshake_in_flight = trk_countdown != 0 || handshake_due[0] != 0 || handshake_due[1] != 0;
    endfunction

    task automatic wait_cycles(int unsigned count);
      repeat (count) @(negedge vif.clk);
    endtask

    task automatic apply_reset(int unsigned cycles);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      mirror.reset();
      expect_keys_ready = 1'b0;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      @(negedge vif.clk);
    endtask

    // APB transfer: setup, access, then access held until PREADY
    task automatic apb(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                       logic [3:0] strobe, output logic [APB_DATA_W-1:0] rdata, output bit error,
                       output bit done);
      @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : $urandom();
      vif.pstrb = write ? strobe : 4'b0000;
      vif.pprot = 3'($urandom());
      @(negedge vif.clk);
      vif.penable = 1'b1;
      done = 1'b0;
      rdata = '0;
      error = 1'b0;
      for (int unsigned waited = 0; waited < APB_TIMEOUT && vif.rst_n; waited++) begin
        @(negedge vif.clk);
        if (vif.pready) begin
          rdata = vif.prdata;
          error = vif.pslverr;
          done  = 1'b1;
          break;
        end
      end
      @(negedge vif.clk);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
    endtask

    task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                            output bit error);
      bit done;
      apb(1'b0, addr, '0, 4'b0000, data, error, done);
      log.check(group, done, $sformatf("read of 0x%03h got no PREADY", addr));
    endtask

    task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                             logic [3:0] strobe, output bit error);
      logic [APB_DATA_W-1:0] unused;
      bit done;
      apb(1'b1, addr, data, strobe, unused, error, done);
      log.check(group, done, $sformatf("write of 0x%03h got no PREADY", addr));
    endtask

    task automatic expect_read(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] expected,
                               string what);
      logic [APB_DATA_W-1:0] data;
      bit error;
      reg_read(addr, data, error);
      log.check(
          group, !error && data == expected, $sformatf(
          "%s: read 0x%03h gave 0x%08h err %0b, expected 0x%08h", what, addr, data, error, expected
          ));
    endtask

    task automatic expect_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                                logic [3:0] strobe, bit expect_error, string what);
      bit error;
      reg_write(addr, data, strobe, error);
      log.check(group, error == expect_error, $sformatf(
                "%s: write 0x%03h gave PSLVERR %0b, expected %0b", what, addr, error, expect_error
                ));
      if (!error) mirror.write(addr, data, strobe);
    endtask

    task automatic read_error(logic [APB_ADDR_W-1:0] addr, output bit error);
      logic [APB_DATA_W-1:0] data;
      reg_read(addr, data, error);
    endtask

    task automatic read_ok(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
      bit error;
      reg_read(addr, data, error);
      log.check(group, !error, $sformatf("read of 0x%03h answered PSLVERR", addr));
    endtask

    task automatic read_status(output logic [APB_DATA_W-1:0] status);
      read_ok(REG_STATUS, status);
    endtask

    task automatic expect_mirror(string what);
      logic [APB_ADDR_W-1:0] regs[$] = '{
          REG_CTRL,
          REG_IRQ_ENABLE,
          REG_REGION_BASE_LO,
          REG_REGION_BASE_HI,
          REG_REGION_SIZE,
          REG_META_BASE_LO,
          REG_META_BASE_HI
      };
      foreach (regs[i]) expect_read(regs[i], mirror.value(regs[i]), what);
    endtask

    task automatic wait_settled(output logic [APB_DATA_W-1:0] status);
      int unsigned polls = 0;
      do begin
        read_status(status);
        polls++;
      end while (status[STATUS_CHANGING] && polls < SETTLE_TIMEOUT);
      log.check(group, !status[STATUS_CHANGING], "mode change never settled");
    endtask

    task automatic configure(int unsigned log2, longint unsigned region_base,
                             longint unsigned meta_base);
      log.check(group, region_base < ADDR_SPACE && meta_base < ADDR_SPACE,
                "configuration beyond the address space");
      expect_write(REG_REGION_BASE_LO, region_base[31:0], 4'hF, 1'b0, "configure");
      expect_write(REG_REGION_BASE_HI, 32'(region_base[39:32]), 4'hF, 1'b0, "configure");
      expect_write(REG_REGION_SIZE, 32'(log2), 4'hF, 1'b0, "configure");
      expect_write(REG_META_BASE_LO, meta_base[31:0], 4'hF, 1'b0, "configure");
      expect_write(REG_META_BASE_HI, 32'(meta_base[39:32]), 4'hF, 1'b0, "configure");
    endtask

    task automatic offer_keys();
      while (vif.key_valid || drop_key_valid) @(negedge vif.clk);
      offered_enc = {$urandom(), $urandom(), $urandom(), $urandom()};
      offered_mac = {$urandom(), $urandom(), $urandom(), $urandom()};
      @(negedge vif.clk);
      vif.key_enc   = offered_enc;
      vif.key_mac   = offered_mac;
      vif.key_valid = 1'b1;
    endtask

    task automatic wait_ack(int unsigned limit, int unsigned acks_before, output bit acked);
      acked = 1'b0;
      for (int unsigned waited = 0; waited < limit; waited++) begin
        if (ack_count != acks_before) begin
          acked = 1'b1;
          break;
        end
        @(negedge vif.clk);
      end
      if (ack_count != acks_before) acked = 1'b1;
    endtask

    task automatic load_keys();
      logic [APB_DATA_W-1:0] status;
      int unsigned acks_before = ack_count;
      int unsigned polls = 0;
      bit acked;
      offer_keys();
      wait_ack(KEY_TIMEOUT, acks_before, acked);
      log.check(group, acked && ack_count == acks_before + 1, "key offer not acknowledged once");
      log.check(group, loaded_enc == offered_enc && loaded_mac == offered_mac,
                "engines got other keys");
      do begin
        read_status(status);
        polls++;
      end while (!status[STATUS_KEYS_READY] && polls < KEY_TIMEOUT);
      log.check(group, status[STATUS_KEYS_READY], "KEYS_READY never set");
      log.check(group, vif.pad_key_ready && vif.mac_key_ready,
                "KEYS_READY before both engines were ready");
      expect_keys_ready = 1'b1;
    endtask

    // Enable attempt; returns the mode reached and the refusal reason
    task automatic request_enable(output bit entered, output logic [3:0] reason);
      logic [APB_DATA_W-1:0] status;
      logic [APB_DATA_W-1:0] data;
      expect_write(REG_CTRL, {30'd0, mirror.fail_on_tamper, 1'b0}, 4'h1, 1'b0, "enable");
      wait_settled(status);
      entered = status[1:0] == 2'd1;
      read_ok(REG_REFUSE_REASON, data);
      reason = data[3:0];
      log.check(group, data[31:4] == '0 && status[31:5] == '0, "reserved bits set");
      if (!entered) mirror.bypass = 1'b1;
    endtask

    task automatic request_disable();
      logic [APB_DATA_W-1:0] status;
      int unsigned flushes_before = flush_count;
      expect_write(REG_CTRL, {30'd0, mirror.fail_on_tamper, 1'b1}, 4'h1, 1'b0, "disable");
      wait_settled(status);
      log.check(group, status[1:0] == 2'd0, "mode not bypass after disable");
      log.check(group, !status[STATUS_KEYS_READY], "KEYS_READY still set after disable");
      log.check(group, flush_count == flushes_before + 1, "not exactly one flush on disable");
      expect_keys_ready = 1'b0;
    endtask

    task automatic check_refusal(logic [3:0] expected, string what);
      bit entered;
      logic [3:0] reason;
      logic [APB_DATA_W-1:0] events;
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
      request_enable(entered, reason);
      if (expected == '0) begin
        log.check(group, entered && reason == '0, $sformatf(
                  "%s: good configuration refused, reason 0x%0h", what, reason));
      end else begin
        log.check(group, !entered && reason == expected, $sformatf(
                  "%s: reason 0x%0h, expected 0x%0h, entered %0b", what, reason, expected, entered
                  ));
        read_ok(REG_EVENTS, events);
        log.check(group, events[EVENT_REFUSED] && !events[EVENT_MODE_DONE], $sformatf(
                  "%s: EVENTS 0x%02h after refusal", what, events));
        expect_read(REG_CTRL, {30'd0, mirror.fail_on_tamper, 1'b1}, "BYPASS after refusal");
        log.check(group, vif.accept && !vif.cfg.protect, "accept low after refusal");
      end
    endtask

    task automatic check_reset_values(check_group_e check_group);
      check_group_e saved = group;
      group = check_group;
      expect_read(REG_ID, ID_VALUE, "reset value");
      expect_read(REG_CTRL, 32'h1, "reset value");
      expect_read(REG_STATUS, 32'h0, "reset value");
      expect_read(REG_EVENTS, 32'h0, "reset value");
      expect_read(REG_IRQ_ENABLE, 32'h0, "reset value");
      expect_read(REG_REFUSE_REASON, 32'h0, "reset value");
      expect_read(REG_REGION_BASE_LO, 32'h0, "reset value");
      expect_read(REG_REGION_BASE_HI, 32'h0, "reset value");
      expect_read(REG_REGION_SIZE, 32'd26, "reset value");
      expect_read(REG_META_BASE_LO, 32'h0, "reset value");
      expect_read(REG_META_BASE_HI, 32'h0, "reset value");
      log.check(group, vif.accept && !vif.cfg.protect && !vif.irq, "ports after reset");
      log.check(group, vif.pad_key == '0 && vif.mac_key == '0, "keys not zero after reset");
      group = saved;
    endtask

    // A valid configuration with the metadata placed away from the region
    task automatic good_config(int unsigned log2);
      ctrl_config config_item = new();
      config_item.kind = CONFIG_GOOD;
      config_item.log2 = log2;
      config_item.post_randomize();
      configure(log2, config_item.region_base, config_item.meta_base);
    endtask

    task automatic test_reset_values();
      group = GROUP_RESET;
      check_reset_values(GROUP_RESET);
    endtask

    task automatic test_register_map();
      logic [APB_ADDR_W-1:0] writable[$] = '{
          REG_CTRL,
          REG_IRQ_ENABLE,
          REG_REGION_BASE_LO,
          REG_REGION_BASE_HI,
          REG_REGION_SIZE,
          REG_META_BASE_LO,
          REG_META_BASE_HI
      };
      logic [APB_ADDR_W-1:0] unmapped[$] = '{
          12'h018,
          12'h01C,
          12'h02C,
          12'h038,
          12'h03C,
          12'h040,
          12'h044,
          12'h048,
          12'h04C,
          12'h050,
          12'h054,
          12'h058,
          12'h05C,
          12'h060,
          12'hFFC,
          12'h001,
          12'h006,
          12'h023
      };
      bit error;
      group = GROUP_REGMAP;

      // Random RW traffic with random strobes
      for (int n = 0; n < 120; n++) begin
        logic [APB_ADDR_W-1:0] addr = writable[$urandom_range(writable.size()-1)];
        logic [APB_DATA_W-1:0] value = $urandom();
        logic [3:0] strobe = 4'($urandom());
        if (addr == REG_CTRL) value[0] = 1'b1;
        expect_write(addr, value, strobe, 1'b0, "RW register");
        if (n % 8 == 7) expect_mirror("after random writes");
      end
      expect_mirror("after random writes");

      // Unmapped offsets, read and write
      for (int n = 0; n < 40; n++) unmapped.push_back(APB_ADDR_W'($urandom_range(1023, 24) << 2));
      foreach (unmapped[i]) begin
        if (unmapped[i] inside {REG_ID, REG_CTRL, REG_STATUS, REG_EVENTS, REG_IRQ_ENABLE,
                                REG_REFUSE_REASON, REG_REGION_BASE_LO, REG_REGION_BASE_HI,
                                REG_REGION_SIZE, REG_META_BASE_LO, REG_META_BASE_HI})
          continue;
        read_error(unmapped[i], error);
        log.check(group, error, $sformatf("read of unmapped 0x%03h without PSLVERR", unmapped[i]));
        reg_write(unmapped[i], $urandom(), 4'hF, error);
        log.check(group, error, $sformatf("write of unmapped 0x%03h without PSLVERR", unmapped[i]));
      end
      expect_mirror("after unmapped writes");

      // Read-only registers
      expect_write(REG_ID, 32'hFFFF_FFFF, 4'hF, 1'b1, "ID write");
      expect_write(REG_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b1, "STATUS write");
      expect_write(REG_REFUSE_REASON, 32'hFFFF_FFFF, 4'hF, 1'b1, "REFUSE_REASON write");
      expect_read(REG_ID, ID_VALUE, "ID after write");
      expect_read(REG_STATUS, 32'h0, "STATUS after write");
      expect_read(REG_REFUSE_REASON, 32'h0, "REFUSE_REASON after write");

      // A CTRL write with BYPASS outside the strobes does not enable
      expect_write(REG_CTRL, 32'h0000_0002, 4'b0010, 1'b0, "CTRL without byte 0");
      expect_write(REG_CTRL, 32'h0000_0000, 4'b0010, 1'b0, "CTRL without byte 0");
      expect_read(REG_STATUS, 32'h0, "STATUS after CTRL without byte 0");
      expect_mirror("after CTRL writes");
    endtask

    task automatic test_keys();
      logic [APB_DATA_W-1:0] status;
      logic [APB_DATA_W-1:0] events;
      int unsigned acks_before;
      bit acked;
      group = GROUP_KEYS;

      read_status(status);
      log.check(group, !status[STATUS_KEYS_READY], "KEYS_READY without a load");

      // First load, then KEYS_READY only once both engines are ready
      acks_before = ack_count;
      offer_keys();
      wait_ack(20, acks_before, acked);
      log.check(group, acked, "key offer in bypass not acknowledged");
      read_status(status);
      log.check(group, !status[STATUS_KEYS_READY], "KEYS_READY during expansion");
      wait_cycles(60);
      log.check(group, ack_count == acks_before + 1, "more than one ack for one load");
      log.check(group, loaded_enc == offered_enc && loaded_mac == offered_mac,
                "engines got other keys");
      read_status(status);
      log.check(group, status[STATUS_KEYS_READY], "KEYS_READY not set after expansion");
      read_ok(REG_EVENTS, events);
      log.check(group, events[EVENT_KEY_LOADED], "KEY_LOADED not raised");
      expect_write(REG_EVENTS, 32'h1 << EVENT_KEY_LOADED, 4'h1, 1'b0, "clear KEY_LOADED");
      expect_read(REG_EVENTS, 32'h0, "EVENTS after clear");

      // A second offer during expansion waits until the first keys are ready
      acks_before = ack_count;
      offer_keys();
      wait_ack(20, acks_before, acked);
      log.check(group, acked, "reload in bypass not acknowledged");
      acks_before = ack_count;
      offer_keys();
      wait_ack(KEY_TIMEOUT, acks_before, acked);
      log.check(group, acked && keys_ready_at_ack != 0 && last_ack_cycle > keys_ready_at_ack,
                "offer acknowledged while keys were expanding");
      load_keys();

      // KEY_LOADED raised in the cycle a W1C of the same bit is written stays set
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
      mac_hold = 1'b1;
      acks_before = ack_count;
      offer_keys();
      wait_ack(20, acks_before, acked);
      wait_cycles(20);
      log.check(group, vif.pad_key_ready && !vif.mac_key_ready, "MAC key ready not held back");
      fork
        expect_write(REG_EVENTS, 32'h1 << EVENT_KEY_LOADED, 4'hF, 1'b0, "W1C racing KEY_LOADED");
        begin
          @(negedge vif.clk);
          @(negedge vif.clk);
          vif.mac_key_ready = 1'b1;
        end
      join
      mac_hold = 1'b0;
      read_ok(REG_EVENTS, events);
      log.check(group, events[EVENT_KEY_LOADED], "KEY_LOADED lost to a W1C in the same cycle");
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
      expect_keys_ready = 1'b1;
    endtask

    task automatic test_enable();
      logic [APB_DATA_W-1:0] status;
      logic [APB_DATA_W-1:0] events;
      group = GROUP_ENABLE;
      configure(30, 64'd3 << 30, 64'h10_0000_0000);
      if (!expect_keys_ready) load_keys();
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");

      // Drain held by a busy tracker
      trk_hold = 1'b1;
      expect_write(REG_CTRL, 32'h0, 4'hF, 1'b0, "enable");
      read_status(status);
      log.check(group, status[STATUS_CHANGING] && status[1:0] == 2'd0, $sformatf(
                "STATUS 0x%02h while draining", status));
      expect_read(REG_CTRL, 32'h0, "CTRL while draining");
      for (int n = 0; n < 40; n++) begin
        @(negedge vif.clk);
        log.check(group, !vif.accept && !vif.cfg.protect, "accept or protect during drain");
      end

      // Everything but EVENTS and IRQ_ENABLE is locked during the change
      expect_write(REG_REGION_BASE_LO, 32'h0, 4'hF, 1'b1, "config write while draining");
      expect_write(REG_REGION_SIZE, 32'd27, 4'hF, 1'b1, "config write while draining");
      expect_write(REG_CTRL, 32'h1, 4'hF, 1'b1, "CTRL write while draining");
      expect_write(REG_IRQ_ENABLE, 32'h0, 4'hF, 1'b0, "IRQ_ENABLE write while draining");
      trk_hold = 1'b0;
      wait_settled(status);
      log.check(group, status[1:0] == 2'd1 && status[STATUS_KEYS_READY], $sformatf(
                "STATUS 0x%02h after enable", status));
      log.check(group, vif.accept && vif.cfg.protect, "accept or protect low after enable");
      read_ok(REG_EVENTS, events);
      log.check(group, events[EVENT_MODE_DONE] && !events[EVENT_REFUSED], "MODE_DONE not raised");
      expect_read(REG_REFUSE_REASON, 32'h0, "REFUSE_REASON after enable");
      mirror.bypass = 1'b0;

      // Configuration is locked while protected; CTRL and IRQ_ENABLE are not
      expect_write(REG_REGION_BASE_LO, 32'h4000_0000, 4'hF, 1'b1, "config write while protected");
      expect_write(REG_REGION_BASE_HI, 32'h1, 4'hF, 1'b1, "config write while protected");
      expect_write(REG_REGION_SIZE, 32'd26, 4'hF, 1'b1, "config write while protected");
      expect_write(REG_META_BASE_LO, 32'h1000, 4'hF, 1'b1, "config write while protected");
      expect_write(REG_META_BASE_HI, 32'h2, 4'hF, 1'b1, "config write while protected");
      expect_write(REG_CTRL, 32'h2, 4'hF, 1'b0, "FAIL_ON_TAMPER while protected");
      expect_write(REG_IRQ_ENABLE, 32'h0, 4'hF, 1'b0, "IRQ_ENABLE while protected");
      expect_mirror("while protected");
      read_status(status);
      log.check(group, status[1:0] == 2'd1, "still protected");
    endtask

    task automatic test_leave();
      logic [APB_DATA_W-1:0] status;
      logic [APB_DATA_W-1:0] events;
      int unsigned flushes_before;
      int unsigned acks_before;
      bit acked;
      bit entered;
      logic [3:0] reason;
      group = GROUP_LEAVE;

      // Leave while the engine still has traffic out
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
      flushes_before = flush_count;
      eng_hold = 1'b1;
      expect_write(REG_CTRL, 32'h3, 4'hF, 1'b0, "disable");
      for (int n = 0; n < 40; n++) begin
        @(negedge vif.clk);
        log.check(group, !vif.accept && vif.cfg.protect,
                  "accept high or protect low while draining");
      end
      read_status(status);
      log.check(group, status[STATUS_CHANGING] && status[1:0] == 2'd1, $sformatf(
                "STATUS 0x%02h while leaving", status));
      log.check(group, flush_count == flushes_before, "flush before the engine was idle");
      eng_hold = 1'b0;
      wait_settled(status);
      log.check(group, status[1:0] == 2'd0 && !status[STATUS_KEYS_READY], $sformatf(
                "STATUS 0x%02h after leaving", status));
      log.check(group, flush_count == flushes_before + 1, "not exactly one flush");
      log.check(group, vif.pad_key == '0 && vif.mac_key == '0, "keys kept after leaving");
      log.check(group, vif.accept && !vif.cfg.protect, "not accepting after leaving");
      read_ok(REG_EVENTS, events);
      log.check(group, events[EVENT_MODE_DONE], "MODE_DONE not raised on leaving");
      mirror.bypass = 1'b1;
      expect_keys_ready = 1'b0;

      // The old keys are gone: a new enable needs a new load
      group = GROUP_REFUSE;
      check_refusal(REASON_KEYS, "enable after leaving without a load");
      group = GROUP_LEAVE;

      // A key offered while protected is only taken once bypass is back
      load_keys();
      request_enable(entered, reason);
      log.check(group, entered && reason == '0, "enable with fresh keys refused");
      mirror.bypass = 1'b0;
      acks_before   = ack_count;
      offer_keys();
      wait_ack(60, acks_before, acked);
      log.check(group, !acked, "key acknowledged while protected");
      request_disable();
      wait_ack(20, acks_before, acked);
      log.check(group, acked && last_ack_cycle > protect_fall_cycle,
                "held offer not acknowledged after leaving, or acknowledged before");
      mirror.bypass = 1'b1;
      wait_cycles(60);
      read_status(status);
      log.check(group, status[STATUS_KEYS_READY], "held offer did not load");
      expect_keys_ready = 1'b1;

      // Lone short requests whose idle flag lags a cycle, right as accept drops
      trk_load_percent = 30;
      trk_lag_percent = 100;
      trk_max_length = 1;
      eng_load_percent = 0;
      for (int n = 0; n < 12; n++) begin
        if (!expect_keys_ready) load_keys();
        request_enable(entered, reason);
        log.check(group, entered && reason == '0, "enable with short requests refused");
        mirror.bypass = 1'b0;
        request_disable();
        mirror.bypass = 1'b1;
      end
      trk_load_percent = 20;
      trk_lag_percent  = 50;
      trk_max_length   = 40;
      eng_load_percent = 20;
    endtask

    task automatic test_refusals();
      longint unsigned base;
      longint unsigned area;
      group = GROUP_REFUSE;
      if (!expect_keys_ready) load_keys();

      // Size out of range
      configure(25, 64'd1 << 30, 64'h20_0000_0000);
      check_refusal(REASON_SIZE, "size 25");
      configure(35, 64'd1 << 35, 64'h1000);
      check_refusal(REASON_SIZE, "size 35");
      configure(0, 0, 64'h1000);
      check_refusal(REASON_SIZE, "size 0");
      configure(63, 64'd1 << 34, 64'h1000);
      check_refusal(REASON_SIZE, "size 63");

      // Region base not aligned to the size
      configure(28, (64'd3 << 28) + (64'd1 << 20), 64'h20_0000_0000);
      check_refusal(REASON_REGION, "region base off by 1 MiB");
      configure(26, (64'd5 << 26) + 64, 64'h20_0000_0000);
      check_refusal(REASON_REGION, "region base off by 64 B");
      configure(34, 64'd1 << 33, 64'h0);
      check_refusal(REASON_REGION, "16 GiB region at 8 GiB");

      // Metadata base not 4 KiB aligned
      configure(30, 64'd1 << 30, 64'h20_0000_0800);
      check_refusal(REASON_META, "metadata base bit 11");
      configure(30, 64'd1 << 30, 64'h20_0000_0001);
      check_refusal(REASON_META, "metadata base bit 0");

      // Metadata overlapping the region or running past the top
      configure(30, 64'd1 << 30, (64'd1 << 30) + 64'h10_0000);
      check_refusal(REASON_META, "metadata inside the region");
      configure(30, 64'd1 << 30, (64'd1 << 30) - 64'h1000);
      check_refusal(REASON_META, "metadata ending inside the region");
      configure(34, 64'd1 << 34, (64'd1 << 34) - (64'd1 << 30));
      check_refusal(REASON_META, "metadata running into a 16 GiB region");
      configure(30, 64'd1 << 30, ADDR_SPACE - 64'h1000);
      check_refusal(REASON_META, "metadata past the top");

      // Area edges, computed from the exact level sizes
      foreach (base_sizes[i]) begin
        int unsigned log2 = base_sizes[i];
        base = 64'd4 << log2;
        area = meta_area_exact(log2);
        configure(log2, base, align_down(base - area, META_ALIGN) + META_ALIGN);
        check_refusal(REASON_META, $sformatf("2^%0d: metadata one page too high", log2));
        configure(log2, base, align_down(base - area, META_ALIGN));
        check_refusal(4'b0000, $sformatf("2^%0d: metadata just below the region", log2));
        leave_and_reload();
        configure(log2, base, base + region_bytes(log2));
        check_refusal(4'b0000, $sformatf("2^%0d: metadata just above the region", log2));
        leave_and_reload();
        configure(log2, base, ADDR_SPACE - align_down(area, META_ALIGN) - META_ALIGN);
        check_refusal(4'b0000, $sformatf("2^%0d: metadata at the top", log2));
        leave_and_reload();
      end

      // Several reasons at once, and keys missing
      configure(40, 64'd1 << 30, 64'h20_0000_0010);
      check_refusal(REASON_SIZE | REASON_META, "size and metadata alignment");
      apply_reset(3);
      group = GROUP_REFUSE;
      good_config(27);
      check_refusal(REASON_KEYS, "no keys since reset");
      configure(29, 64'd3 << 28, 64'h20_0000_0010);
      check_refusal(REASON_REGION | REASON_META | REASON_KEYS, "three reasons");

      // Enable right behind a key ack, while the keys are still expanding
      good_config(31);
      begin
        bit acked;
        bit entered;
        logic [3:0] reason;
        int unsigned acks_before = ack_count;
        offer_keys();
        wait_ack(20, acks_before, acked);
        request_enable(entered, reason);
        log.check(group, acked && !entered && reason == REASON_KEYS, $sformatf(
                  "keys still expanding: entered %0b, reason 0x%0h", entered, reason));
        wait_cycles(60);
        expect_keys_ready = 1'b1;
      end
      check_refusal(4'b0000, "same configuration once keys are ready");
      leave_and_reload();
    endtask

    // From protected mode (if entered) back to bypass with fresh keys
    task automatic leave_and_reload();
      if (vif.cfg.protect) begin
        request_disable();
        mirror.bypass = 1'b1;
      end
      if (!expect_keys_ready) load_keys();
    endtask

    task automatic check_derived(int unsigned log2, longint unsigned meta_base);
      cfg_t cfg = vif.cfg;
      int unsigned depth = tree_depth(log2);
      log.check(group,
                cfg.protect && !cfg.fail && cfg.region_log2 == REGION_LOG2_W'(log2) &&
                cfg.meta_base == meta_base[AXI_ADDR_W-1:0] &&
                cfg.region_base == mirror.region_base,
                "configuration fields");
      log.check(group, cfg.tree_depth == TREE_LEVEL_W'(depth), $sformatf(
                "2^%0d: depth %0d, expected %0d", log2, cfg.tree_depth, depth));
      log.check(
          group, cfg.mac_base_line == line_addr_t'(meta_base >> 6), $sformatf(
          "2^%0d: MAC base line 0x%0h, expected 0x%0h", log2, cfg.mac_base_line, meta_base >> 6));
      log.check(group, cfg.ctr_base_line == line_addr_t'((meta_base + region_bytes(log2) / 8) >> 6),
                $sformatf("2^%0d: counter base line 0x%0h", log2, cfg.ctr_base_line));
      for (int unsigned level = 1; level < depth; level++) begin
        longint unsigned expected = tree_base(log2, meta_base, level) >> 6;
        log.check(group, cfg.tree_base_line[level] == line_addr_t'(expected), $sformatf(
                  "2^%0d: level %0d base line 0x%0h, expected 0x%0h",
                  log2,
                  level,
                  cfg.tree_base_line[level],
                  expected
                  ));
      end
      log.check(group, tree_base(log2, meta_base, depth) - meta_base == meta_area_exact(log2),
                "level sizes do not add up to the metadata area");
    endtask

    task automatic test_derived();
      ctrl_config config_item = new();
      bit entered;
      logic [3:0] reason;
      group = GROUP_DERIVED;
      trk_load_percent = 40;
      for (int unsigned log2 = REGION_LOG2_MIN; log2 <= REGION_LOG2_MAX; log2++) begin
        for (int round = 0; round < 2; round++) begin
          config_item.kind = CONFIG_GOOD;
          config_item.log2 = log2;
          config_item.post_randomize();
          if (!expect_keys_ready) load_keys();
          configure(log2, config_item.region_base, config_item.meta_base);
          request_enable(entered, reason);
          log.check(group, entered, $sformatf(
                    "2^%0d: good configuration refused (0x%0h)", log2, reason));
          if (entered) check_derived(log2, config_item.meta_base);
          if (round == 0) begin
            $display(
                "note: 2^%0d region, depth %0d, metadata S*37/256 = %0d B, levels sum to %0d B",
                log2, tree_depth(log2), meta_area_nominal(log2), meta_area_exact(log2));
          end
          leave_and_reload();
        end
      end
      trk_load_percent = 20;
    endtask

    task automatic test_irq();
      logic [APB_DATA_W-1:0] events;
      bit entered;
      logic [3:0] reason;
      group = GROUP_IRQ;
      expect_write(REG_IRQ_ENABLE, 32'h0, 4'hF, 1'b0, "mask all");
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
      @(negedge vif.clk);
      log.check(group, !vif.irq, "irq with nothing pending");

      // Masked event, then enabled
      configure(40, 64'd1 << 30, 64'h20_0000_0000);
      request_enable(entered, reason);
      log.check(group, !entered && reason[0], "size 40 not refused");
      @(negedge vif.clk);
      log.check(group, !vif.irq, "irq from a masked event");
      expect_write(REG_IRQ_ENABLE, 32'h1 << EVENT_REFUSED, 4'hF, 1'b0, "enable REFUSED");
      @(negedge vif.clk);
      log.check(group, vif.irq, "no irq for an enabled pending event");

      // W1C without the strobe, then with it
      expect_write(REG_EVENTS, EVENTS_ALL, 4'h0, 1'b0, "W1C without strobe");
      @(negedge vif.clk);
      log.check(group, vif.irq, "W1C without strobe cleared the event");
      expect_write(REG_EVENTS, 32'h1 << EVENT_MODE_DONE, 4'hF, 1'b0, "W1C other bit");
      @(negedge vif.clk);
      log.check(group, vif.irq, "W1C of another bit cleared the event");
      expect_write(REG_EVENTS, 32'h1 << EVENT_REFUSED, 4'hF, 1'b0, "W1C");
      @(negedge vif.clk);
      log.check(group, !vif.irq, "irq after clearing the event");

      // MODE_DONE and KEY_LOADED
      expect_write(REG_IRQ_ENABLE, 32'h1 << EVENT_MODE_DONE, 4'hF, 1'b0, "enable MODE_DONE");
      good_config(28);
      if (!expect_keys_ready) load_keys();
      log.check(group, !vif.irq, "irq before the mode change");
      request_enable(entered, reason);
      @(negedge vif.clk);
      log.check(group, entered && reason == '0 && vif.irq, "no irq on MODE_DONE");
      read_ok(REG_EVENTS, events);
      log.check(group, vif.irq == |(events[4:0] & (5'h1 << EVENT_MODE_DONE)), "irq against EVENTS");
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
      expect_write(REG_IRQ_ENABLE, 32'h1 << EVENT_KEY_LOADED, 4'hF, 1'b0, "enable KEY_LOADED");
      leave_and_reload();
      read_ok(REG_EVENTS, events);
      log.check(group, events[EVENT_MODE_DONE] && events[EVENT_KEY_LOADED] && vif.irq, $sformatf(
                "EVENTS 0x%02h, irq %0b after leave and reload", events, vif.irq));
      expect_write(REG_EVENTS, 32'h1 << EVENT_KEY_LOADED, 4'h1, 1'b0, "clear KEY_LOADED");
      @(negedge vif.clk);
      log.check(group, !vif.irq, "irq from the masked MODE_DONE");
      expect_write(REG_IRQ_ENABLE, 32'h0, 4'hF, 1'b0, "mask all");
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
    endtask

    task automatic test_reset_mid();
      bit entered;
      logic [3:0] reason;
      logic [APB_DATA_W-1:0] data;
      bit error;
      bit done;
      int unsigned acks_before;
      bit acked;
      group = GROUP_RESET_MID;

      // In the enable drain
      good_config(32);
      if (!expect_keys_ready) load_keys();
      trk_hold = 1'b1;
      expect_write(REG_CTRL, 32'h0, 4'hF, 1'b0, "enable");
      wait_cycles(5);
      log.check(group, !vif.accept, "accepting during the drain");
      apply_reset(3);
      trk_hold = 1'b0;
      check_reset_values(GROUP_RESET_MID);

      // In protected mode, with a key offer held through the reset
      good_config(26);
      load_keys();
      request_enable(entered, reason);
      log.check(group, entered && reason == '0, "enable before reset refused");
      acks_before = ack_count;
      offer_keys();
      wait_cycles(10);
      log.check(group, ack_count == acks_before, "key acknowledged while protected");
      apply_reset(2);
      wait_ack(10, acks_before, acked);
      log.check(group, acked && last_ack_cycle >= release_cycle + 2, $sformatf(
                "held offer: ack at cycle %0d, reset released at %0d", last_ack_cycle, release_cycle
                ));
      wait_cycles(60);
      log.check(group, loaded_enc == offered_enc, "held offer loaded other keys");
      expect_keys_ready = 1'b1;
      expect_read(REG_STATUS, 32'h4, "STATUS after the held offer loaded");

      // In key expansion
      apply_reset(4);
      acks_before = ack_count;
      offer_keys();
      wait_ack(20, acks_before, acked);
      log.check(group, acked, "offer after reset not acknowledged");
      wait_cycles(4);
      apply_reset(2);
      check_reset_values(GROUP_RESET_MID);

      // An APB write cut by reset in its access phase
      fork
        apb(1'b1, REG_REGION_BASE_LO, 32'h8000_0000, 4'hF, data, error, done);
        begin
          @(negedge vif.clk);
          @(negedge vif.clk);
          vif.rst_n = 1'b0;
          mirror.reset();
          expect_keys_ready = 1'b0;
        end
      join
      log.check(group, !done, "transfer completed across reset");
      wait_cycles(2);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      wait_cycles(2);
      expect_read(REG_REGION_BASE_LO, 32'h0, "write cut by reset");

      // Access phase in the release cycle, answered only after it
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = REG_ID;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      vif.rst_n   = 1'b1;
      @(negedge vif.clk);
      log.check(group, !vif.pready, "PREADY in the first cycle after the release cycle");
      @(negedge vif.clk);
      log.check(group, vif.pready && !vif.pslverr && vif.prdata == ID_VALUE,
                "access held over the release was not answered");
      @(negedge vif.clk);
      vif.psel = 1'b0;
      vif.penable = 1'b0;

      // Setup in the release cycle, access in the first cycle after it
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      wait_cycles(2);
      vif.rst_n = 1'b1;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = 1'b1;
      vif.paddr = REG_REGION_SIZE;
      vif.pwdata = 32'd33;
      vif.pstrb = 4'hF;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      @(negedge vif.clk);
      log.check(group, vif.pready && !vif.pslverr, "first access after reset not answered");
      @(negedge vif.clk);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      mirror.region_log2 = 6'd33;
      expect_read(REG_REGION_SIZE, 32'd33, "first write after reset");
      log.check(group, vif.accept, "not accepting after reset");
    endtask

    task automatic test_random();
      ctrl_config config_item = new();
      logic [APB_ADDR_W-1:0] config_regs[$] = '{
          REG_REGION_BASE_LO,
          REG_REGION_BASE_HI,
          REG_REGION_SIZE,
          REG_META_BASE_LO,
          REG_META_BASE_HI
      };
      group = GROUP_RANDOM;
      trk_load_percent = 30;
      eng_load_percent = 30;
      for (int n = 0; n < 60; n++) begin
        int unsigned choice = $urandom_range(9);
        if (choice <= 3) begin
          // Enable attempt with a drawn configuration
          bit entered;
          logic [3:0] reason;
          logic [3:0] expected;
          if (config_item.randomize() == 0) $error("configuration draw failed");
          if (vif.cfg.protect) begin
            request_disable();
            mirror.bypass = 1'b1;
          end
          if ($urandom_range(3) != 0 && !expect_keys_ready) load_keys();
          configure(config_item.log2, config_item.region_base, config_item.meta_base);
          expected = expected_refusal(config_item.log2, 64'(mirror.region_base),
                                      64'(mirror.meta_base), expect_keys_ready);
          request_enable(entered, reason);
          log.check(group, entered == (expected == 0) && reason == expected, $sformatf(
                    "config kind %s, 2^%0d at 0x%0h, meta 0x%0h: entered %0b reason 0x%0h, expected 0x%0h",
                    config_item.kind.name(),
                    config_item.log2,
                    mirror.region_base,
                    mirror.meta_base,
                    entered,
                    reason,
                    expected
                    ));
          if (entered) begin
            mirror.bypass = 1'b0;
            group = GROUP_DERIVED;
            check_derived(config_item.log2, 64'(mirror.meta_base));
            group = GROUP_RANDOM;
          end
        end else if (choice <= 5) begin
          // Configuration write, locked while protected
          logic [APB_ADDR_W-1:0] addr = config_regs[$urandom_range(config_regs.size()-1)];
          expect_write(addr, $urandom(), 4'($urandom()), vif.cfg.protect, "random config write");
        end else if (choice == 6) begin
          expect_mirror("random");
        end else if (choice == 7) begin
          if (vif.cfg.protect) begin
            request_disable();
            mirror.bypass = 1'b1;
          end
        end else if (choice == 8) begin
          if (!vif.cfg.protect) load_keys();
        end else begin
          expect_write(REG_IRQ_ENABLE, $urandom(), 4'($urandom()), 1'b0, "random IRQ_ENABLE");
          expect_write(REG_CTRL, {30'd0, 1'($urandom()), ~vif.cfg.protect}, 4'h1, 1'b0,
                       "FAIL_ON_TAMPER");
        end
      end
      if (vif.cfg.protect) request_disable();
    endtask

    task automatic run();
      drive_defaults();
      previous_rst_n = 1'b0;
      fork
        port_model();
      join_none
      apply_reset(5);
      test_reset_values();
      test_register_map();
      test_keys();
      test_enable();
      test_leave();
      test_refusals();
      test_derived();
      test_irq();
      test_reset_mid();
      test_random();
      wait_cycles(5);
      log.report();
      if (log.total_errors() == 0) $display("tb_ctrl: all checks passed");
      else $error("tb_ctrl: %0d checks failed", log.total_errors());
    endtask
  endclass

endpackage
