// Control unit: APB4 registers, key intake and the switch between bypass and protected mode.
// An enable first checks the configuration in two cycles and is refused with a reason if it is
// bad. Otherwise new upstream requests are held off while the tracker drains, and the metadata
// addresses are built with one adder over eight cycles meanwhile. Leaving protected mode also
// waits for the engine's own traffic, then flushes the metadata state and zeroizes the keys in
// the same cycle before bypass traffic is accepted again.
module bm_ctrl
  import bm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    // The register file has no privileged view, so the protection attributes are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    input  logic     key_valid_i,
    input  aes_key_t key_enc_i,
    input  aes_key_t key_mac_i,
    output logic     key_ack_o,

    // Taken by the fail state, which this unit does not have yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic fail_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic irq_o,

    output cfg_t ctrl_cfg_o,
    output logic ctrl_trk_accept_o,
    input  logic trk_ctrl_idle_i,
    input  logic eng_ctrl_idle_i,
    output logic ctrl_flush_o,

    output logic     ctrl_pad_key_load_o,
    output aes_key_t ctrl_pad_key_o,
    output logic     ctrl_mac_key_load_o,
    output aes_key_t ctrl_mac_key_o,
    output logic     ctrl_zeroize_o,
    input  logic     pad_ctrl_key_ready_i,
    input  logic     mac_ctrl_key_ready_i
);

  // Register offsets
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

  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - APB_DATA_W;
  localparam int unsigned WIDE_ADDR_W = AXI_ADDR_W + 1;
  localparam int unsigned META_ALIGN_W = 12;

  // EVENTS and IRQ_ENABLE bits
  localparam int unsigned EVENT_REFUSED = 0;
  localparam int unsigned EVENT_MODE_DONE = 3;
  localparam int unsigned EVENT_KEY_LOADED = 4;
  localparam int unsigned NUM_EVENTS = 5;

  // STATUS.MODE values
  localparam logic [1:0] STATUS_MODE_BYPASS = 2'd0;
  localparam logic [1:0] STATUS_MODE_PROTECTED = 2'd1;

  // Steps of the metadata address build: MAC base, counter base, then tree levels 1 to 7
  localparam int unsigned DERIVE_STEPS = TREE_DEPTH_MAX + 1;
  localparam int unsigned DERIVE_STEP_W = $clog2(DERIVE_STEPS + 1);

  localparam int unsigned NUM_SIZES = REGION_LOG2_MAX - REGION_LOG2_MIN + 1;
  localparam int unsigned SIZE_INDEX_W = $clog2(NUM_SIZES);
  localparam int unsigned SIZE_TABLE_DEPTH = 2 ** SIZE_INDEX_W;

  typedef logic [WIDE_ADDR_W-1:0] wide_addr_t;

  typedef enum logic [2:0] {
    MODE_BYPASS,
    MODE_CHECK_SUM,
    MODE_CHECK_COMPARE,
    MODE_ENTER_DRAIN,
    MODE_PROTECTED,
    MODE_LEAVE_SETTLE,
    MODE_LEAVE_DRAIN
  } mode_state_e;

  typedef enum logic [1:0] {
    KEY_EMPTY,
    KEY_LOAD,
    KEY_EXPAND,
    KEY_READY
  } key_state_e;

  // REFUSE_REASON, bit 0 first
  typedef struct packed {
    logic keys_not_ready;
    logic meta_bad;
    logic region_misaligned;
    logic size_bad;
  } refuse_reason_t;

  // Tree depth D = ceil((log2 S - 12) / 3), evaluated for constants only
  function automatic int unsigned tree_depth_for(int unsigned log2);
    int unsigned depth;
    depth = TREE_DEPTH_MAX;
    for (int unsigned d = TREE_DEPTH_MAX; d >= TREE_DEPTH_MIN; d--) begin
      if (3 * d >= log2 - 12) depth = d;
    end
    return depth;
  endfunction

  // Exact metadata footprint: S/8 of MAC lines, S/64 of counter blocks and tree levels 1 to
  // D-1, each an eighth of the one below. The terms sit three bits apart, so the sum is a set
  // of single bits at log2 - 3 - 3j for j = 0 to D.
  function automatic wide_addr_t meta_area_for(int unsigned log2);
    wide_addr_t bytes;
    bytes = '0;
    for (int unsigned j = 0; j <= tree_depth_for(log2); j++) begin
      bytes = bytes | (wide_addr_t'(1) << (log2 - 3 - 3 * j));
    end
    return bytes;
  endfunction

  function automatic logic [APB_DATA_W-1:0] merge_bytes(
      logic [APB_DATA_W-1:0] old_value, logic [APB_DATA_W-1:0] new_value, logic [3:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  logic active_q;

  mode_state_e mode_state_q;
  mode_state_e mode_state_next;
  logic mode_changing;
  logic config_open;
  logic enable_request;
  logic disable_request;
  logic enable_refused;
  logic enable_granted;
  logic enter_done;
  logic leave_flush;

  logic apb_access;
  logic apb_mapped;
  logic apb_write_ok;
  logic apb_error;
  logic reg_write;
  logic [APB_DATA_W-1:0] apb_read_data;
  logic [APB_DATA_W-1:0] apb_write_data;
  logic [APB_DATA_W-1:0] apb_write_mask;
  logic apb_ready_q;
  logic apb_error_q;
  logic [APB_DATA_W-1:0] apb_rdata_q;

  logic ctrl_bypass_q;
  logic ctrl_fail_on_tamper_q;
  logic [NUM_EVENTS-1:0] events_q;
  logic [NUM_EVENTS-1:0] event_set;
  logic [NUM_EVENTS-1:0] event_clear;
  logic [NUM_EVENTS-1:0] irq_enable_q;
  refuse_reason_t refuse_reason_q;
  refuse_reason_t refuse_reason;
  logic [AXI_ADDR_W-1:0] region_base_q;
  logic [REGION_LOG2_W-1:0] region_log2_q;
  logic [AXI_ADDR_W-1:0] meta_base_q;

  key_state_e key_state_q;
  key_state_e key_state_next;
  logic key_accept;
  logic key_ack_q;
  aes_key_t key_enc_q;
  aes_key_t key_mac_q;
  logic keys_ready;

  logic size_valid;
  logic [SIZE_INDEX_W-1:0] size_index;
  wide_addr_t region_bytes;
  wide_addr_t meta_area_table[SIZE_TABLE_DEPTH];
  logic [TREE_LEVEL_W-1:0] tree_depth_table[SIZE_TABLE_DEPTH];
  wide_addr_t meta_area_bytes;
  wide_addr_t region_end_q;
  wide_addr_t meta_end_q;
  logic meta_overlap;
  logic meta_past_top;

  logic [DERIVE_STEP_W-1:0] derive_step_q;
  line_addr_t derive_sum_q;
  line_addr_t derive_increment_q;
  line_addr_t derive_sum_next;
  logic derive_done;

  logic cfg_protect_q;
  logic [TREE_LEVEL_W-1:0] cfg_tree_depth_q;
  line_addr_t cfg_mac_base_line_q;
  line_addr_t cfg_ctr_base_line_q;
  logic [TREE_DEPTH_MAX-1:1][LINE_ADDR_W-1:0] cfg_tree_base_line_q;

  // Out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (!active_q) begin
      active_q <= 1'b1;
    end
  end

  // APB decode
  assign apb_access = psel_i && penable_i && active_q && !apb_ready_q;
  assign mode_changing = !(mode_state_q inside {MODE_BYPASS, MODE_PROTECTED});
  assign config_open = mode_state_q == MODE_BYPASS;

  always_comb begin
    apb_read_data = '0;
    apb_mapped = 1'b1;
    apb_write_ok = 1'b0;
    unique case (paddr_i)
      REG_ID: apb_read_data = ID_VALUE;
      REG_CTRL: begin
        apb_read_data[1:0] = {ctrl_fail_on_tamper_q, ctrl_bypass_q};
        apb_write_ok = !mode_changing;
      end
      REG_STATUS: begin
        apb_read_data[1:0] = cfg_protect_q ? STATUS_MODE_PROTECTED : STATUS_MODE_BYPASS;
        apb_read_data[2]   = keys_ready;
        apb_read_data[3]   = mode_changing;
      end
      REG_EVENTS: begin
        apb_read_data[NUM_EVENTS-1:0] = events_q;
        apb_write_ok = 1'b1;
      end
      REG_IRQ_ENABLE: begin
        apb_read_data[NUM_EVENTS-1:0] = irq_enable_q;
        apb_write_ok = 1'b1;
      end
      REG_REFUSE_REASON: apb_read_data[$bits(refuse_reason_t)-1:0] = refuse_reason_q;
      REG_REGION_BASE_LO: begin
        apb_read_data = region_base_q[APB_DATA_W-1:0];
        apb_write_ok  = config_open;
      end
      REG_REGION_BASE_HI: begin
        apb_read_data[ADDR_HI_W-1:0] = region_base_q[AXI_ADDR_W-1:APB_DATA_W];
        apb_write_ok = config_open;
      end
      REG_REGION_SIZE: begin
        apb_read_data[REGION_LOG2_W-1:0] = region_log2_q;
        apb_write_ok = config_open;
      end
      REG_META_BASE_LO: begin
        apb_read_data = meta_base_q[APB_DATA_W-1:0];
        apb_write_ok  = config_open;
      end
      REG_META_BASE_HI: begin
        apb_read_data[ADDR_HI_W-1:0] = meta_base_q[AXI_ADDR_W-1:APB_DATA_W];
        apb_write_ok = config_open;
      end
      default: apb_mapped = 1'b0;
    endcase
  end

  assign apb_error = !apb_mapped || (pwrite_i && !apb_write_ok);
  assign reg_write = apb_access && pwrite_i && !apb_error;
  assign apb_write_data = merge_bytes(apb_read_data, pwdata_i, pstrb_i);
  assign apb_write_mask = merge_bytes('0, '1, pstrb_i);

  // APB response, one wait state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_ready_q <= 1'b0;
    end else if (apb_access || apb_ready_q) begin
      apb_ready_q <= apb_access;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_error_q <= 1'b0;
      apb_rdata_q <= '0;
    end else if (apb_access) begin
      apb_error_q <= apb_error;
      apb_rdata_q <= pwrite_i ? '0 : apb_read_data;
    end
  end

  // CTRL
  assign enable_request = reg_write && paddr_i == REG_CTRL && mode_state_q == MODE_BYPASS &&
      !apb_write_data[0];
  assign disable_request = reg_write && paddr_i == REG_CTRL && mode_state_q == MODE_PROTECTED &&
      apb_write_data[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_bypass_q <= 1'b1;
    end else if (enable_refused) begin
      ctrl_bypass_q <= 1'b1;
    end else if (reg_write && paddr_i == REG_CTRL) begin
      ctrl_bypass_q <= apb_write_data[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_fail_on_tamper_q <= 1'b0;
    end else if (reg_write && paddr_i == REG_CTRL) begin
      ctrl_fail_on_tamper_q <= apb_write_data[1];
    end
  end

  // EVENTS and interrupt
  always_comb begin
    event_set = '0;
    event_set[EVENT_REFUSED] = enable_refused;
    event_set[EVENT_MODE_DONE] = enter_done || leave_flush;
    event_set[EVENT_KEY_LOADED] = key_state_q == KEY_EXPAND && key_state_next == KEY_READY;
  end

  assign event_clear = (reg_write && paddr_i == REG_EVENTS) ?
      NUM_EVENTS'(pwdata_i & apb_write_mask) : '0;

  // A new event wins over a clear in the same cycle, so no event is lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else if (|event_set || |event_clear) begin
      events_q <= (events_q & ~event_clear) | event_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (reg_write && paddr_i == REG_IRQ_ENABLE) begin
      irq_enable_q <= apb_write_data[NUM_EVENTS-1:0];
    end
  end

  assign irq_o = |(events_q & irq_enable_q);

  // Configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_base_q[APB_DATA_W-1:0] <= '0;
    end else if (reg_write && paddr_i == REG_REGION_BASE_LO) begin
      region_base_q[APB_DATA_W-1:0] <= apb_write_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_base_q[AXI_ADDR_W-1:APB_DATA_W] <= '0;
    end else if (reg_write && paddr_i == REG_REGION_BASE_HI) begin
      region_base_q[AXI_ADDR_W-1:APB_DATA_W] <= apb_write_data[ADDR_HI_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_log2_q <= REGION_LOG2_W'(REGION_LOG2_MIN);
    end else if (reg_write && paddr_i == REG_REGION_SIZE) begin
      region_log2_q <= apb_write_data[REGION_LOG2_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_base_q[APB_DATA_W-1:0] <= '0;
    end else if (reg_write && paddr_i == REG_META_BASE_LO) begin
      meta_base_q[APB_DATA_W-1:0] <= apb_write_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_base_q[AXI_ADDR_W-1:APB_DATA_W] <= '0;
    end else if (reg_write && paddr_i == REG_META_BASE_HI) begin
      meta_base_q[AXI_ADDR_W-1:APB_DATA_W] <= apb_write_data[ADDR_HI_W-1:0];
    end
  end

  // Key intake
  assign key_accept = key_valid_i && active_q && mode_state_q == MODE_BYPASS &&
      key_state_q inside {KEY_EMPTY, KEY_READY};
  assign keys_ready = key_state_q == KEY_READY;

  always_comb begin
    key_state_next = key_state_q;
    unique case (key_state_q)
      KEY_EMPTY, KEY_READY: if (key_accept) key_state_next = KEY_LOAD;
      KEY_LOAD: key_state_next = KEY_EXPAND;
      KEY_EXPAND: if (pad_ctrl_key_ready_i && mac_ctrl_key_ready_i) key_state_next = KEY_READY;
      default: key_state_next = KEY_EMPTY;
    endcase
    if (leave_flush) key_state_next = KEY_EMPTY;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_state_q <= KEY_EMPTY;
    end else if (key_state_next != key_state_q) begin
      key_state_q <= key_state_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_ack_q <= 1'b0;
    end else if (key_accept || key_ack_q) begin
      key_ack_q <= key_accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_enc_q <= '0;
      key_mac_q <= '0;
    end else if (leave_flush) begin
      key_enc_q <= '0;
      key_mac_q <= '0;
    end else if (key_accept) begin
      key_enc_q <= key_enc_i;
      key_mac_q <= key_mac_i;
    end
  end

  // Configuration checks
  assign size_valid = region_log2_q >= REGION_LOG2_W'(REGION_LOG2_MIN) &&
      region_log2_q <= REGION_LOG2_W'(REGION_LOG2_MAX);
  assign size_index = SIZE_INDEX_W'(region_log2_q - REGION_LOG2_W'(REGION_LOG2_MIN));
  assign region_bytes = wide_addr_t'(1) << region_log2_q;

  // Padded to a power of two so that a size out of range reads zero
  for (genvar i = 0; i < SIZE_TABLE_DEPTH; i++) begin : g_size_table
    if (i < NUM_SIZES) begin : g_size
      assign meta_area_table[i]  = meta_area_for(REGION_LOG2_MIN + i);
      assign tree_depth_table[i] = TREE_LEVEL_W'(tree_depth_for(REGION_LOG2_MIN + i));
    end else begin : g_pad
      assign meta_area_table[i]  = '0;
      assign tree_depth_table[i] = '0;
    end
  end

  assign meta_area_bytes = size_valid ? meta_area_table[size_index] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_end_q <= '0;
      meta_end_q   <= '0;
    end else if (mode_state_q == MODE_CHECK_SUM) begin
      region_end_q <= {1'b0, region_base_q} + region_bytes;
      meta_end_q   <= {1'b0, meta_base_q} + meta_area_bytes;
    end
  end

  assign meta_overlap  = {1'b0, meta_base_q} < region_end_q && {1'b0, region_base_q} < meta_end_q;
  assign meta_past_top = meta_end_q[AXI_ADDR_W] && |meta_end_q[AXI_ADDR_W-1:0];

  always_comb begin
    refuse_reason.size_bad = !size_valid;
    refuse_reason.region_misaligned = size_valid && |(region_base_q & (region_bytes[AXI_ADDR_W-1:0] -
        AXI_ADDR_W'(1)));
    refuse_reason.meta_bad = |meta_base_q[META_ALIGN_W-1:0] ||
        (size_valid && (meta_overlap || meta_past_top));
    refuse_reason.keys_not_ready = !keys_ready;
  end

  assign enable_refused = mode_state_q == MODE_CHECK_COMPARE && |refuse_reason;
  assign enable_granted = mode_state_q == MODE_CHECK_COMPARE && !(|refuse_reason);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refuse_reason_q <= '0;
    end else if (enable_request || enable_refused) begin
      refuse_reason_q <= enable_refused ? refuse_reason : '0;
    end
  end

  // Metadata address build
  assign derive_sum_next = derive_sum_q + derive_increment_q;
  assign derive_done = derive_step_q == DERIVE_STEP_W'(DERIVE_STEPS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derive_step_q <= '0;
      derive_sum_q <= '0;
      derive_increment_q <= '0;
    end else if (enable_granted) begin
      derive_step_q <= DERIVE_STEP_W'(1);
      derive_sum_q <= meta_base_q[AXI_ADDR_W-1:LINE_OFFSET_W];
      derive_increment_q <= line_addr_t'(1) << (region_log2_q - REGION_LOG2_W'(9));
    end else if (mode_state_q == MODE_ENTER_DRAIN && !derive_done) begin
      derive_step_q <= derive_step_q + DERIVE_STEP_W'(1);
      derive_sum_q <= derive_sum_next;
      derive_increment_q <= derive_increment_q >> 3;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_mac_base_line_q <= '0;
      cfg_tree_depth_q <= '0;
    end else if (enable_granted) begin
      cfg_mac_base_line_q <= meta_base_q[AXI_ADDR_W-1:LINE_OFFSET_W];
      cfg_tree_depth_q <= tree_depth_table[size_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_ctr_base_line_q <= '0;
    end else if (mode_state_q == MODE_ENTER_DRAIN && derive_step_q == DERIVE_STEP_W'(1)) begin
      cfg_ctr_base_line_q <= derive_sum_next;
    end
  end

  // Levels at or above the depth do not exist and are left at zero
  for (genvar k = 1; k < TREE_DEPTH_MAX; k++) begin : g_tree_base
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_tree_base_line_q[k] <= '0;
      end else if (mode_state_q == MODE_ENTER_DRAIN && derive_step_q == DERIVE_STEP_W'(k + 1)) begin
        cfg_tree_base_line_q[k] <= TREE_LEVEL_W'(k) < cfg_tree_depth_q ? derive_sum_next : '0;
      end
    end
  end

  // Mode machine. The idle flag of the tracker may show a handshake only a cycle after it, so
  // leaving spends a settle cycle before it samples the idle inputs. Entering has the two check
  // cycles in front of its drain for the same reason.
  assign enter_done  = mode_state_q == MODE_ENTER_DRAIN && derive_done && trk_ctrl_idle_i;
  assign leave_flush = mode_state_q == MODE_LEAVE_DRAIN && trk_ctrl_idle_i && eng_ctrl_idle_i;

  always_comb begin
    mode_state_next = mode_state_q;
    unique case (mode_state_q)
      MODE_BYPASS: if (enable_request) mode_state_next = MODE_CHECK_SUM;
      MODE_CHECK_SUM: mode_state_next = MODE_CHECK_COMPARE;
      MODE_CHECK_COMPARE: mode_state_next = enable_refused ? MODE_BYPASS : MODE_ENTER_DRAIN;
      MODE_ENTER_DRAIN: if (enter_done) mode_state_next = MODE_PROTECTED;
      MODE_PROTECTED: if (disable_request) mode_state_next = MODE_LEAVE_SETTLE;
      MODE_LEAVE_SETTLE: mode_state_next = MODE_LEAVE_DRAIN;
      MODE_LEAVE_DRAIN: if (leave_flush) mode_state_next = MODE_BYPASS;
      default: mode_state_next = MODE_BYPASS;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_state_q <= MODE_BYPASS;
    end else if (mode_state_next != mode_state_q) begin
      mode_state_q <= mode_state_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_protect_q <= 1'b0;
    end else if (enter_done || leave_flush) begin
      cfg_protect_q <= enter_done;
    end
  end

  // Outputs
  assign prdata_o = apb_rdata_q;
  assign pready_o = apb_ready_q;
  assign pslverr_o = apb_ready_q && apb_error_q;
  assign key_ack_o = key_ack_q;

  assign ctrl_trk_accept_o = active_q && !mode_changing;
  assign ctrl_flush_o = leave_flush;
  assign ctrl_zeroize_o = leave_flush;

  assign ctrl_pad_key_load_o = key_state_q == KEY_LOAD;
  assign ctrl_mac_key_load_o = key_state_q == KEY_LOAD;
  assign ctrl_pad_key_o = key_enc_q;
  assign ctrl_mac_key_o = key_mac_q;

  always_comb begin
    ctrl_cfg_o = '0;
    ctrl_cfg_o.protect = cfg_protect_q;
    ctrl_cfg_o.region_base = region_base_q;
    ctrl_cfg_o.region_log2 = region_log2_q;
    ctrl_cfg_o.meta_base = meta_base_q;
    ctrl_cfg_o.mac_base_line = cfg_mac_base_line_q;
    ctrl_cfg_o.ctr_base_line = cfg_ctr_base_line_q;
    ctrl_cfg_o.tree_base_line = cfg_tree_base_line_q;
    ctrl_cfg_o.tree_depth = cfg_tree_depth_q;
  end

endmodule
