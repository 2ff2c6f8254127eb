// Control unit mode machine: key intake, enable and disable with their drains, and the fail
// state. An enable checks the configuration, holds off new upstream requests while the tracker
// drains and builds the metadata addresses meanwhile. Leaving protected mode also waits for the
// engine's own traffic and then flushes and zeroizes. A fail event ends any change in progress,
// zeroizes at once, and flushes after its own drain, and only reset leaves it.
module bm_ctrl_mode
  import bm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    input logic                     regs_mode_ctrl_write_i,
    input logic                     regs_mode_bypass_i,
    input logic [   AXI_ADDR_W-1:0] regs_mode_region_base_i,
    input logic [REGION_LOG2_W-1:0] regs_mode_region_log2_i,
    input logic [   AXI_ADDR_W-1:0] regs_mode_meta_base_i,
    input logic                     regs_mode_fail_fault_i,

    output logic [1:0] mode_regs_mode_o,
    output logic       mode_regs_keys_ready_o,
    output logic       mode_regs_changing_o,
    output logic       mode_regs_wiping_o,
    output logic       mode_regs_ctrl_open_o,
    output logic       mode_regs_config_open_o,
    output logic [3:0] mode_regs_refuse_reason_o,
    output logic       mode_regs_refused_o,
    output logic       mode_regs_done_o,
    output logic       mode_regs_key_loaded_o,
    output logic       mode_regs_fail_entered_o,
    output logic       mode_regs_fail_input_o,
    output logic       mode_regs_count_enable_o,

    input  logic     key_valid_i,
    input  aes_key_t key_enc_i,
    input  aes_key_t key_mac_i,
    output logic     key_ack_o,
    input  logic     fail_i,

    output cfg_t     ctrl_cfg_o,
    output logic     ctrl_trk_accept_o,
    input  logic     trk_ctrl_idle_i,
    input  logic     eng_ctrl_idle_i,
    output logic     ctrl_flush_o,
    output logic     ctrl_trk_wipe_o,
    input  logic     trk_ctrl_wiping_i,
    output logic     ctrl_pad_key_load_o,
    output aes_key_t ctrl_pad_key_o,
    output logic     ctrl_mac_key_load_o,
    output aes_key_t ctrl_mac_key_o,
    output logic     ctrl_zeroize_o,
    input  logic     pad_ctrl_key_ready_i,
    input  logic     mac_ctrl_key_ready_i
);

  localparam int unsigned WIDE_ADDR_W = AXI_ADDR_W + 1;
  localparam int unsigned META_ALIGN_W = 12;

  // STATUS.MODE values
  localparam logic [1:0] STATUS_MODE_BYPASS = 2'd0;
  localparam logic [1:0] STATUS_MODE_PROTECTED = 2'd1;
  localparam logic [1:0] STATUS_MODE_FAIL = 2'd2;

  // Steps of the metadata address build: MAC base, counter base, then tree levels 1 to 7
  localparam int unsigned DERIVE_STEPS = TREE_DEPTH_MAX + 1;
  localparam int unsigned DERIVE_STEP_W = $clog2(DERIVE_STEPS + 1);

  localparam int unsigned NUM_SIZES = REGION_LOG2_MAX - REGION_LOG2_MIN + 1;
  localparam int unsigned SIZE_INDEX_W = $clog2(NUM_SIZES);
  localparam int unsigned SIZE_TABLE_DEPTH = 2 ** SIZE_INDEX_W;

  typedef logic [WIDE_ADDR_W-1:0] wide_addr_t;

  typedef enum logic [3:0] {
    MODE_BYPASS,
    MODE_CHECK_SUM,
    MODE_CHECK_COMPARE,
    MODE_ENTER_DRAIN,
    MODE_PROTECTED,
    MODE_LEAVE_SETTLE,
    MODE_LEAVE_DRAIN,
    MODE_LEAVE_WIPE,
    MODE_FAIL_SETTLE,
    MODE_FAIL_DRAIN,
    MODE_FAIL_WIPE,
    MODE_FAIL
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

  mode_state_e mode_state_q;
  mode_state_e mode_state_next;
  logic mode_changing;
  logic enable_request;
  logic disable_request;
  logic enable_refused;
  logic enable_granted;
  logic enter_done;
  logic leave_flush;
  logic leave_done;
  logic wipe_done;

  logic fail_sync;
  logic fail_sync_q;
  logic fail_event;
  logic fail_start;
  logic fail_flush;
  logic flush_q;
  logic fail_q;

  key_state_e key_state_q;
  key_state_e key_state_next;
  logic key_accept;
  logic key_ack_q;
  aes_key_t key_enc_q;
  aes_key_t key_mac_q;
  logic keys_ready;

  logic [AXI_ADDR_W-1:0] region_base;
  logic [REGION_LOG2_W-1:0] region_log2;
  logic [AXI_ADDR_W-1:0] meta_base;
  refuse_reason_t refuse_reason_q;
  refuse_reason_t refuse_reason;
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

  assign region_base = regs_mode_region_base_i;
  assign region_log2 = regs_mode_region_log2_i;
  assign meta_base = regs_mode_meta_base_i;

  assign mode_changing = !(mode_state_q inside {MODE_BYPASS, MODE_PROTECTED, MODE_FAIL});
  assign enable_request = regs_mode_ctrl_write_i && mode_state_q == MODE_BYPASS &&
      !regs_mode_bypass_i;
  assign disable_request = regs_mode_ctrl_write_i && mode_state_q == MODE_PROTECTED &&
      regs_mode_bypass_i;

  // Fail input
  bm_sync u_fail_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(fail_i),
      .data_o(fail_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_sync_q <= 1'b0;
    end else if (fail_sync != fail_sync_q) begin
      fail_sync_q <= fail_sync;
    end
  end

  assign fail_event = fail_sync || regs_mode_fail_fault_i;
  assign fail_start = fail_event && !fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= 1'b0;
    end else if (fail_start) begin
      fail_q <= 1'b1;
    end
  end

  // Key intake. An offer in the cycle the fail state is entered is left waiting, so a key load
  // never meets the zeroize pulse.
  assign key_accept = key_valid_i && active_i && mode_state_q == MODE_BYPASS && !fail_start &&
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
    if (ctrl_zeroize_o) key_state_next = KEY_EMPTY;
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
    end else if (ctrl_zeroize_o) begin
      key_enc_q <= '0;
      key_mac_q <= '0;
    end else if (key_accept) begin
      key_enc_q <= key_enc_i;
      key_mac_q <= key_mac_i;
    end
  end

  // Configuration checks
  assign size_valid = region_log2 >= REGION_LOG2_W'(REGION_LOG2_MIN) &&
      region_log2 <= REGION_LOG2_W'(REGION_LOG2_MAX);
  assign size_index = SIZE_INDEX_W'(region_log2 - REGION_LOG2_W'(REGION_LOG2_MIN));
  assign region_bytes = wide_addr_t'(1) << region_log2;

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
      region_end_q <= {1'b0, region_base} + region_bytes;
      meta_end_q   <= {1'b0, meta_base} + meta_area_bytes;
    end
  end

  assign meta_overlap  = {1'b0, meta_base} < region_end_q && {1'b0, region_base} < meta_end_q;
  assign meta_past_top = meta_end_q[AXI_ADDR_W] && |meta_end_q[AXI_ADDR_W-1:0];

  always_comb begin
    refuse_reason.size_bad = !size_valid;
    refuse_reason.region_misaligned = size_valid && |(region_base & (region_bytes[AXI_ADDR_W-1:0] -
        AXI_ADDR_W'(1)));
    refuse_reason.meta_bad = |meta_base[META_ALIGN_W-1:0] ||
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
      derive_sum_q <= meta_base[AXI_ADDR_W-1:LINE_OFFSET_W];
      derive_increment_q <= line_addr_t'(1) << (region_log2 - REGION_LOG2_W'(9));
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
      cfg_mac_base_line_q <= meta_base[AXI_ADDR_W-1:LINE_OFFSET_W];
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
  // leaving and failing spend a settle cycle before they sample the idle inputs. Entering has
  // the two check cycles in front of its drain for the same reason. A fail event overrides
  // every other transition, while an enable or leave that completes in the same cycle still
  // takes effect.
  assign enter_done  = mode_state_q == MODE_ENTER_DRAIN && derive_done && trk_ctrl_idle_i;
  assign leave_flush = mode_state_q == MODE_LEAVE_DRAIN && trk_ctrl_idle_i && eng_ctrl_idle_i;
  assign fail_flush  = mode_state_q == MODE_FAIL_DRAIN && trk_ctrl_idle_i && eng_ctrl_idle_i;

  // The idle inputs pass through other units late in the cycle, so the flush, the wipe and the
  // zeroize of a leave go out from a register in the first cycle of the wipe state. A fail
  // zeroizes from its settle state instead, in the first fail cycle, and a leave flush that
  // meets the fail event is dropped, since the fail drain flushes again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else if (leave_flush || fail_flush || flush_q) begin
      flush_q <= (leave_flush || fail_flush) && !fail_start;
    end
  end

  // The tracker wipes its buffers after every flush. Its busy flag is set from the cycle after
  // the flush, so a wipe state samples it once the flush is out.
  assign leave_done = mode_state_q == MODE_LEAVE_WIPE && !flush_q && !trk_ctrl_wiping_i;
  assign wipe_done = mode_state_q inside {MODE_LEAVE_WIPE, MODE_FAIL_WIPE} && !flush_q
      && !trk_ctrl_wiping_i;

  always_comb begin
    mode_state_next = mode_state_q;
    unique case (mode_state_q)
      MODE_BYPASS: if (enable_request) mode_state_next = MODE_CHECK_SUM;
      MODE_CHECK_SUM: mode_state_next = MODE_CHECK_COMPARE;
      MODE_CHECK_COMPARE: mode_state_next = enable_refused ? MODE_BYPASS : MODE_ENTER_DRAIN;
      MODE_ENTER_DRAIN: if (enter_done) mode_state_next = MODE_PROTECTED;
      MODE_PROTECTED: if (disable_request) mode_state_next = MODE_LEAVE_SETTLE;
      MODE_LEAVE_SETTLE: mode_state_next = MODE_LEAVE_DRAIN;
      MODE_LEAVE_DRAIN: if (leave_flush) mode_state_next = MODE_LEAVE_WIPE;
      MODE_LEAVE_WIPE: if (wipe_done) mode_state_next = MODE_BYPASS;
      MODE_FAIL_SETTLE: mode_state_next = MODE_FAIL_DRAIN;
      MODE_FAIL_DRAIN: if (fail_flush) mode_state_next = MODE_FAIL_WIPE;
      MODE_FAIL_WIPE: if (wipe_done) mode_state_next = MODE_FAIL;
      MODE_FAIL: mode_state_next = MODE_FAIL;
      default: mode_state_next = MODE_BYPASS;
    endcase
    if (fail_start) mode_state_next = MODE_FAIL_SETTLE;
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
    end else if (enter_done || leave_done) begin
      cfg_protect_q <= enter_done;
    end
  end

  // Register unit
  always_comb begin
    if (fail_q) mode_regs_mode_o = STATUS_MODE_FAIL;
    else if (cfg_protect_q) mode_regs_mode_o = STATUS_MODE_PROTECTED;
    else mode_regs_mode_o = STATUS_MODE_BYPASS;
  end

  assign mode_regs_keys_ready_o = keys_ready;
  assign mode_regs_changing_o = mode_changing;
  assign mode_regs_ctrl_open_o = mode_state_q inside {MODE_BYPASS, MODE_PROTECTED};
  assign mode_regs_config_open_o = mode_state_q == MODE_BYPASS;
  assign mode_regs_refuse_reason_o = refuse_reason_q;
  assign mode_regs_refused_o = enable_refused;
  assign mode_regs_wiping_o = mode_state_q inside {MODE_LEAVE_WIPE, MODE_FAIL_WIPE};
  assign mode_regs_done_o = enter_done || leave_done;
  assign mode_regs_key_loaded_o = key_state_q == KEY_EXPAND && key_state_next == KEY_READY;
  assign mode_regs_fail_entered_o = fail_start;
  assign mode_regs_fail_input_o = fail_sync && !fail_sync_q;
  assign mode_regs_count_enable_o = cfg_protect_q && !fail_q;

  // Outputs
  assign key_ack_o = key_ack_q;

  assign ctrl_trk_accept_o = active_i && !mode_changing;
  assign ctrl_flush_o = flush_q;
  assign ctrl_trk_wipe_o = flush_q;
  assign ctrl_zeroize_o = (flush_q && mode_state_q == MODE_LEAVE_WIPE)
      || mode_state_q == MODE_FAIL_SETTLE;

  assign ctrl_pad_key_load_o = key_state_q == KEY_LOAD;
  assign ctrl_mac_key_load_o = key_state_q == KEY_LOAD;
  assign ctrl_pad_key_o = key_enc_q;
  assign ctrl_mac_key_o = key_mac_q;

  always_comb begin
    ctrl_cfg_o = '0;
    ctrl_cfg_o.protect = cfg_protect_q;
    ctrl_cfg_o.fail = fail_q;
    ctrl_cfg_o.region_base = region_base;
    ctrl_cfg_o.region_log2 = region_log2;
    ctrl_cfg_o.meta_base = meta_base;
    ctrl_cfg_o.mac_base_line = cfg_mac_base_line_q;
    ctrl_cfg_o.ctr_base_line = cfg_ctr_base_line_q;
    ctrl_cfg_o.tree_base_line = cfg_tree_base_line_q;
    ctrl_cfg_o.tree_depth = cfg_tree_depth_q;
  end

endmodule
