// Request tracker internal types, shared by the intake, the read side and the write side
package bm_trk_pkg;
  import bm_pkg::*;

  // Dependency vectors: bit s is read slot s, bit 32 + w is write slot w
  localparam int unsigned DEP_W = MAX_READ_TRACKERS + NUM_WRITE_TRACKERS;
  localparam int unsigned DEP_WRITE_BASE = MAX_READ_TRACKERS;

  typedef logic [DEP_W-1:0] trk_dep_t;

  // Rows of the largest buffer, the read buffers at full size
  localparam int unsigned WIPE_ROW_W = $clog2(MAX_READ_TRACKERS * BEATS_PER_LINE);
  typedef logic [BEATS_PER_LINE-1:0] beat_mask_t;

  typedef enum logic [1:0] {
    TRK_PROTECTED = 2'd0,
    TRK_PASS      = 2'd1,
    TRK_REFUSED   = 2'd2
  } trk_kind_e;

  // Configuration as the trackers see it. The fail bit comes straight from control, the other
  // fields from registers of the tracker that follow the configuration.
  typedef struct packed {
    logic protect;
    logic fail;
    logic fail_held;
    logic [AXI_ADDR_W-1:0] region_base;
    logic [AXI_ADDR_W-1:0] region_mask;
    line_addr_t region_line_mask;
    line_addr_t meta_base_line;
    line_addr_t meta_end_line;
    line_addr_t mac_base_line;
  } trk_cfg_t;

  // State of one write tracker
  typedef enum logic [4:0] {
    SLOT_FREE    = 5'd0,
    SLOT_REFUSED = 5'd1,
    SLOT_PASS    = 5'd2,
    SLOT_WAIT    = 5'd3,
    SLOT_LOOKUP  = 5'd4,
    SLOT_OPEN    = 5'd5,
    SLOT_OLD     = 5'd6,
    SLOT_ZERO    = 5'd7,
    SLOT_INCR    = 5'd8,
    SLOT_PADS    = 5'd9,
    SLOT_CIPHER  = 5'd10,
    SLOT_GEN     = 5'd11,
    SLOT_TAG     = 5'd12,
    SLOT_AW      = 5'd13,
    SLOT_DOWN    = 5'd14,
    SLOT_RESP    = 5'd15,
    SLOT_DROP    = 5'd16,
    SLOT_OVF     = 5'd17,
    SLOT_MAC     = 5'd18
  } slot_state_e;

  // Progress of a write tracker's request in its current state and of its old-line check
  typedef struct packed {
    logic sent;
    logic stale;
    logic mask_sent;
    logic tag_sent;
    logic ar_sent;
    logic ar_offered;
    logic r_done;
    logic r_ok;
    logic tag_done;
    logic tag_ok;
    logic tag_retry;
    logic tag_lost;
    logic result_done;
    logic match;
    logic pads_asked;
    beat_mask_t pad_need;
    beat_mask_t pad_want;
    beat_mask_t pad_got;
  } slot_flags_t;

  // One accepted AR or AW as the trackers keep it
  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_SIZE_W-1:0] size;
    axi_burst_e burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    trk_kind_e kind;
    beat_mask_t beats;
  } trk_req_t;

  // Bytes covered by the whole burst, up to 256 beats of 16 bytes
  function automatic logic [12:0] burst_bytes(logic [AXI_LEN_W-1:0] len,
                                              logic [AXI_SIZE_W-1:0] size);
    return (13'(len) + 13'd1) << size;
  endfunction

  // A protected burst is served when every byte it addresses lies in one line. WRAP bursts
  // that break the AXI rules (length, alignment) are refused as well.
  function automatic logic burst_in_line(logic [LINE_OFFSET_W-1:0] offset,
                                         logic [AXI_LEN_W-1:0] len, logic [AXI_SIZE_W-1:0] size,
                                         logic [1:0] burst);
    logic [12:0] total;
    logic [12:0] start;
    logic [LINE_OFFSET_W-1:0] size_mask;
    total = burst_bytes(len, size);
    size_mask = LINE_OFFSET_W'((7'd1 << size) - 7'd1);
    start = 13'(LINE_OFFSET_W'(offset & ~size_mask));
    if (size > AXI_SIZE_W'($clog2(AXI_STRB_W))) return 1'b0;
    case (burst)
      AXI_BURST_FIXED: return len == '0;
      AXI_BURST_INCR: return (start + total) <= 13'(LINE_BYTES);
      AXI_BURST_WRAP:
      return (len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15)
          && ((offset & size_mask) == '0) && (total <= 13'(LINE_BYTES));
      default: return 1'b0;
    endcase
  endfunction

  // Write side: a MAC-line access, a cipher job and an upstream B
  typedef struct packed {
    logic write;
    line_addr_t line;
  } wr_tag_access_t;

  typedef struct packed {
    line_addr_t line;
    line_ctr_t ctr;
    logic zero;
  } wr_job_t;

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    axi_resp_e resp;
  } wr_b_rsp_t;

  // First beat of a mask, beat 0 when the mask is empty
  function automatic logic [BEAT_W-1:0] lowest_beat(beat_mask_t mask);
    logic [BEAT_W-1:0] beat;
    beat = '0;
    for (int b = BEATS_PER_LINE - 1; b >= 0; b--) begin
      if (mask[b]) beat = BEAT_W'(b);
    end
    return beat;
  endfunction

  // Line beats touched by a burst that passed burst_in_line, from its start offset in the line
  function automatic beat_mask_t burst_beats(logic [LINE_OFFSET_W-1:0] offset,
                                             logic [AXI_LEN_W-1:0] len, logic [AXI_SIZE_W-1:0] size,
                                             logic [1:0] burst);
    logic [12:0] total;
    logic [LINE_OFFSET_W-1:0] first;
    logic [LINE_OFFSET_W-1:0] last;
    logic [LINE_OFFSET_W-1:0] size_mask;
    beat_mask_t mask;
    total = burst_bytes(len, size);
    size_mask = LINE_OFFSET_W'((7'd1 << size) - 7'd1);
    case (burst)
      AXI_BURST_WRAP: begin
        first = offset & ~LINE_OFFSET_W'(total - 13'd1);
        last  = first + LINE_OFFSET_W'(total - 13'd1);
      end
      AXI_BURST_INCR: begin
        first = offset;
        last  = (offset & ~size_mask) + LINE_OFFSET_W'(total - 13'd1);
      end
      default: begin
        first = offset;
        last  = offset | size_mask;
      end
    endcase
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      mask[b] = (BEAT_W'(b) >= BEAT_W'(first >> $clog2(AXI_STRB_W))) &&
          (BEAT_W'(b) <= BEAT_W'(last >> $clog2(AXI_STRB_W)));
    end
    return mask;
  endfunction

endpackage
