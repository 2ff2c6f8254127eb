// Control unit register file: APB4 decode, CTRL and configuration, events and the interrupt,
// the fault record and the byte counters. The record takes the first fault, lowest source
// first, and stays locked until software has read its three registers, while later faults only
// set LOST. The counters count lines, and a read of a low word captures its high word.
module bm_ctrl_regs
  import bm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    input  logic [              1:0] mode_regs_mode_i,
    input  logic                     mode_regs_keys_ready_i,
    input  logic                     mode_regs_changing_i,
    input  logic                     mode_regs_wiping_i,
    input  logic                     mode_regs_ctrl_open_i,
    input  logic                     mode_regs_config_open_i,
    input  logic [              3:0] mode_regs_refuse_reason_i,
    input  logic                     mode_regs_refused_i,
    input  logic                     mode_regs_done_i,
    input  logic                     mode_regs_key_loaded_i,
    input  logic                     mode_regs_fail_entered_i,
    input  logic                     mode_regs_fail_input_i,
    input  logic                     mode_regs_count_enable_i,
    output logic                     regs_mode_ctrl_write_o,
    output logic                     regs_mode_bypass_o,
    output logic [   AXI_ADDR_W-1:0] regs_mode_region_base_o,
    output logic [REGION_LOG2_W-1:0] regs_mode_region_log2_o,
    output logic [   AXI_ADDR_W-1:0] regs_mode_meta_base_o,
    output logic                     regs_mode_fail_fault_o,

    input logic   [NUM_FAULT_SRCS-1:0] src_ctrl_fault_valid_i,
    input fault_t                      src_ctrl_fault_i          [NUM_FAULT_SRCS],
    input logic   [               1:0] trk_ctrl_decrypted_lines_i,
    input logic   [               1:0] src_ctrl_validated_lines_i,
    input logic   [ NUM_BUSY_SRCS-1:0] unit_ctrl_busy_i,
    input logic                        trk_ctrl_idle_i,
    input logic                        eng_ctrl_idle_i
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
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_ADDR_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_ADDR_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_INFO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_DECRYPTED_LO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_DECRYPTED_HI = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_VALIDATED_LO = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_VALIDATED_HI = 12'h05C;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h424D_0100;

  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - APB_DATA_W;

  // EVENTS and IRQ_ENABLE bits
  localparam int unsigned EVENT_REFUSED = 0;
  localparam int unsigned EVENT_FAULT = 1;
  localparam int unsigned EVENT_FAIL = 2;
  localparam int unsigned EVENT_MODE_DONE = 3;
  localparam int unsigned EVENT_KEY_LOADED = 4;
  localparam int unsigned NUM_EVENTS = 5;

  // Fault inputs: the sources, then fail_i
  localparam int unsigned NUM_FAULT_INPUTS = NUM_FAULT_SRCS + 1;
  localparam int unsigned FAULT_INPUT_FAIL = NUM_FAULT_SRCS;
  localparam int unsigned NUM_FAULT_REGS = 3;

  // Byte counters hold whole lines, so the six low bits read as zero
  localparam int unsigned COUNT_BYTES_W = 48;
  localparam int unsigned COUNT_W = COUNT_BYTES_W - LINE_OFFSET_W;
  localparam int unsigned COUNT_LO_W = APB_DATA_W - LINE_OFFSET_W;
  localparam int unsigned COUNT_HI_W = COUNT_BYTES_W - APB_DATA_W;

  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned IDLE_COUNT_W = $clog2(IDLE_CYCLES + 1);

  typedef struct packed {
    fault_type_e fault_type;
    logic [AXI_ADDR_W-1:0] addr;
    logic write;
    logic [S_ID_W-1:0] id;
    logic [TREE_LEVEL_W-1:0] level;
  } fault_record_t;

  typedef logic [COUNT_W-1:0] line_count_t;

  function automatic logic [APB_DATA_W-1:0] merge_bytes(
      logic [APB_DATA_W-1:0] old_value, logic [APB_DATA_W-1:0] new_value, logic [3:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // A read error in re-encryption counts as tamper, like a tag mismatch there
  function automatic logic fault_sends_to_fail(fault_type_e fault_type, logic fatal,
                                               logic from_sequencer, logic fail_on_tamper);
    logic always_fatal;
    logic tamper;
    always_fatal = fatal ||
        fault_type inside {FAULT_META_WRITE, FAULT_TREE_UPDATE, FAULT_MAJOR_WRAP};
    tamper = fault_type inside {FAULT_DATA_TAG, FAULT_TREE_VERIFY} ||
        (from_sequencer && fault_type == FAULT_DATA_RESP);
    return always_fatal || (tamper && fail_on_tamper);
  endfunction

  logic apb_access;
  logic apb_mapped;
  logic apb_write_ok;
  logic apb_error;
  logic reg_write;
  logic reg_read;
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
  logic irq_next;
  logic irq_q;
  logic [AXI_ADDR_W-1:0] region_base_q;
  logic [REGION_LOG2_W-1:0] region_log2_q;
  logic [AXI_ADDR_W-1:0] meta_base_q;

  fault_record_t fault_input[NUM_FAULT_INPUTS];
  logic [NUM_FAULT_INPUTS-1:0] fault_input_valid;
  logic [NUM_FAULT_SRCS-1:0] fault_fails;
  fault_record_t fault_first;
  logic fault_any;
  logic fault_several;
  logic fault_free;
  logic fault_capture;
  logic fault_lost;
  logic fault_release;
  logic [NUM_FAULT_REGS-1:0] fault_read_now;
  logic [NUM_FAULT_REGS-1:0] fault_read_q;
  logic fault_valid_q;
  logic fault_lost_q;
  fault_record_t fault_record_q;

  line_count_t decrypted_lines_q;
  line_count_t validated_lines_q;
  logic [COUNT_HI_W-1:0] decrypted_high_q;
  logic [COUNT_HI_W-1:0] validated_high_q;

  logic quiet;
  logic [IDLE_COUNT_W-1:0] idle_count_q;
  logic status_idle;

  // APB decode
  assign apb_access = psel_i && penable_i && active_i && !apb_ready_q;

  always_comb begin
    apb_read_data = '0;
    apb_mapped = 1'b1;
    apb_write_ok = 1'b0;
    unique case (paddr_i)
      REG_ID: apb_read_data = ID_VALUE;
      REG_CTRL: begin
        apb_read_data[1:0] = {ctrl_fail_on_tamper_q, ctrl_bypass_q};
        apb_write_ok = mode_regs_ctrl_open_i;
      end
      REG_STATUS: begin
        apb_read_data[1:0] = mode_regs_mode_i;
        apb_read_data[2]   = mode_regs_keys_ready_i;
        apb_read_data[3]   = mode_regs_changing_i;
        apb_read_data[4]   = status_idle;
        apb_read_data[5]   = mode_regs_wiping_i;
      end
      REG_EVENTS: begin
        apb_read_data[NUM_EVENTS-1:0] = events_q;
        apb_write_ok = 1'b1;
      end
      REG_IRQ_ENABLE: begin
        apb_read_data[NUM_EVENTS-1:0] = irq_enable_q;
        apb_write_ok = 1'b1;
      end
      REG_REFUSE_REASON: apb_read_data[3:0] = mode_regs_refuse_reason_i;
      REG_REGION_BASE_LO: begin
        apb_read_data = region_base_q[APB_DATA_W-1:0];
        apb_write_ok  = mode_regs_config_open_i;
      end
      REG_REGION_BASE_HI: begin
        apb_read_data[ADDR_HI_W-1:0] = region_base_q[AXI_ADDR_W-1:APB_DATA_W];
        apb_write_ok = mode_regs_config_open_i;
      end
      REG_REGION_SIZE: begin
        apb_read_data[REGION_LOG2_W-1:0] = region_log2_q;
        apb_write_ok = mode_regs_config_open_i;
      end
      REG_META_BASE_LO: begin
        apb_read_data = meta_base_q[APB_DATA_W-1:0];
        apb_write_ok  = mode_regs_config_open_i;
      end
      REG_META_BASE_HI: begin
        apb_read_data[ADDR_HI_W-1:0] = meta_base_q[AXI_ADDR_W-1:APB_DATA_W];
        apb_write_ok = mode_regs_config_open_i;
      end
      REG_FAULT_ADDR_LO: apb_read_data = fault_record_q.addr[APB_DATA_W-1:0];
      REG_FAULT_ADDR_HI:
      apb_read_data[ADDR_HI_W-1:0] = fault_record_q.addr[AXI_ADDR_W-1:APB_DATA_W];
      REG_FAULT_INFO: begin
        apb_read_data[0] = fault_valid_q;
        apb_read_data[4:1] = fault_record_q.fault_type;
        apb_read_data[5] = fault_record_q.write;
        apb_read_data[11:6] = fault_record_q.id;
        apb_read_data[15:12] = fault_record_q.level;
        apb_read_data[16] = fault_lost_q;
      end
      REG_DECRYPTED_LO: apb_read_data = {decrypted_lines_q[COUNT_LO_W-1:0], LINE_OFFSET_W'(0)};
      REG_DECRYPTED_HI: apb_read_data[COUNT_HI_W-1:0] = decrypted_high_q;
      REG_VALIDATED_LO: apb_read_data = {validated_lines_q[COUNT_LO_W-1:0], LINE_OFFSET_W'(0)};
      REG_VALIDATED_HI: apb_read_data[COUNT_HI_W-1:0] = validated_high_q;
      default: apb_mapped = 1'b0;
    endcase
  end

  assign apb_error = !apb_mapped || (pwrite_i && !apb_write_ok);
  assign reg_write = apb_access && pwrite_i && !apb_error;
  assign reg_read = apb_access && !pwrite_i && !apb_error;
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
  assign regs_mode_ctrl_write_o = reg_write && paddr_i == REG_CTRL;
  assign regs_mode_bypass_o = apb_write_data[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_bypass_q <= 1'b1;
    end else if (mode_regs_refused_i) begin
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
    event_set[EVENT_REFUSED] = mode_regs_refused_i;
    event_set[EVENT_FAULT] = fault_any;
    event_set[EVENT_FAIL] = mode_regs_fail_entered_i;
    event_set[EVENT_MODE_DONE] = mode_regs_done_i;
    event_set[EVENT_KEY_LOADED] = mode_regs_key_loaded_i;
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

  assign irq_next = |(events_q & irq_enable_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else if (irq_next != irq_q) begin
      irq_q <= irq_next;
    end
  end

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

  assign regs_mode_region_base_o = region_base_q;
  assign regs_mode_region_log2_o = region_log2_q;
  assign regs_mode_meta_base_o   = meta_base_q;

  // Fault inputs
  for (genvar i = 0; i < NUM_FAULT_SRCS; i++) begin : g_fault_source
    assign fault_input[i].fault_type = src_ctrl_fault_i[i].fault_type;
    assign fault_input[i].addr = src_ctrl_fault_i[i].addr;
    assign fault_input[i].write = src_ctrl_fault_i[i].write;
    assign fault_input[i].id = src_ctrl_fault_i[i].id;
    assign fault_input[i].level = src_ctrl_fault_i[i].level;
    assign fault_input_valid[i] = src_ctrl_fault_valid_i[i];
    assign fault_fails[i] = src_ctrl_fault_valid_i[i] && fault_sends_to_fail(
        src_ctrl_fault_i[i].fault_type,
        src_ctrl_fault_i[i].fatal,
        i == FAULT_SRC_REENC,
        ctrl_fail_on_tamper_q
    );
  end

  always_comb begin
    fault_input[FAULT_INPUT_FAIL] = '0;
    fault_input[FAULT_INPUT_FAIL].fault_type = FAULT_FAIL_INPUT;
  end

  assign fault_input_valid[FAULT_INPUT_FAIL] = mode_regs_fail_input_i;
  assign regs_mode_fail_fault_o = |fault_fails;

  // Lowest input first
  always_comb begin
    fault_first = fault_input[NUM_FAULT_INPUTS-1];
    for (int i = NUM_FAULT_INPUTS - 2; i >= 0; i--) begin
      if (fault_input_valid[i]) fault_first = fault_input[i];
    end
  end

  assign fault_any = |fault_input_valid;
  assign fault_several = |(fault_input_valid & (fault_input_valid - NUM_FAULT_INPUTS'(1)));

  // Fault record. The third register read releases it, and a fault in that same cycle is
  // captured rather than lost.
  assign fault_read_now[0] = reg_read && paddr_i == REG_FAULT_ADDR_LO;
  assign fault_read_now[1] = reg_read && paddr_i == REG_FAULT_ADDR_HI;
  assign fault_read_now[2] = reg_read && paddr_i == REG_FAULT_INFO;
  assign fault_release = fault_valid_q && &(fault_read_q | fault_read_now);
  assign fault_free = !fault_valid_q || fault_release;
  assign fault_capture = fault_any && fault_free;
  assign fault_lost = fault_any && (!fault_free || fault_several);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_lost_q  <= 1'b0;
    end else if (fault_any || fault_release) begin
      fault_valid_q <= fault_capture || (fault_valid_q && !fault_release);
      fault_lost_q  <= fault_lost || (fault_lost_q && !fault_release);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_read_q <= '0;
    end else if (fault_capture || fault_release) begin
      fault_read_q <= '0;
    end else if (fault_valid_q && |fault_read_now) begin
      fault_read_q <= fault_read_q | fault_read_now;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_record_q <= '0;
    end else if (fault_capture) begin
      fault_record_q <= fault_first;
    end
  end

  // Byte counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decrypted_lines_q <= '0;
    end else if (mode_regs_count_enable_i && |trk_ctrl_decrypted_lines_i) begin
      decrypted_lines_q <= decrypted_lines_q + line_count_t'(trk_ctrl_decrypted_lines_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      validated_lines_q <= '0;
    end else if (mode_regs_count_enable_i && |src_ctrl_validated_lines_i) begin
      validated_lines_q <= validated_lines_q + line_count_t'(src_ctrl_validated_lines_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decrypted_high_q <= '0;
    end else if (reg_read && paddr_i == REG_DECRYPTED_LO) begin
      decrypted_high_q <= decrypted_lines_q[COUNT_W-1:COUNT_LO_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      validated_high_q <= '0;
    end else if (reg_read && paddr_i == REG_VALIDATED_LO) begin
      validated_high_q <= validated_lines_q[COUNT_W-1:COUNT_LO_W];
    end
  end

  // Idle detection
  assign quiet = trk_ctrl_idle_i && eng_ctrl_idle_i && !(|unit_ctrl_busy_i);
  assign status_idle = idle_count_q == IDLE_COUNT_W'(IDLE_CYCLES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q <= '0;
    end else if (!quiet && idle_count_q != '0) begin
      idle_count_q <= '0;
    end else if (quiet && !status_idle) begin
      idle_count_q <= idle_count_q + IDLE_COUNT_W'(1);
    end
  end

  // Outputs
  assign prdata_o  = apb_rdata_q;
  assign pready_o  = apb_ready_q;
  assign pslverr_o = apb_ready_q && apb_error_q;
  assign irq_o     = irq_q;

endmodule
