// Control unit testbench classes
// verilator lint_off DECLFILENAME
// The package holds every class of the testbench, so class names never match the file name.
// Registers are read as whole words of which a test looks at a few bits, and class members are
// used through handles, which lint does not follow.
// verilator lint_off UNUSEDSIGNAL
package ctrl_tb_pkg;

  import bm_pkg::*;
  import bm_check_log_pkg::*;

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
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_ADDR_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_ADDR_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_INFO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_DECRYPTED_LO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_DECRYPTED_HI = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_VALIDATED_LO = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_VALIDATED_HI = 12'h05C;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h424D_0100;

  localparam int unsigned EVENT_REFUSED = 0;
  localparam int unsigned EVENT_FAULT = 1;
  localparam int unsigned EVENT_FAIL = 2;
  localparam int unsigned EVENT_MODE_DONE = 3;
  localparam int unsigned EVENT_KEY_LOADED = 4;
  localparam logic [APB_DATA_W-1:0] EVENTS_ALL = 32'h1F;

  localparam logic [3:0] REASON_SIZE = 4'b0001;
  localparam logic [3:0] REASON_REGION = 4'b0010;
  localparam logic [3:0] REASON_META = 4'b0100;
  localparam logic [3:0] REASON_KEYS = 4'b1000;

  localparam int unsigned STATUS_KEYS_READY = 2;
  localparam int unsigned STATUS_CHANGING = 3;
  localparam int unsigned STATUS_IDLE = 4;
  localparam int unsigned STATUS_WIPING = 5;
  // The tracker's wipe takes under 200 cycles
  localparam int unsigned WIPE_MAX_CYCLES = 199;
  localparam logic [1:0] STATUS_MODE_BYPASS = 2'd0;
  localparam logic [1:0] STATUS_MODE_PROTECTED = 2'd1;
  localparam logic [1:0] STATUS_MODE_FAIL = 2'd2;

  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned NUM_FAULT_INPUTS = NUM_FAULT_SRCS + 1;
  localparam int unsigned FAIL_LATENCY_MAX = 4;
  localparam longint unsigned LINES_PER_LOW_WORD = 64'd1 << 26;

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
    GROUP_IDLE,
    GROUP_COUNTERS,
    GROUP_FAULT,
    GROUP_TAMPER,
    GROUP_FAIL,
    NUM_GROUPS
  } check_group_e;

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
    int unsigned wipe_countdown;
    int unsigned wipe_count;
    int unsigned wiping_status_reads;
    bit wiping_sampled;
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
    int unsigned busy_percent;
    logic [NUM_BUSY_SRCS-1:0] busy_force;
    int unsigned line_percent;
    int lines_force;
    bit previous_fail;
    bit release_seen;
    longint unsigned fail_rise_cycle;
    int unsigned fail_zeroize_count;
    int unsigned fail_flush_count;
    check_group_e group;

    // Models of the registers that change without a write: STATUS.IDLE, the byte counters
    // and the fault record. Each read is checked against the model as it stood at the read's
    // access edge.
    int unsigned idle_count;
    longint unsigned decrypted_bytes;
    longint unsigned validated_bytes;
    logic [15:0] decrypted_high;
    logic [15:0] validated_high;
    logic [3:0] fail_history;
    bit record_valid;
    bit record_lost;
    logic [2:0] record_reads;
    fault_t record;
    int unsigned record_captures;
    int unsigned record_losses;
    int unsigned record_releases;
    int unsigned idle_reads[2];
    int unsigned idle_reads_at_edge[2];
    bit expect_pending;
    check_group_e expect_group;
    logic [APB_ADDR_W-1:0] expect_addr;
    logic [APB_DATA_W-1:0] expect_data;
    logic [APB_DATA_W-1:0] expect_mask;

    // Test expectations
    bit expect_keys_ready;
    aes_key_t offered_enc;
    aes_key_t offered_mac;
    longint unsigned keys_ready_at_ack;
    int unsigned base_sizes[$] = '{26, 30, 34};

    function new(virtual ctrl_if bus);
      vif = bus;
      log = new(NUM_GROUPS);
      log.names[GROUP_RESET] = "reset values and quiet ports";
      log.names[GROUP_REGMAP] = "register map, PSTRB and PSLVERR";
      log.names[GROUP_KEYS] = "key intake";
      log.names[GROUP_ENABLE] = "enable and drain";
      log.names[GROUP_REFUSE] = "refused enables";
      log.names[GROUP_LEAVE] = "leaving protected mode";
      log.names[GROUP_DERIVED] = "derived addresses and depth";
      log.names[GROUP_IRQ] = "interrupt";
      log.names[GROUP_RESET_MID] = "reset in mid-operation";
      log.names[GROUP_RANDOM] = "random operations";
      log.names[GROUP_IDLE] = "STATUS.IDLE";
      log.names[GROUP_COUNTERS] = "byte counters";
      log.names[GROUP_FAULT] = "fault record";
      log.names[GROUP_TAMPER] = "tamper and FAIL_ON_TAMPER";
      log.names[GROUP_FAIL] = "fail state";
      mirror = new();
      trk_load_percent = 20;
      trk_lag_percent = 50;
      trk_max_length = 40;
      eng_load_percent = 20;
      busy_percent = 3;
      busy_force = '0;
      line_percent = 40;
      lines_force = -1;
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
      vif.trk_wiping = 1'b0;
      vif.eng_idle = 1'b1;
      vif.pad_key_ready = 1'b0;
      vif.mac_key_ready = 1'b0;
      vif.fault_valid = '0;
      foreach (vif.fault[i]) vif.fault[i] = '0;
      vif.decrypted_lines = '0;
      vif.validated_lines = '0;
      vif.busy = '0;
      vif.preset_request = 1'b0;
      vif.preset_decrypted = '0;
      vif.preset_validated = '0;
    endfunction

    // Tracker, engine and key-manager stand-ins. Inputs change on the falling edge and the
    // outputs are read a little later, so the values read are those the next rising edge acts on.
    task automatic port_model();
      forever begin
        @(negedge vif.clk);
        cycle++;
        wiping_sampled = vif.trk_wiping;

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
          wipe_countdown = 0;
          vif.trk_wiping = 1'b0;
          handshake_due = '{0, 0};
          vif.pad_key_ready = 1'b0;
          vif.mac_key_ready = 1'b0;
          vif.trk_idle = 1'b1;
          vif.eng_idle = 1'b1;
          vif.busy = '0;
          vif.decrypted_lines = '0;
          vif.validated_lines = '0;
        end else begin
          // Unit busy flags and the lines counted this cycle, offered in every mode
          if (busy_force != '0) vif.busy = busy_force;
          else if ($urandom_range(99) < busy_percent)
            vif.busy = NUM_BUSY_SRCS'($urandom_range(255, 1));
          else vif.busy = '0;
          if (lines_force >= 0) begin
            vif.decrypted_lines = 2'(lines_force);
            vif.validated_lines = 2'(lines_force);
          end else if ($urandom_range(99) < line_percent) begin
            vif.decrypted_lines = 2'($urandom_range(2));
            vif.validated_lines = 2'($urandom_range(2));
          end else begin
            vif.decrypted_lines = '0;
            vif.validated_lines = '0;
          end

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
          vif.trk_idle   = trk_countdown == 0 && !trk_hold;

          // Tracker buffer wipe, busy from the cycle after the wipe request
          vif.trk_wiping = wipe_countdown > 0;
          if (wipe_countdown > 0) wipe_countdown--;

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

    function logic [APB_DATA_W-1:0] fault_info(bit valid, bit lost, fault_t fault);
      logic [APB_DATA_W-1:0] info;
      info = '0;
      info[0] = valid;
      info[4:1] = fault.fault_type;
      info[5] = fault.write;
      info[11:6] = fault.id;
      info[15:12] = fault.level;
      info[16] = lost;
      return info;
    endfunction

    function void model_reset();
      idle_count = 0;
      decrypted_bytes = 0;
      validated_bytes = 0;
      decrypted_high = '0;
      validated_high = '0;
      fail_history = '0;
      record_valid = 1'b0;
      record_lost = 1'b0;
      record_reads = '0;
      record = '0;
      expect_pending = 1'b0;
    endfunction

    // One clock edge of the modelled registers, with the inputs the edge will sample
    function void model_step();
      bit active = vif.rst_n && previous_rst_n;
      bit access = active && vif.psel && vif.penable && !vif.pready;
      bit reading = access && !vif.pwrite;
      logic [NUM_FAULT_INPUTS-1:0] valid;
      fault_t inputs[NUM_FAULT_INPUTS];
      logic [2:0] reads_now;
      bit release_now;
      bit free;
      int first;

      // Compare the read that completes now
      if (expect_pending && vif.pready) begin
        if (!vif.pwrite && !vif.pslverr) begin
          log.check(expect_group, (vif.prdata & expect_mask) == (expect_data & expect_mask),
                    $sformatf(
                    "read of 0x%03h gave 0x%08h, model 0x%08h (mask 0x%08h) at cycle %0d",
                    expect_addr,
                    vif.prdata,
                    expect_data,
                    expect_mask,
                    cycle
                    ));
        end
        expect_pending = 1'b0;
      end

      if (!vif.rst_n) begin
        model_reset();
        return;
      end

      // Expected read data, from the state before this edge
      if (reading) begin
        expect_pending = 1'b1;
        expect_addr = vif.paddr;
        expect_mask = '1;
        expect_group = GROUP_FAULT;
        case (vif.paddr)
          REG_STATUS: begin
            expect_group = GROUP_IDLE;
            expect_mask  = 32'h1 << STATUS_IDLE;
            expect_data  = 32'(idle_count == IDLE_CYCLES) << STATUS_IDLE;
            idle_reads[idle_count==IDLE_CYCLES]++;
            if (idle_count == IDLE_CYCLES - 1) idle_reads_at_edge[0]++;
            if (idle_count == IDLE_CYCLES) idle_reads_at_edge[1]++;
          end
          REG_FAULT_ADDR_LO: expect_data = record.addr[31:0];
          REG_FAULT_ADDR_HI: expect_data = 32'(record.addr[39:32]);
          REG_FAULT_INFO: expect_data = fault_info(record_valid, record_lost, record);
          REG_DECRYPTED_LO: begin
            expect_group = GROUP_COUNTERS;
            expect_data  = decrypted_bytes[31:0];
          end
          REG_DECRYPTED_HI: begin
            expect_group = GROUP_COUNTERS;
            expect_data  = 32'(decrypted_high);
          end
          REG_VALIDATED_LO: begin
            expect_group = GROUP_COUNTERS;
            expect_data  = validated_bytes[31:0];
          end
          REG_VALIDATED_HI: begin
            expect_group = GROUP_COUNTERS;
            expect_data  = 32'(validated_high);
          end
          default: expect_pending = 1'b0;
        endcase
      end

      // Byte counters: a low read takes the high word as it was before the edge
      if (reading && vif.paddr == REG_DECRYPTED_LO) decrypted_high = decrypted_bytes[47:32];
      if (reading && vif.paddr == REG_VALIDATED_LO) validated_high = validated_bytes[47:32];
      if (vif.cfg.protect && !vif.cfg.fail) begin
        decrypted_bytes = (decrypted_bytes + 64 * vif.decrypted_lines) & 64'hFFFF_FFFF_FFFF;
        validated_bytes = (validated_bytes + 64 * vif.validated_lines) & 64'hFFFF_FFFF_FFFF;
      end

      // Idle: sixteen quiet edges in a row. A flush, a zeroize and a key load enable registers
      // outside control, so their cycles are not quiet.
      if (vif.trk_idle && vif.eng_idle && vif.busy == '0 && !vif.flush && !vif.zeroize
          && !vif.pad_key_load && !vif.mac_key_load) begin
        if (idle_count < IDLE_CYCLES) idle_count++;
      end else begin
        idle_count = 0;
      end

      // Fault record: sources first, then a rise of fail_i two synchronizer stages late
      fail_history = {fail_history[2:0], vif.fail};
      foreach (vif.fault[i]) begin
        inputs[i] = vif.fault[i];
        valid[i]  = vif.fault_valid[i];
      end
      inputs[NUM_FAULT_SRCS] = '0;
      inputs[NUM_FAULT_SRCS].fault_type = FAULT_FAIL_INPUT;
      valid[NUM_FAULT_SRCS] = fail_history[2] && !fail_history[3];
      reads_now = '0;
      if (reading && vif.paddr == REG_FAULT_ADDR_LO) reads_now[0] = 1'b1;
      if (reading && vif.paddr == REG_FAULT_ADDR_HI) reads_now[1] = 1'b1;
      if (reading && vif.paddr == REG_FAULT_INFO) reads_now[2] = 1'b1;
      release_now = record_valid && (record_reads | reads_now) == 3'b111;
      free = !record_valid || release_now;
      first = -1;
      for (int i = NUM_FAULT_INPUTS - 1; i >= 0; i--) if (valid[i]) first = i;
      if (release_now) begin
        record_valid = 1'b0;
        record_lost  = 1'b0;
        record_reads = '0;
        record_releases++;
      end else if (record_valid) begin
        record_reads |= reads_now;
      end
      if (first >= 0) begin
        if (free) begin
          record = inputs[first];
          record.fatal = 1'b0;
          record_valid = 1'b1;
          record_reads = '0;
          record_captures++;
          if ($countones(valid) > 1) begin
            record_lost = 1'b1;
            record_losses++;
          end
        end else begin
          record_lost = 1'b1;
          record_losses++;
        end
      end
    endfunction

    function void sample_outputs();
      model_step();

      // Ports quiet in reset and in its release cycle, and open in the cycle after
      if (vif.rst_n && previous_rst_n && !release_seen) begin
        log.check(GROUP_RESET_MID, vif.accept && !vif.cfg.fail, $sformatf(
                  "not accepting in the second cycle after reset (cycle %0d)", cycle));
        release_seen = 1'b1;
      end
      if (!vif.rst_n) release_seen = 1'b0;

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
        log.check(vif.cfg.fail ? GROUP_FAIL : GROUP_LEAVE, vif.pad_key == '0 && vif.mac_key == '0,
                  "keys not cleared after zeroize");
        check_keys_cleared = 1'b0;
      end

      // Fail state: sticky, shown on its own output, zeroized as it is entered
      if (vif.rst_n) begin
        log.check(GROUP_FAIL, vif.fail_out == vif.cfg.fail, "ctrl_fail_o differs from cfg.fail");
        if (previous_fail && previous_rst_n)
          log.check(GROUP_FAIL, vif.cfg.fail, $sformatf("fail state left at cycle %0d", cycle));
        if (vif.cfg.fail && !previous_fail) begin
          fail_rise_cycle = cycle;
          log.check(GROUP_FAIL, vif.zeroize && !vif.flush && !vif.accept,
                    "fail entered without a lone zeroize pulse, or while accepting");
        end
      end
      previous_fail = vif.rst_n && vif.cfg.fail;

      if (vif.key_ack) begin
        ack_count++;
        last_ack_cycle = cycle;
        keys_ready_at_ack = keys_ready_cycle;
        log.check(GROUP_KEYS, vif.key_valid, "ack without valid");
        log.check(GROUP_KEYS, !vif.cfg.protect && !vif.cfg.fail, "ack in protected mode or fail");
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

      if (vif.cfg.fail && (vif.flush || vif.zeroize)) begin
        // Fail: zeroize on entry, then a lone flush once everything is idle
        log.check(GROUP_FAIL, !(vif.flush && vif.zeroize), "fail flush and zeroize together");
        if (vif.zeroize) begin
          fail_zeroize_count++;
          zeroize_count++;
          pad_countdown = 0;
          mac_countdown = 0;
          vif.pad_key_ready = 1'b0;
          vif.mac_key_ready = 1'b0;
          check_keys_cleared = 1'b1;
        end else begin
          log.check(GROUP_FAIL,
                    vif.trk_idle && vif.eng_idle && !vif.accept && trk_countdown == 0 &&
                    handshake_due[0] == 0 && handshake_due[1] == 0,
                    "fail flush while not idle or while accepting");
          fail_flush_count++;
          flush_count++;
        end
      end else if (vif.flush || vif.zeroize) begin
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

      // Every flush starts a wipe, and nothing is accepted and protection is not left before the
      // wipe is over
      if (vif.rst_n) begin
        log.check(vif.cfg.fail ? GROUP_FAIL : GROUP_LEAVE, vif.trk_wipe == vif.flush,
                  "wipe request differs from flush");
        if (vif.trk_wipe) begin
          wipe_countdown = $urandom_range(WIPE_MAX_CYCLES, 1);
          wipe_count++;
        end
        if (wiping_sampled) begin
          log.check(vif.cfg.fail ? GROUP_FAIL : GROUP_LEAVE, !vif.accept,
                    "request accepted while the tracker wipes");
        end
        if (previous_protect && !vif.cfg.protect) begin
          log.check(GROUP_LEAVE, !wiping_sampled, "protected mode left while the tracker wipes");
        end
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

    task automatic apply_reset(int unsigned cycles, bit withdraw_offer = 1'b0);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      if (withdraw_offer) vif.key_valid = 1'b0;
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
      if (addr == REG_STATUS) data[STATUS_IDLE] = expected[STATUS_IDLE];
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
        if (status[STATUS_WIPING]) begin
          wiping_status_reads++;
          log.check(group, status[STATUS_CHANGING], "STATUS.WIPING without CHANGING");
        end
      end while (status[STATUS_CHANGING] && polls < SETTLE_TIMEOUT);
      log.check(group, !status[STATUS_WIPING], "STATUS.WIPING set after the change");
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
      int unsigned wipes_before = wipe_count;
      expect_write(REG_CTRL, {30'd0, mirror.fail_on_tamper, 1'b1}, 4'h1, 1'b0, "disable");
      wait_settled(status);
      log.check(group, wipe_count == wipes_before + 1, "not exactly one wipe on disable");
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
      expect_read(REG_FAULT_ADDR_LO, 32'h0, "reset value");
      expect_read(REG_FAULT_ADDR_HI, 32'h0, "reset value");
      expect_read(REG_FAULT_INFO, 32'h0, "reset value");
      expect_read(REG_DECRYPTED_LO, 32'h0, "reset value");
      expect_read(REG_DECRYPTED_HI, 32'h0, "reset value");
      expect_read(REG_VALIDATED_LO, 32'h0, "reset value");
      expect_read(REG_VALIDATED_HI, 32'h0, "reset value");
      log.check(group, vif.accept && !vif.cfg.protect && !vif.cfg.fail && !vif.irq,
                "ports after reset");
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
          12'h04C,
          12'h060,
          12'hFFC,
          12'h001,
          12'h006,
          12'h023
      };
      logic [APB_ADDR_W-1:0] read_only[$] = '{
          REG_FAULT_ADDR_LO,
          REG_FAULT_ADDR_HI,
          REG_FAULT_INFO,
          REG_DECRYPTED_LO,
          REG_DECRYPTED_HI,
          REG_VALIDATED_LO,
          REG_VALIDATED_HI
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
      foreach (read_only[i]) expect_write(read_only[i], $urandom(), 4'hF, 1'b1, "read-only write");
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

    // Fault stimulus: one cycle of faults from the sources in the mask
    task automatic pulse_faults(logic [NUM_FAULT_SRCS-1:0] mask, fault_t faults[NUM_FAULT_SRCS]);
      @(negedge vif.clk);
      vif.fault_valid = mask;
      foreach (faults[i]) vif.fault[i] = faults[i];
      @(negedge vif.clk);
      vif.fault_valid = '0;
    endtask

    function fault_t random_fault(fault_type_e fault_type, bit fatal);
      fault_t fault;
      fault.fault_type = fault_type;
      fault.addr = 40'({$urandom(), $urandom()});
      fault.write = 1'($urandom());
      fault.id = 6'($urandom());
      fault.level = fault_type inside {FAULT_TREE_VERIFY, FAULT_TREE_UPDATE} ?
          4'($urandom_range(7)) : 4'd0;
      fault.fatal = fatal;
      return fault;
    endfunction

    // Types that never cause the fail state while FAIL_ON_TAMPER is clear
    function fault_t harmless_fault();
      fault_type_e types[$] = '{
          FAULT_DATA_TAG,
          FAULT_DATA_RESP,
          FAULT_META_READ,
          FAULT_TREE_VERIFY,
          FAULT_MINOR_LIMIT
      };
      return random_fault(types[$urandom_range(types.size()-1)], 1'b0);
    endfunction

    task automatic raise_fault(int unsigned source, fault_t fault);
      fault_t faults[NUM_FAULT_SRCS];
      foreach (faults[i]) faults[i] = '0;
      faults[source] = fault;
      pulse_faults(NUM_FAULT_SRCS'(1) << source, faults);
    endtask

    task automatic set_fail_on_tamper(bit value);
      expect_write(REG_CTRL, {30'd0, value, ~vif.cfg.protect}, 4'h1, 1'b0, "FAIL_ON_TAMPER");
    endtask

    task automatic enter_protected(int unsigned log2);
      bit entered;
      logic [3:0] reason;
      if (vif.cfg.protect) begin
        request_disable();
        mirror.bypass = 1'b1;
      end
      good_config(log2);
      if (!expect_keys_ready) load_keys();
      request_enable(entered, reason);
      log.check(group, entered && reason == '0, "enable refused");
      mirror.bypass = 1'b0;
    endtask

    task automatic read_record(output logic [APB_DATA_W-1:0] address_low,
                               output logic [APB_DATA_W-1:0] address_high,
                               output logic [APB_DATA_W-1:0] info);
      read_ok(REG_FAULT_ADDR_LO, address_low);
      read_ok(REG_FAULT_ADDR_HI, address_high);
      read_ok(REG_FAULT_INFO, info);
    endtask

    task automatic expect_record(fault_t fault, bit valid, bit lost, string what);
      logic [APB_DATA_W-1:0] info;
      logic [APB_DATA_W-1:0] address_low;
      logic [APB_DATA_W-1:0] address_high;
      read_record(address_low, address_high, info);
      log.check(group, info == fault_info(valid, lost, fault
                ) && address_low == fault.addr[31:0] && address_high == 32'(fault.addr[39:32]),
                $sformatf(
                "%s: record 0x%08h 0x%02h 0x%05h, expected type %0d valid %0b lost %0b",
                what,
                address_low,
                address_high,
                info,
                fault.fault_type,
                valid,
                lost
                ));
    endtask

    task automatic expect_field(logic [APB_ADDR_W-1:0] addr, fault_t fault, bit valid, bit lost,
                                string what);
      logic [APB_DATA_W-1:0] expected;
      case (addr)
        REG_FAULT_ADDR_LO: expected = fault.addr[31:0];
        REG_FAULT_ADDR_HI: expected = 32'(fault.addr[39:32]);
        default: expected = fault_info(valid, lost, fault);
      endcase
      expect_read(addr, expected, what);
    endtask

    // Everything that must hold once the fail state has been entered and drained
    task automatic check_fail_state(string what);
      logic [APB_DATA_W-1:0] status;
      logic [APB_DATA_W-1:0] events;
      logic [APB_DATA_W-1:0] first;
      logic [APB_DATA_W-1:0] second;
      int unsigned acks_before;
      bit acked;
      logic [APB_ADDR_W-1:0] config_regs[$] = '{
          REG_CTRL,
          REG_REGION_BASE_LO,
          REG_REGION_BASE_HI,
          REG_REGION_SIZE,
          REG_META_BASE_LO,
          REG_META_BASE_HI
      };

      wait_settled(status);
      log.check(group, status[1:0] == STATUS_MODE_FAIL && !status[STATUS_KEYS_READY], $sformatf(
                "%s: STATUS 0x%02h in the fail state", what, status));
      log.check(group, vif.cfg.fail && vif.fail_out && vif.accept, $sformatf(
                "%s: fail %0b, accept %0b after the drain", what, vif.cfg.fail, vif.accept));
      log.check(group, vif.pad_key == '0 && vif.mac_key == '0, $sformatf("%s: keys not zero", what
                ));
      log.check(group, fail_zeroize_count == 1 && fail_flush_count == 1, $sformatf(
                "%s: %0d zeroize and %0d flush pulses in the fail state",
                what,
                fail_zeroize_count,
                fail_flush_count
                ));
      read_ok(REG_EVENTS, events);
      log.check(group, events[EVENT_FAIL] && events[EVENT_FAULT], $sformatf(
                "%s: EVENTS 0x%02h", what, events));

      // Locked configuration, open event registers
      foreach (config_regs[i]) begin
        expect_write(config_regs[i], $urandom(), 4'hF, 1'b1, "write in the fail state");
      end
      expect_mirror("fail state");
      expect_write(REG_IRQ_ENABLE, 32'h1 << EVENT_FAIL, 4'hF, 1'b0, "IRQ_ENABLE in fail");
      wait_cycles(2);
      log.check(group, vif.irq, $sformatf("%s: no irq for FAIL", what));
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "EVENTS in fail");
      expect_write(REG_IRQ_ENABLE, 32'h0, 4'hF, 1'b0, "IRQ_ENABLE in fail");
      wait_cycles(2);
      log.check(group, !vif.irq, $sformatf("%s: irq after clearing FAIL", what));

      // No keys, no counting
      acks_before = ack_count;
      offer_keys();
      wait_ack(40, acks_before, acked);
      log.check(group, !acked, $sformatf("%s: key acknowledged in the fail state", what));
      read_ok(REG_DECRYPTED_LO, first);
      wait_cycles(30);
      read_ok(REG_DECRYPTED_LO, second);
      log.check(group, first == second, $sformatf("%s: counter moved in the fail state", what));

      // Still failed long after the cause has gone
      vif.fail = 1'b0;
      wait_cycles(50);
      read_status(status);
      log.check(group, status[1:0] == STATUS_MODE_FAIL && vif.cfg.fail, $sformatf(
                "%s: fail state left without reset", what));
    endtask

    // Reset out of the fail state, with a held key offer taken afterwards
    task automatic leave_fail_by_reset();
      // The key manager, reset with the block, withdraws an offer that was never taken
      apply_reset(3, 1'b1);
      fail_zeroize_count = 0;
      fail_flush_count   = 0;
      check_reset_values(group);
    endtask

    // Waits for the fail state and checks the latency from the cause
    task automatic wait_fail(int unsigned limit, string what);
      int unsigned waited = 0;
      while (!vif.cfg.fail && waited < limit) begin
        @(negedge vif.clk);
        #2;
        waited++;
      end
      log.check(group, vif.cfg.fail, $sformatf(
                "%s: fail state not entered within %0d cycles", what, limit));
    endtask

    task automatic test_idle();
      logic [APB_DATA_W-1:0] status;
      group = GROUP_IDLE;
      trk_load_percent = 0;
      eng_load_percent = 0;
      busy_percent = 0;
      wait_cycles(60);
      read_status(status);
      log.check(group, status[STATUS_IDLE], "not idle after a quiet spell");

      // One busy cycle from each source, then back-to-back reads at every phase
      for (int unsigned source = 0; source < NUM_BUSY_SRCS + 2; source++) begin
        for (int unsigned offset = 0; offset < 4; offset++) begin
          int unsigned polls = 0;
          @(negedge vif.clk);
          if (source < NUM_BUSY_SRCS) busy_force = NUM_BUSY_SRCS'(1) << source;
          else if (source == NUM_BUSY_SRCS) trk_hold = 1'b1;
          else eng_hold = 1'b1;
          @(negedge vif.clk);
          busy_force = '0;
          trk_hold   = 1'b0;
          eng_hold   = 1'b0;
          wait_cycles(offset);
          read_status(status);
          log.check(group, !status[STATUS_IDLE], $sformatf("idle right after busy input %0d", source
                    ));
          do begin
            read_status(status);
            polls++;
          end while (!status[STATUS_IDLE] && polls < 10);
          log.check(group, status[STATUS_IDLE], $sformatf("never idle after busy input %0d", source
                    ));
        end
      end
      log.check(group, idle_reads_at_edge[0] > 0 && idle_reads_at_edge[1] > 0, $sformatf(
                "reads after 15 and 16 quiet cycles: %0d and %0d",
                idle_reads_at_edge[0],
                idle_reads_at_edge[1]
                ));
      trk_load_percent = 20;
      eng_load_percent = 20;
      busy_percent = 3;
    endtask

    task automatic read_pair(logic [APB_ADDR_W-1:0] low_addr, output longint unsigned value);
      logic [APB_DATA_W-1:0] low;
      logic [APB_DATA_W-1:0] high;
      read_ok(low_addr, low);
      read_ok(low_addr + 4, high);
      log.check(group, high[31:16] == '0 && low[5:0] == '0, "counter reserved bits set");
      value = 64'({high[15:0], low});
    endtask

    task automatic test_counters();
      longint unsigned decrypted;
      longint unsigned validated;
      longint unsigned previous_decrypted;
      logic [APB_DATA_W-1:0] low;
      logic [APB_DATA_W-1:0] high;
      int unsigned carries;
      group = GROUP_COUNTERS;

      // Lines offered in bypass are not counted
      line_percent = 80;
      if (vif.cfg.protect) begin
        request_disable();
        mirror.bypass = 1'b1;
      end
      read_pair(REG_DECRYPTED_LO, previous_decrypted);
      wait_cycles(100);
      read_pair(REG_DECRYPTED_LO, decrypted);
      log.check(group, decrypted == previous_decrypted, "counted in bypass mode");

      // Counting while protected, pairs read low word first
      enter_protected(28);
      for (int n = 0; n < 20; n++) begin
        wait_cycles($urandom_range(30));
        read_pair(REG_DECRYPTED_LO, decrypted);
        read_pair(REG_VALIDATED_LO, validated);
        log.check(group, decrypted >= previous_decrypted && decrypted % 64 == 0,
                  "decrypted count went back or is not whole lines");
        previous_decrypted = decrypted;
      end
      log.check(group, decrypted > 0 && validated > 0, "nothing counted while protected");

      // A carry out of the low word between the low and the high read
      line_percent = 0;
      wait_cycles(3);
      preset_counters(LINES_PER_LOW_WORD - 2, LINES_PER_LOW_WORD - 1);
      read_ok(REG_DECRYPTED_LO, low);
      read_ok(REG_VALIDATED_LO, low);
      lines_force = 2;
      wait_cycles(3);
      lines_force = -1;
      read_ok(REG_DECRYPTED_HI, high);
      log.check(group, high == 0 && decrypted_bytes >> 32 == 1,
                "high word after a carry was not the one captured by the low read");
      read_ok(REG_VALIDATED_HI, high);
      log.check(group, high == 0 && validated_bytes >> 32 == 1,
                "validated high word after a carry was not the captured one");
      read_pair(REG_DECRYPTED_LO, decrypted);
      log.check(group, decrypted >> 32 == 1, "high word did not carry");

      // Random reads around a carry
      carries = 0;
      line_percent = 90;
      for (int round = 0; round < 4; round++) begin
        preset_counters((longint'(round) + 2) * LINES_PER_LOW_WORD - 30,
                        (longint'(round) + 2) * LINES_PER_LOW_WORD - 25);
        previous_decrypted = 0;
        for (int n = 0; n < 12; n++) begin
          read_pair(REG_DECRYPTED_LO, decrypted);
          read_pair(REG_VALIDATED_LO, validated);
          if (previous_decrypted != 0 && decrypted >> 32 != previous_decrypted >> 32) carries++;
          log.check(group, decrypted >= previous_decrypted, "pair read went back");
          previous_decrypted = decrypted;
        end
      end
      log.check(group, carries >= 2, $sformatf("only %0d carries seen by pair reads", carries));

      // A high read without a low read returns the last capture
      read_ok(REG_DECRYPTED_LO, low);
      wait_cycles(40);
      read_ok(REG_DECRYPTED_HI, high);
      read_ok(REG_DECRYPTED_HI, low);
      log.check(group, high == low, "two high reads differ");
      line_percent = 40;
    endtask

    task automatic preset_counters(longint unsigned decrypted_lines,
                                   longint unsigned validated_lines);
      int saved = lines_force;
      lines_force = 0;
      wait_cycles(2);
      vif.preset_decrypted = 42'(decrypted_lines);
      vif.preset_validated = 42'(validated_lines);
      vif.preset_request = 1'b1;
      decrypted_bytes = decrypted_lines * 64;
      validated_bytes = validated_lines * 64;
      @(negedge vif.clk);
      vif.preset_request = 1'b0;
      lines_force = saved;
    endtask

    task automatic release_record();
      logic [APB_DATA_W-1:0] unused;
      read_record(unused, unused, unused);
    endtask

    task automatic test_fault_record();
      logic [APB_ADDR_W-1:0] record_regs[3] = '{
          REG_FAULT_ADDR_LO,
          REG_FAULT_ADDR_HI,
          REG_FAULT_INFO
      };
      int unsigned orders[6][3] = '{
          '{0, 1, 2},
          '{0, 2, 1},
          '{1, 0, 2},
          '{1, 2, 0},
          '{2, 0, 1},
          '{2, 1, 0}
      };
      logic [APB_DATA_W-1:0] data;
      logic [APB_DATA_W-1:0] events;
      fault_t first;
      fault_t second;
      fault_t faults[NUM_FAULT_SRCS];
      group = GROUP_FAULT;
      set_fail_on_tamper(1'b0);
      release_record();
      expect_read(REG_FAULT_INFO, 32'h0, "empty record");

      // Capture, lock and release in every read order
      foreach (orders[k]) begin
        int unsigned source = $urandom_range(NUM_FAULT_SRCS - 1);
        expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
        first = harmless_fault();
        raise_fault(source, first);
        wait_cycles(2);
        read_ok(REG_EVENTS, events);
        log.check(group, events[EVENT_FAULT], "FAULT event not raised");
        expect_field(record_regs[orders[k][0]], first, 1'b1, 1'b0, $sformatf("order %0d", k));
        second = harmless_fault();
        raise_fault($urandom_range(NUM_FAULT_SRCS - 1), second);
        expect_field(record_regs[orders[k][1]], first, 1'b1, 1'b1, $sformatf("order %0d", k));
        expect_field(record_regs[orders[k][0]], first, 1'b1, 1'b1, $sformatf("order %0d", k));
        expect_write(REG_EVENTS, 32'h1 << EVENT_FAULT, 4'hF, 1'b0, "clear FAULT");
        raise_fault($urandom_range(NUM_FAULT_SRCS - 1), harmless_fault());
        wait_cycles(2);
        read_ok(REG_EVENTS, events);
        log.check(group, events[EVENT_FAULT], "FAULT event not raised by a lost fault");
        expect_write(REG_EVENTS, 32'h1 << EVENT_FAULT, 4'hF, 1'b0, "clear FAULT");
        expect_field(record_regs[orders[k][2]], first, 1'b1, 1'b1, $sformatf("order %0d", k));
        expect_read(REG_FAULT_INFO, fault_info(1'b0, 1'b0, first), $sformatf(
                    "order %0d, released", k));
        read_ok(REG_EVENTS, events);
        log.check(group, !events[EVENT_FAULT], "FAULT event without a fault");
      end

      // Reads of an empty record do not count towards a release
      read_ok(REG_FAULT_ADDR_LO, data);
      read_ok(REG_FAULT_ADDR_HI, data);
      first = harmless_fault();
      raise_fault(1, first);
      read_ok(REG_FAULT_INFO, data);
      second = harmless_fault();
      raise_fault(2, second);
      expect_field(REG_FAULT_INFO, first, 1'b1, 1'b1, "empty reads did not count");
      expect_field(REG_FAULT_ADDR_LO, first, 1'b1, 1'b1, "empty reads did not count");
      expect_field(REG_FAULT_INFO, first, 1'b1, 1'b1, "repeated reads do not release");
      expect_field(REG_FAULT_ADDR_HI, first, 1'b1, 1'b1, "third register");
      expect_read(REG_FAULT_INFO, fault_info(1'b0, 1'b0, first), "released after all three reads");

      // Several faults in one cycle: the lowest source is kept and the rest are lost
      foreach (faults[i]) faults[i] = harmless_fault();
      pulse_faults(4'b1010, faults);
      expect_record(faults[1], 1'b1, 1'b1, "sources 1 and 3 together");
      expect_read(REG_FAULT_INFO, fault_info(1'b0, 1'b0, faults[1]), "released");
      foreach (faults[i]) faults[i] = harmless_fault();
      pulse_faults(4'b1111, faults);
      expect_record(faults[0], 1'b1, 1'b1, "all sources together");
      foreach (faults[i]) faults[i] = harmless_fault();
      pulse_faults(4'b1100, faults);
      expect_record(faults[2], 1'b1, 1'b1, "sources 2 and 3 after a release");
      expect_read(REG_FAULT_INFO, fault_info(1'b0, 1'b0, faults[2]), "released");

      // A fault in the cycle of the releasing read is captured, not lost
      first = harmless_fault();
      raise_fault(0, first);
      read_ok(REG_FAULT_ADDR_LO, data);
      read_ok(REG_FAULT_ADDR_HI, data);
      second = harmless_fault();
      fork
        read_ok(REG_FAULT_INFO, data);
        begin
          @(negedge vif.clk);
          @(negedge vif.clk);
          vif.fault_valid = 4'b0100;
          vif.fault[2] = second;
          @(negedge vif.clk);
          vif.fault_valid = '0;
        end
      join
      log.check(group, data == fault_info(1'b1, 1'b0, first),
                "releasing read returned another record");
      expect_record(second, 1'b1, 1'b0, "captured in the release cycle");
      expect_read(REG_FAULT_INFO, fault_info(1'b0, 1'b0, second), "released");

      // Random faults and reads, checked against the model
      for (int n = 0; n < 300; n++) begin
        int unsigned choice = $urandom_range(9);
        if (choice < 3) begin
          logic [NUM_FAULT_SRCS-1:0] mask = NUM_FAULT_SRCS'($urandom_range(15, 1));
          foreach (faults[i]) faults[i] = harmless_fault();
          pulse_faults(mask, faults);
        end else if (choice < 9) begin
          read_ok(record_regs[$urandom_range(2)], data);
        end else begin
          wait_cycles($urandom_range(5));
        end
      end
      log.check(
          group, record_captures > 20 && record_losses > 20 && record_releases > 20, $sformatf(
          "captures %0d, losses %0d, releases %0d", record_captures, record_losses, record_releases
          ));
      release_record();
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
    endtask

    // Every event against its interrupt enable
    task automatic test_irq_events();
      logic [APB_DATA_W-1:0] events;
      bit entered;
      logic [3:0] reason;
      int unsigned order[5] = '{
          EVENT_REFUSED,
          EVENT_FAULT,
          EVENT_MODE_DONE,
          EVENT_KEY_LOADED,
          EVENT_FAIL
      };
      group = GROUP_IRQ;
      set_fail_on_tamper(1'b0);
      foreach (order[k]) begin
        int unsigned event_bit = order[k];
        logic [4:0] expected = 5'h1 << event_bit;
        if (event_bit == EVENT_KEY_LOADED || event_bit == EVENT_REFUSED) begin
          if (vif.cfg.protect) begin
            request_disable();
            mirror.bypass = 1'b1;
          end
        end
        if (event_bit == EVENT_MODE_DONE) begin
          good_config(29);
          if (!expect_keys_ready) load_keys();
        end
        if (event_bit == EVENT_FAIL) expected = 5'h1 << EVENT_FAIL | 5'h1 << EVENT_FAULT;
        expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
        expect_write(REG_IRQ_ENABLE, 32'(~expected), 4'hF, 1'b0, "other events enabled");
        case (event_bit)
          EVENT_REFUSED: begin
            configure(40, 64'd1 << 30, 64'h20_0000_0000);
            request_enable(entered, reason);
          end
          EVENT_FAULT: begin
            raise_fault($urandom_range(NUM_FAULT_SRCS - 1), harmless_fault());
            wait_cycles(2);
            release_record();
          end
          EVENT_MODE_DONE: begin
            request_enable(entered, reason);
            mirror.bypass = 1'b0;
          end
          EVENT_KEY_LOADED: load_keys();
          default: begin
            vif.fail = 1'b1;
            wait_fail(10, "irq test");
            wait_cycles(10);
          end
        endcase
        read_ok(REG_EVENTS, events);
        log.check(group, events[4:0] == expected, $sformatf(
                  "event %0d: EVENTS 0x%02h, expected 0x%02h", event_bit, events, expected));
        wait_cycles(2);
        log.check(group, !vif.irq, $sformatf("irq from masked event %0d", event_bit));
        expect_write(REG_IRQ_ENABLE, 32'h1 << event_bit, 4'hF, 1'b0, "one event enabled");
        wait_cycles(2);
        log.check(group, vif.irq, $sformatf("no irq for enabled event %0d", event_bit));
        expect_write(REG_EVENTS, 32'h1 << event_bit, 4'hF, 1'b0, "W1C");
        wait_cycles(2);
        log.check(group, !vif.irq, $sformatf("irq after clearing event %0d", event_bit));
        expect_write(REG_IRQ_ENABLE, 32'h0, 4'hF, 1'b0, "mask all");
      end
      vif.fail = 1'b0;
      leave_fail_by_reset();
    endtask

    // Tamper faults fail the engine only with FAIL_ON_TAMPER set
    task automatic test_tamper();
      logic [APB_DATA_W-1:0] status;
      int unsigned sources[$] = '{
          FAULT_SRC_TRACKER,
          FAULT_SRC_TREE,
          FAULT_SRC_REENC,
          FAULT_SRC_REENC,
          FAULT_SRC_TRACKER,
          FAULT_SRC_CACHE
      };
      fault_type_e types[$] = '{
          FAULT_DATA_TAG,
          FAULT_TREE_VERIFY,
          FAULT_DATA_TAG,
          FAULT_DATA_RESP,
          FAULT_DATA_RESP,
          FAULT_META_READ
      };
      bit tamper[$] = '{1, 1, 1, 1, 0, 0};
      group = GROUP_TAMPER;
      foreach (types[k]) begin
        fault_t fault = random_fault(types[k], 1'b0);

        // Without FAIL_ON_TAMPER: recorded, nothing else
        enter_protected(26 + k);
        set_fail_on_tamper(1'b0);
        raise_fault(sources[k], fault);
        wait_cycles(FAIL_LATENCY_MAX);
        read_status(status);
        log.check(group, status[1:0] == STATUS_MODE_PROTECTED && !vif.cfg.fail, $sformatf(
                  "type %0d from source %0d failed without FAIL_ON_TAMPER", types[k], sources[k]));
        expect_record(fault, 1'b1, 1'b0, "tamper without FAIL_ON_TAMPER");

        // With it
        set_fail_on_tamper(1'b1);
        fault = random_fault(types[k], 1'b0);
        trk_hold = 1'b1;
        raise_fault(sources[k], fault);
        wait_cycles(FAIL_LATENCY_MAX);
        log.check(group, vif.cfg.fail == tamper[k], $sformatf(
                  "type %0d from source %0d with FAIL_ON_TAMPER: fail %0b",
                  types[k],
                  sources[k],
                  vif.cfg.fail
                  ));
        if (tamper[k]) begin
          wait_cycles(20);
          log.check(group, !vif.accept && fail_flush_count == 0, "fail drain did not wait");
          trk_hold = 1'b0;
          check_fail_state("tamper");
          expect_record(fault, 1'b1, 1'b0, "tamper with FAIL_ON_TAMPER");
          leave_fail_by_reset();
        end else begin
          trk_hold = 1'b0;
          release_record();
          set_fail_on_tamper(1'b0);
        end
      end
    endtask

    // Fatal faults fail the engine whatever FAIL_ON_TAMPER says
    task automatic test_fatal();
      int unsigned sources[$] = '{
          FAULT_SRC_TRACKER,
          FAULT_SRC_CACHE,
          FAULT_SRC_TREE,
          FAULT_SRC_REENC,
          FAULT_SRC_TREE,
          FAULT_SRC_CACHE,
          FAULT_SRC_REENC
      };
      fault_type_e types[$] = '{
          FAULT_DATA_RESP,
          FAULT_META_WRITE,
          FAULT_TREE_UPDATE,
          FAULT_MAJOR_WRAP,
          FAULT_TREE_UPDATE,
          FAULT_META_WRITE,
          FAULT_MAJOR_WRAP
      };
      bit fatal_bit[$] = '{1, 1, 1, 1, 0, 0, 0};
      group = GROUP_FAIL;
      foreach (types[k]) begin
        fault_t fault = random_fault(types[k], fatal_bit[k]);
        enter_protected(26 + k);
        set_fail_on_tamper(1'b0);
        raise_fault(sources[k], fault);
        wait_fail(FAIL_LATENCY_MAX, "fatal fault");
        check_fail_state($sformatf("fatal type %0d", types[k]));
        expect_record(fault, 1'b1, 1'b0, "fatal fault");
        leave_fail_by_reset();
      end
    endtask

    // fail_i in mid-operation, through the synchronizer
    task automatic test_fail_input();
      logic [APB_DATA_W-1:0] status;
      logic [APB_DATA_W-1:0] events;
      logic [APB_DATA_W-1:0] data;
      longint unsigned raised;
      fault_t fail_fault = '0;
      fail_fault.fault_type = FAULT_FAIL_INPUT;
      group = GROUP_FAIL;

      // Protected with traffic and a busy tracker
      enter_protected(30);
      release_record();
      wait_cycles(20);
      trk_hold = 1'b1;
      @(negedge vif.clk);
      vif.fail = 1'b1;
      raised   = cycle;
      wait_fail(FAIL_LATENCY_MAX, "fail_i while protected");
      log.check(
          group,
          fail_rise_cycle >= raised + 2 && fail_rise_cycle <= raised + longint'(FAIL_LATENCY_MAX),
          $sformatf("fail_i raised at %0d, fail state at %0d", raised, fail_rise_cycle));
      wait_cycles(30);
      read_status(status);
      log.check(group,
                status[1:0] == STATUS_MODE_FAIL && status[STATUS_CHANGING] && !vif.accept
                && fail_flush_count == 0,
                $sformatf("STATUS 0x%02h while the fail drain waits", status));
      expect_write(REG_CTRL, 32'h1, 4'hF, 1'b1, "CTRL write in the fail drain");
      trk_hold = 1'b0;
      check_fail_state("fail_i while protected");
      expect_record(fail_fault, 1'b1, 1'b0, "fail_i recorded");
      leave_fail_by_reset();

      // In the enable drain: the change ends, protection is never reached
      good_config(27);
      if (!expect_keys_ready) load_keys();
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
      trk_hold = 1'b1;
      expect_write(REG_CTRL, 32'h0, 4'hF, 1'b0, "enable");
      wait_cycles(5);
      vif.fail = 1'b1;
      wait_fail(FAIL_LATENCY_MAX, "fail_i in the enable drain");
      trk_hold = 1'b0;
      wait_cycles(20);
      log.check(group, !vif.cfg.protect, "protected after a fail in the enable drain");
      read_ok(REG_EVENTS, events);
      log.check(group, !events[EVENT_MODE_DONE], "MODE_DONE after a fail in the enable drain");
      mirror.bypass = 1'b0;
      check_fail_state("fail_i in the enable drain");
      leave_fail_by_reset();

      // In the leave drain, with engine traffic outstanding
      enter_protected(28);
      expect_write(REG_EVENTS, EVENTS_ALL, 4'hF, 1'b0, "clear events");
      eng_hold = 1'b1;
      expect_write(REG_CTRL, 32'h1, 4'hF, 1'b0, "disable");
      wait_cycles(5);
      vif.fail = 1'b1;
      wait_fail(FAIL_LATENCY_MAX, "fail_i in the leave drain");
      wait_cycles(20);
      log.check(group, !vif.accept && fail_flush_count == 0, "fail drain ignored the engine");
      eng_hold = 1'b0;
      read_ok(REG_EVENTS, events);
      mirror.bypass = 1'b1;
      check_fail_state("fail_i in the leave drain");
      leave_fail_by_reset();

      // In bypass with keys ready: they are zeroized
      load_keys();
      @(negedge vif.clk);
      vif.fail = 1'b1;
      @(negedge vif.clk);
      vif.fail = 1'b0;
      wait_fail(FAIL_LATENCY_MAX, "one-cycle fail_i in bypass");
      check_fail_state("fail_i in bypass");
      expect_keys_ready = 1'b0;
      expect_record(fail_fault, 1'b1, 1'b0, "fail_i pulse recorded");
      leave_fail_by_reset();

      // A key offer in the very cycle of a fatal fault is left waiting
      begin
        int unsigned acks_before = ack_count;
        bit acked;
        while (vif.key_valid || drop_key_valid) @(negedge vif.clk);
        @(negedge vif.clk);
        vif.key_enc = {$urandom(), $urandom(), $urandom(), $urandom()};
        vif.key_mac = {$urandom(), $urandom(), $urandom(), $urandom()};
        vif.key_valid = 1'b1;
        vif.fault_valid = 4'b0001 << FAULT_SRC_REENC;
        vif.fault[FAULT_SRC_REENC] = random_fault(FAULT_MAJOR_WRAP, 1'b1);
        @(negedge vif.clk);
        vif.fault_valid = '0;
        wait_ack(40, acks_before, acked);
        log.check(group, !acked && vif.cfg.fail, "key taken in the cycle the fail state began");
        leave_fail_by_reset();
      end

      // Held through a reset: back in the fail state once the synchronizer passes it
      vif.fail = 1'b1;
      wait_fail(FAIL_LATENCY_MAX, "fail_i before reset");
      apply_reset(3);
      fail_zeroize_count = 0;
      fail_flush_count   = 0;
      wait_fail(FAIL_LATENCY_MAX, "fail_i held through reset");
      read_ok(REG_FAULT_INFO, data);
      log.check(group, data == fault_info(1'b1, 1'b0, fail_fault),
                "fail_i after reset not recorded");
      vif.fail = 1'b0;
      wait_cycles(10);
      leave_fail_by_reset();
    endtask

    // Fail events at random points of random operations
    task automatic test_fail_random();
      logic [APB_DATA_W-1:0] status;
      group = GROUP_FAIL;
      for (int n = 0; n < 24; n++) begin
        int unsigned delay = $urandom_range(40);
        int unsigned cause = $urandom_range(3);
        bit entered;
        bit error;
        logic [3:0] reason;
        trk_load_percent = $urandom_range(50);
        if ($urandom_range(1) == 1) begin
          if (!expect_keys_ready) load_keys();
          good_config(REGION_LOG2_MIN + $urandom_range(8));
          request_enable(entered, reason);
          mirror.bypass = !entered;
        end
        if (cause == 2) set_fail_on_tamper(1'b1);
        fork
          begin
            wait_cycles(delay);
            case (cause)
              0: vif.fail = 1'b1;
              1:
              raise_fault($urandom_range(NUM_FAULT_SRCS - 1), random_fault(FAULT_MAJOR_WRAP, 1'b1));
              2: raise_fault(FAULT_SRC_TRACKER, random_fault(FAULT_DATA_TAG, 1'b0));
              default: raise_fault(FAULT_SRC_TREE, random_fault(FAULT_TREE_UPDATE, 1'b1));
            endcase
          end
          begin
            // A mode change or key load may be running when the fault arrives
            case ($urandom_range(
                2
            ))
              0: begin
                logic [APB_DATA_W-1:0] value = {30'd0, mirror.fail_on_tamper, ~vif.cfg.protect};
                reg_write(REG_CTRL, value, 4'h1, error);
                if (!error) mirror.write(REG_CTRL, value, 4'h1);
              end
              1: if (!vif.cfg.protect) offer_keys();
              default: wait_cycles(2);
            endcase
          end
        join
        wait_fail(100, "random fail");
        wait_settled(status);
        log.check(group, vif.accept && fail_zeroize_count == 1 && fail_flush_count == 1, $sformatf(
                  "random fail %0d: accept %0b, %0d zeroize, %0d flush",
                  n,
                  vif.accept,
                  fail_zeroize_count,
                  fail_flush_count
                  ));
        vif.fail = 1'b0;
        leave_fail_by_reset();
        mirror.bypass = 1'b1;
      end
      trk_load_percent = 20;
    endtask

    // Reset in the fail drain and in the fail state with a locked record
    task automatic test_reset_fail();
      group = GROUP_RESET_MID;
      enter_protected(26);
      trk_hold = 1'b1;
      vif.fail = 1'b1;
      wait_fail(FAIL_LATENCY_MAX, "fail before reset");
      vif.fail = 1'b0;
      wait_cycles(3);
      apply_reset(2);
      trk_hold = 1'b0;
      fail_zeroize_count = 0;
      fail_flush_count = 0;
      check_reset_values(GROUP_RESET_MID);

      enter_protected(26);
      wait_cycles(100);
      raise_fault(FAULT_SRC_CACHE, random_fault(FAULT_META_WRITE, 1'b1));
      raise_fault(FAULT_SRC_TRACKER, harmless_fault());
      wait_fail(FAIL_LATENCY_MAX, "fatal before reset");
      wait_cycles(10);
      apply_reset(4);
      fail_zeroize_count = 0;
      fail_flush_count   = 0;
      check_reset_values(GROUP_RESET_MID);
    endtask

    task automatic run();
      drive_defaults();

      // A real falling edge on the reset, so that flops starting from a random state are reset
      // before the first clock edge
      vif.rst_n = 1'b1;
      #1;
      vif.rst_n = 1'b0;
      previous_rst_n = 1'b0;
      fork
        port_model();
      join_none
      model_reset();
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
      test_idle();
      test_counters();
      test_fault_record();
      test_irq_events();
      test_tamper();
      test_fatal();
      test_fail_input();
      test_fail_random();
      test_reset_fail();
      wait_cycles(5);
      log.check(GROUP_LEAVE, wipe_count > 0 && wiping_status_reads > 0, $sformatf(
                "%0d wipes and %0d STATUS reads with WIPING set", wipe_count, wiping_status_reads));
      log.report();
      $display("tb_ctrl: %0d cycles, %0d wipes, %0d STATUS reads with WIPING set", cycle,
               wipe_count, wiping_status_reads);
      if (log.total_errors() == 0) $display("tb_ctrl: all checks passed");
      else $error("tb_ctrl: %0d checks failed", log.total_errors());
    endtask
  endclass

endpackage
